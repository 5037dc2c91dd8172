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

  // ==========================================================================
  // t across the progress RAM
  // ==========================================================================

  // t and tmax of the last pass issued for each slot, and the t last written
  // back for it. The ghost write follows the write enable of the progress RAM.
  tpar_t            issued_t_q     [RAYS];
  tpar_t            issued_tmax_q  [RAYS];
  tpar_t            written_t_q    [RAYS];
  logic  [RAYS-1:0] written_q;
  logic             progress_write;
  logic  [RAYS-1:0] in_range;

  assign progress_write = writeback_valid_i && writeback_i.action != WB_DONE;

  always_comb begin
    for (int s = 0; s < RAYS; s++) in_range[s] = issued_t_q[s] <= issued_tmax_q[s];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
      for (int s = 0; s < RAYS; s++) begin
        issued_t_q[s]    <= '0;
        issued_tmax_q[s] <= '0;
        written_t_q[s]   <= '0;
      end
    end else begin
      for (int s = 0; s < RAYS; s++) begin
        if (issue_hot[s]) begin
          issued_t_q[s]    <= issue.side.t;
          issued_tmax_q[s] <= issue.side.tmax;
        end
        if (progress_write && writeback_i.slot[SLOT_BITS-1:0] == SLOT_BITS'(s)) begin
          written_q[s]   <= 1'b1;
          written_t_q[s] <= writeback_i.t;
        end
      end
    end
  end

`ifdef FV_SCHED_T
  // The cone returns t at least the pass's own t for a record that entered
  // with t at most tmax (f_t_never_decreases of chf_cone)
  always_comb begin
    if (rst_ni && progress_write) begin
      assume (!in_range[writeback_i.slot[SLOT_BITS-1:0]] ||
          writeback_i.t >= issued_t_q[writeback_i.slot[SLOT_BITS-1:0]]);
    end
  end

  // Progress RAM contents and its two read stages. An entry holds t above
  // the pending mask.
  localparam int unsigned T_LSB = CANDS;
  localparam int unsigned T_MSB = T_LSB + $bits(tpar_t) - 1;

  tpar_t                 memory_t     [RAYS];
  tpar_t                 first_read_t;
  logic  [SLOT_BITS-1:0] issue_slot;

  assign issue_slot = issue.side.slot[SLOT_BITS-1:0];

  always_comb begin
    for (int s = 0; s < RAYS; s++) begin
      memory_t[s] = u_sched.u_progress_ram.g_flops.memory[s][T_MSB:T_LSB];
    end
    first_read_t = u_sched.u_progress_ram.g_flops.read_q[T_MSB:T_LSB];
  end

  for (genvar s = 0; s < RAYS; s++) begin : g_slot_t
    l_t_memory :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !written_q[s] || memory_t[s] == written_t_q[s]);

    l_t_written :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !u_sched.ray_open_q[s] || u_sched.first_q[s] || written_q[s]);

    l_t_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !u_sched.ray_open_q[s] || u_sched.first_q[s] || !in_range[s] ||
        written_t_q[s] >= issued_t_q[s]);
  end

  l_t_first_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(u_sched.pick_stage && !u_sched.first_q[u_sched.pick_read.slot] &&
        first_read_t != written_t_q[u_sched.pick_read.slot]));

  l_t_side_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(u_sched.side_stage && !u_sched.read_side.first_step &&
        u_sched.progress_read.t != written_t_q[u_sched.read_side.slot]));

  // A pass after a READY write-back issues the t last written for its slot
  p_t_read_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(issue_hot != '0 && !issue.side.first_step && issue.side.t != written_t_q[issue_slot]));

  // t of a pass is never below that of the slot's pass before it
  p_t_never_decreases :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(issue_hot != '0 && !issue.side.first_step && in_range[issue_slot] &&
        issue.side.t < issued_t_q[issue_slot]));
`endif

  // ==========================================================================
  // Covers
  // ==========================================================================

  localparam logic [2:0] SLOT_PARKED = 3'd3;

  logic [RAYS-1:0] used_q;
  logic [RAYS-1:0] parked;
  logic [RAYS-1:0] woken;

  always_comb begin
    for (int s = 0; s < RAYS; s++) parked[s] = u_sched.state_q[s] == SLOT_PARKED;
  end

  assign woken = wake_valid_i ? wake_mask_i : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
    end else begin
      used_q <= used_q | free_hot;
    end
  end

  // Picks of every kind
  c_first_step :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid && issue.side.kind == PASS_STEP && issue.side.first_step);

  c_next_step :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid && issue.side.kind == PASS_STEP && !issue.side.first_step);

  c_replay :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid && issue.side.kind == PASS_REPLAY);

  c_finish_admitted :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid && issue.side.kind == PASS_FINISH && issue.side.finish_status != RAY_ABORTED);

  c_finish_aborted :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid && issue.side.kind == PASS_FINISH && issue.side.finish_status == RAY_ABORTED);

  c_token :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid && issue.side.kind == PASS_TOKEN);

  // Wake-ups and slot use
  c_parked_woken :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (parked & woken) != '0);

  c_wake_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      writeback_valid_i && writeback_i.action == WB_PARK &&
          u_sched.wake_q[writeback_i.slot[SLOT_BITS-1:0]]);

  c_all_open :
  cover property (@(posedge clk_i) disable iff (!rst_ni) u_sched.ray_open_q == '1);

  c_slot_reused :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      slot_write_i && used_q[slot_record_i.side.slot[SLOT_BITS-1:0]]);

  // Read of the progress RAM
  c_t_advanced :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid && issue.side.kind == PASS_STEP && !issue.side.first_step &&
          issue.side.t > issued_t_q[issue.side.slot[SLOT_BITS-1:0]]);

endmodule
