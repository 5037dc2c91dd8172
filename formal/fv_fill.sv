// ============================================================================
// fv_fill.sv : formal harness of the indirection write hold
// ============================================================================

module fv_fill
  import chf_pkg::*;
#(
    localparam chf_cfg_t    CFG         = CHF_CFG_FORMAL,
    localparam int unsigned MSHRS       = CFG.mshrs,
    localparam int unsigned MSHR_W      = 1,
    localparam int unsigned ENTRY_WAY_W = 2,
    localparam int unsigned LINE_W      = ADDR_W - $clog2(BEAT_BYTES),
    localparam int unsigned REQ_IND     = 1,
    localparam int unsigned DEPTH       = 2
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic         [      1:0]                  rd_beat_valid_i,
    input mem_rd_beat_t [      1:0]                  rd_beat_i,
    input logic         [MSHRS-1:0]                  mshr_live_i,
    input logic         [MSHRS-1:0]                  mshr_poisoned_i,
    input logic         [MSHRS-1:0]                  mshr_settled_i,
    input logic         [MSHRS-1:0]                  mshr_error_i,
    input logic         [MSHRS-1:0]                  mshr_ind_i,
    input logic         [MSHRS-1:0][     LINE_W-1:0] mshr_key_i,
    input logic         [MSHRS-1:0][ENTRY_WAY_W-1:0] mshr_way_i,
    input logic         [MSHRS-1:0]                  poison_i,
    input logic                                      served_ahead_i,
    input logic                                      served_read_ahead_i,
    input logic                                      fill_write_i
);

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic initial_q = 1'b1;

  always @(posedge clk_i) initial_q <= 1'b0;

  always_comb begin
    if (initial_q) assume (!rst_ni);
  end

  // ==========================================================================
  // Fill unit
  // ==========================================================================

  logic [       1:0] rd_beat_ready;
  logic              ind_free;
  logic [MSHR_W-1:0] ind_free_index;
  logic              ind_install;
  logic              ind_install_error;
  logic              ind_write;
  logic [DATA_W-1:0] ind_data;

  chf_bcache_fill #(
      .CFG(CFG)
  ) u_fill (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .rd_beat_valid_i      (rd_beat_valid_i),
      .rd_beat_ready_o      (rd_beat_ready),
      .rd_beat_i            (rd_beat_i),
      .mshr_live_i          (mshr_live_i),
      .mshr_poisoned_i      (mshr_poisoned_i),
      .mshr_settled_i       (mshr_settled_i),
      .mshr_error_i         (mshr_error_i),
      .mshr_ind_i           (mshr_ind_i),
      .mshr_key_i           (mshr_key_i),
      .mshr_way_i           (mshr_way_i),
      .poison_i             (poison_i),
      .served_ahead_i       (served_ahead_i),
      .served_read_ahead_i  (served_read_ahead_i),
      .fill_offer_o         (),
      .fill_force_o         (),
      .fill_way_o           (),
      .fill_set_o           (),
      .fill_beat_o          (),
      .fill_data_o          (),
      .fill_write_i         (fill_write_i),
      .brick_free_o         (),
      .brick_free_index_o   (),
      .brick_error_o        (),
      .brick_error_index_o  (),
      .brick_install_o      (),
      .brick_install_key_o  (),
      .brick_install_way_o  (),
      .brick_install_error_o(),
      .ind_free_o           (ind_free),
      .ind_free_index_o     (ind_free_index),
      .ind_install_o        (ind_install),
      .ind_install_key_o    (),
      .ind_install_way_o    (),
      .ind_install_error_o  (ind_install_error),
      .ind_write_o          (ind_write),
      .ind_data_o           (ind_data),
      .fill_o               (),
      .busy_o               ()
  );

  // ==========================================================================
  // Served read
  // ==========================================================================

  // The flag marks the pass at the line compare stage, so the read itself is
  // one cycle later
  logic served_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      served_read_q <= 1'b0;
    end else begin
      served_read_q <= served_read_ahead_i;
    end
  end

  // ==========================================================================
  // Reference queue
  // ==========================================================================

  // Beats taken at the port, in order, until the unit frees them
  mem_rd_beat_t [DEPTH-1:0] ref_q;
  logic         [      1:0] ref_count_q;
  logic                     accept;
  logic                     head_waited_q;

  assign accept = rd_beat_valid_i[REQ_IND] && rd_beat_ready[REQ_IND];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_count_q   <= '0;
      head_waited_q <= 1'b0;
    end else begin
      ref_count_q   <= ref_count_q + 2'(accept) - 2'(ind_free);
      head_waited_q <= ref_count_q != '0 && !ind_free;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ind_free) begin
      ref_q[0] <= ref_q[1];
      if (accept) ref_q[ref_count_q-2'd1] <= rd_beat_i[REQ_IND];
    end else if (accept && ref_count_q < 2'(DEPTH)) begin
      ref_q[ref_count_q[0]] <= rd_beat_i[REQ_IND];
    end
  end

  // ==========================================================================
  // Assumptions
  // ==========================================================================

  logic         offered_q;
  mem_rd_beat_t offered_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offered_q <= 1'b0;
    end else begin
      offered_q <= rd_beat_valid_i[REQ_IND] && !rd_beat_ready[REQ_IND];
    end
  end

  always_ff @(posedge clk_i) begin
    offered_beat_q <= rd_beat_i[REQ_IND];
  end

  always_comb begin
    if (rst_ni) begin
      // A ray has one pass group in flight and only its first pass holds the
      // served lane, so the read is never flagged in two cycles running
      assume (!(served_read_q && served_read_ahead_i));

      // The memory keeps a beat that was not taken
      assume (!offered_q || (rd_beat_valid_i[REQ_IND] && rd_beat_i[REQ_IND] == offered_beat_q));
    end
  end

  // ==========================================================================
  // Lemmas
  // ==========================================================================

  l_ind_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ref_count_q == 2'(u_fill.ind_beat_valid_q) + 2'(u_fill.ind_skid_valid_q) &&
          (!u_fill.ind_skid_valid_q || u_fill.ind_beat_valid_q) &&
          (!u_fill.ind_beat_valid_q || u_fill.ind_beat_q == ref_q[0]) &&
          (!u_fill.ind_skid_valid_q || u_fill.ind_skid_q == ref_q[1]) &&
          u_fill.ind_held_q == served_read_q);

  // ==========================================================================
  // Properties
  // ==========================================================================

  // The served lane's line read never meets a write, a free or an install
  f_served_read_unmet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(served_read_q && (ind_write || ind_free || ind_install)));

  // A beat that was not taken is taken in the next cycle
  f_held_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(head_waited_q && !ind_free));

  // Every beat is freed once, in the order of the port, with its own data
  f_beat_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !ind_free || (ref_count_q != '0 && ind_data == ref_q[0].data &&
          ind_free_index == ref_q[0].tag[MSHR_W-1:0] && ind_install_error == ref_q[0].error));

  f_beat_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ref_count_q <= 2'(DEPTH));

  // The port drops only for a hold that meets a beat behind an earlier one
  f_ready_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_beat_ready[REQ_IND] || (served_read_q && ref_count_q == 2'(DEPTH)));

  // ==========================================================================
  // Covers
  // ==========================================================================

  c_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni) head_waited_q && ind_write);

  c_held_skid :
  cover property (@(posedge clk_i) disable iff (!rst_ni) served_read_q && accept &&
      ref_count_q == 2'd1);

  c_stream_late :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      ref_count_q == 2'(DEPTH) && ind_free && accept);

  c_ready_drop :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      rd_beat_valid_i[REQ_IND] && !rd_beat_ready[REQ_IND]);

  c_held_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) head_waited_q && ind_install &&
      ind_install_error);

endmodule
