// ============================================================================
// chf_mem.sv : AXI4 master, read tracker and write arbiter
// ============================================================================

module chf_mem
  import chf_pkg::*;
#(
    parameter chf_cfg_t CFG = CHF_CFG,
    parameter type axi_req_t = chf_pkg::axi_req_t,
    parameter type axi_resp_t = chf_pkg::axi_resp_t
) (
    input logic clk_i,
    input logic rst_ni,
    output axi_req_t axi_req_o,
    input axi_resp_t axi_resp_i,
    input logic [RD_SOURCES-1:0] rd_req_valid_i,
    output logic [RD_SOURCES-1:0] rd_req_ready_o,
    input mem_rd_req_t [RD_SOURCES-1:0] rd_req_i,
    output logic [RD_SOURCES-1:0] rd_beat_valid_o,
    input logic [RD_SOURCES-1:0] rd_beat_ready_i,
    output mem_rd_beat_t [RD_SOURCES-1:0] rd_beat_o,
    input logic [WR_SOURCES-1:0] wr_req_valid_i,
    output logic [WR_SOURCES-1:0] wr_req_ready_o,
    input mem_wr_req_t [WR_SOURCES-1:0] wr_req_i,
    output logic [WR_SOURCES-1:0] wr_resp_valid_o,
    output logic [WR_SOURCES-1:0] wr_resp_error_o,
    output err_vec_t error_o,
    output logic idle_o
);

  // Writes waiting for B. At a 200-cycle response latency, 64 sustain about
  // one result write every three cycles.
  localparam int unsigned WRITES_OUTSTANDING = 64;

  // ==========================================================================
  // Read side
  // ==========================================================================

  axi_ax_t                  ar;
  logic                     ar_valid;
  axi_r_t                   r;
  logic                     r_ready;
  logic    [RD_SOURCES-1:0] read_error;
  logic                     read_idle;

  chf_mem_read #(
      .CFG(CFG)
  ) u_read (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rd_req_valid_i (rd_req_valid_i),
      .rd_req_ready_o (rd_req_ready_o),
      .rd_req_i       (rd_req_i),
      .rd_beat_valid_o(rd_beat_valid_o),
      .rd_beat_ready_i(rd_beat_ready_i),
      .rd_beat_o      (rd_beat_o),
      .ar_o           (ar),
      .ar_valid_o     (ar_valid),
      .ar_ready_i     (axi_resp_i.ar_ready),
      .r_i            (r),
      .r_valid_i      (axi_resp_i.r_valid),
      .r_ready_o      (r_ready),
      .error_o        (read_error),
      .idle_o         (read_idle)
  );

  // ==========================================================================
  // Write side
  // ==========================================================================

  axi_ax_t                  aw;
  logic                     aw_valid;
  axi_w_t                   w;
  logic                     w_valid;
  axi_b_t                   b;
  logic                     b_ready;
  logic    [WR_SOURCES-1:0] write_error;
  logic                     write_idle;

  chf_mem_write #(
      .OUTSTANDING(WRITES_OUTSTANDING)
  ) u_write (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .wr_req_valid_i (wr_req_valid_i),
      .wr_req_ready_o (wr_req_ready_o),
      .wr_req_i       (wr_req_i),
      .wr_resp_valid_o(wr_resp_valid_o),
      .wr_resp_error_o(wr_resp_error_o),
      .aw_o           (aw),
      .aw_valid_o     (aw_valid),
      .aw_ready_i     (axi_resp_i.aw_ready),
      .w_o            (w),
      .w_valid_o      (w_valid),
      .w_ready_i      (axi_resp_i.w_ready),
      .b_i            (b),
      .b_valid_i      (axi_resp_i.b_valid),
      .b_ready_o      (b_ready),
      .error_o        (write_error),
      .idle_o         (write_idle)
  );

  // ==========================================================================
  // AXI structs
  // ==========================================================================

  assign r = axi_r_t'(axi_resp_i.r);
  assign b = axi_b_t'(axi_resp_i.b);

  always_comb begin
    axi_req_o          = '0;
    axi_req_o.ar       = ar;
    axi_req_o.ar_valid = ar_valid;
    axi_req_o.r_ready  = r_ready;
    axi_req_o.aw       = aw;
    axi_req_o.aw_valid = aw_valid;
    axi_req_o.w        = w;
    axi_req_o.w_valid  = w_valid;
    axi_req_o.b_ready  = b_ready;
  end

  // ==========================================================================
  // Status
  // ==========================================================================

  always_comb begin
    error_o                   = '0;
    error_o[ERR_DESC_READ]    = read_error[RD_DESC];
    error_o[ERR_RAY_READ]     = read_error[RD_RAY];
    error_o[ERR_LIST_READ]    = read_error[RD_LIST];
    error_o[ERR_BRICK_READ]   = read_error[RD_BRICK];
    error_o[ERR_IND_READ]     = read_error[RD_IND];
    error_o[ERR_RESULT_WRITE] = write_error[WR_RESULT];
    error_o[ERR_STATUS_WRITE] = write_error[WR_STATUS];
  end

  assign idle_o = read_idle && write_idle;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_idle_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(idle_o && (axi_req_o.ar_valid || axi_req_o.aw_valid || axi_req_o.w_valid)));

  a_error_bits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (error_o >> (ERR_STATUS_WRITE + 1)) == '0);

  a_read_ready_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rd_req_ready_o & ~rd_req_valid_i) == '0);

  a_write_ready_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wr_req_ready_o & ~wr_req_valid_i) == '0);
`endif

endmodule
