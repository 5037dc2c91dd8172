// ============================================================================
// chf_epoch_tables.sv : lane tables with their access stages
// ============================================================================

module chf_epoch_tables
  import chf_pkg::*;
#(
    parameter chf_cfg_t    CFG     = CHF_CFG,
    parameter type         view_t  = box_view_t,
    parameter int unsigned PORTS   = 1,
    parameter int unsigned LATENCY = 2
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic   [PORTS-1:0] read_i,
    input  logic               write_i,
    input  epoch_t             epoch_i,
    input  inst_t  [PORTS-1:0] inst_i,
    input  inst_t              token_index_i,
    output logic               token_valid_o,
    output inst_t              token_index_o,
    input  view_t              token_view_i,
    output view_t              read_data_o  [PORTS]
);

  if (LATENCY != 2) begin : g_latency_check
    $error("chf_epoch_tables: built for an access latency of 2, not %0d", LATENCY);
  end

  // Every access waits two cycles. A token's index leaves as it enters, and
  // its record returns from the copy RAM in chf_epoch two cycles later, in
  // time for the write. Reads wait as long, so a token still has the tables
  // to itself in its own pass slot.
  typedef struct packed {
    epoch_t            epoch;
    inst_t [PORTS-1:0] inst;
    inst_t             token_index;
  } access_t;

  logic    [PORTS-1:0] read_first_q;
  logic    [PORTS-1:0] read_second_q;
  logic                write_first_q;
  logic                write_second_q;
  access_t             access_first_q;
  access_t             access_second_q;

  // ==========================================================================
  // Access stages
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_first_q   <= '0;
      read_second_q  <= '0;
      write_first_q  <= 1'b0;
      write_second_q <= 1'b0;
    end else begin
      read_first_q   <= read_i;
      read_second_q  <= read_first_q;
      write_first_q  <= write_i;
      write_second_q <= write_first_q;
    end
  end

  always_ff @(posedge clk_i) begin
    access_first_q  <= '{epoch: epoch_i, inst: inst_i, token_index: token_index_i};
    access_second_q <= access_first_q;
  end

  assign token_valid_o = write_i;
  assign token_index_o = token_index_i;

  // ==========================================================================
  // Tables
  // ==========================================================================

  for (genvar p = 0; p < PORTS; p++) begin : g_table
    chf_epoch_table #(
        .CFG   (CFG),
        .view_t(view_t)
    ) u_table (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .read_i       (read_second_q[p]),
        .read_epoch_i (access_second_q.epoch),
        .read_inst_i  (access_second_q.inst[p]),
        .read_data_o  (read_data_o[p]),
        .write_i      (write_second_q),
        .write_epoch_i(access_second_q.epoch),
        .write_inst_i (access_second_q.token_index),
        .write_data_i (token_view_i)
    );
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_one_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(|read_second_q && write_second_q))
  else $error("chf_epoch_tables: a table read and written in one cycle");
`endif

endmodule
