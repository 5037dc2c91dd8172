// ============================================================================
// fv_sched.sv : formal harness of chf_rayq_sched
// ============================================================================

module fv_sched
  import chf_pkg::*;
(
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic                                       slot_write_i,
    input issue_t                                     slot_record_i,
    input logic       [                          4:0] slot_job_i,
    input logic       [               MAX_EPOCHS-1:0] epoch_live_i,
    input logic                                       token_request_i,
    input epoch_t                                     token_epoch_i,
    input logic                                       token_done_valid_i,
    input inst_t                                      token_index_i,
    input logic                                       token_last_i,
    input logic       [                          1:0] credit_i,
    input logic                                       wake_valid_i,
    input logic       [ray_slots(CHF_CFG_FORMAL)-1:0] wake_mask_i,
    input logic                                       writeback_valid_i,
    input writeback_t                                 writeback_i,
    input logic                                       slot_free_valid_i,
    input slot_t                                      slot_free_i,
    input logic       [                         31:0] job_aborted_i
);

  localparam chf_cfg_t CFG = CHF_CFG_FORMAL;
  localparam int unsigned RAYS = ray_slots(CFG);
  localparam int unsigned SLOT_BITS = $clog2(RAYS);
  localparam int unsigned DEPTH = CFG.pass_fifo_depth;

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic initial_q = 1'b1;

  always @(posedge clk_i) initial_q <= 1'b0;

  // Reset in the first cycle, and at any time later
  always_comb begin
    if (initial_q) assume (!rst_ni);
  end

  // ==========================================================================
  // Unit
  // ==========================================================================

  logic                   issue_valid;
  issue_t                 issue;
  logic        [RAYS-1:0] free;
  token_done_t            token_done;

  chf_rayq_sched #(
      .CFG(CFG)
  ) u_sched (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .slot_write_i      (slot_write_i),
      .slot_record_i     (slot_record_i),
      .slot_job_i        (slot_job_i),
      .epoch_live_i      (epoch_live_i),
      .token_request_i   (token_request_i),
      .token_epoch_i     (token_epoch_i),
      .token_done_valid_i(token_done_valid_i),
      .token_done_i      (token_done),
      .issue_valid_o     (issue_valid),
      .issue_o           (issue),
      .credit_i          (credit_i),
      .wake_valid_i      (wake_valid_i),
      .wake_mask_i       (wake_mask_i),
      .writeback_valid_i (writeback_valid_i),
      .writeback_i       (writeback_i),
      .slot_free_valid_i (slot_free_valid_i),
      .slot_free_i       (slot_free_i),
      .job_aborted_i     (job_aborted_i),
      .free_o            (free),
      .stat_step_o       (),
      .stat_replay_o     (),
      .stat_token_o      (),
      .stat_finish_o     (),
      .busy_o            ()
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  // Passes in the pipeline and results being written, per slot
  logic [RAYS-1:0] flight_q;
  logic [RAYS-1:0] writing_q;
  logic [RAYS-1:0] issue_hot;
  logic [RAYS-1:0] writeback_hot;
  logic [RAYS-1:0] done_hot;
  logic [RAYS-1:0] free_hot;

  always_comb begin
    issue_hot = (issue_valid && issue.side.kind != PASS_TOKEN) ?
        RAYS'(1) << issue.side.slot[SLOT_BITS-1:0] : '0;
    writeback_hot = writeback_valid_i ? RAYS'(1) << writeback_i.slot[SLOT_BITS-1:0] : '0;
    done_hot = (writeback_valid_i && writeback_i.action == WB_DONE) ? writeback_hot : '0;
    free_hot = slot_free_valid_i ? RAYS'(1) << slot_free_i[SLOT_BITS-1:0] : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q  <= '0;
      writing_q <= '0;
    end else begin
      flight_q  <= (flight_q | issue_hot) & ~writeback_hot;
      writing_q <= (writing_q | done_hot) & ~free_hot;
    end
  end

  // Copy tokens do not reach the properties, so their completions are free
  assign token_done = '{epoch: token_epoch_i, index: token_index_i, last: token_last_i};

  // Credits held by passes in the pass FIFO and beyond
  logic [6:0] spent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) spent_q <= '0;
    else spent_q <= spent_q + (u_sched.take ? 7'd2 : 7'd0) - 7'(credit_i);
  end

  // ==========================================================================
  // Assumptions
  // ==========================================================================

  always_comb begin
    if (rst_ni) begin
      // Admission into a free slot, under an epoch slot of the build
      assume (!slot_write_i || (slot_record_i.side.slot < SLOT_W'(RAYS) &&
          free[slot_record_i.side.slot[SLOT_BITS-1:0]] && slot_record_i.side.epoch[1] == 1'b0));
      assume (token_epoch_i[1] == 1'b0);
      assume (7'(credit_i) <= spent_q);
      // One write-back per pass, and a free only after the result
      assume (!writeback_valid_i ||
          (writeback_i.slot < SLOT_W'(RAYS) && flight_q[writeback_i.slot[SLOT_BITS-1:0]]));
      assume (!slot_free_valid_i ||
          (slot_free_i < SLOT_W'(RAYS) && writing_q[slot_free_i[SLOT_BITS-1:0]]));
    end
  end

  // ==========================================================================
  // Lemmas
  // ==========================================================================

  l_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flight_q == u_sched.ray_flight_q && writing_q == u_sched.ray_result_q);

  l_credits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      7'(u_sched.credits_q) + spent_q == 7'(DEPTH) && spent_q <= 7'(DEPTH));

endmodule
