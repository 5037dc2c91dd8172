// ============================================================================
// chf_perf_probe.sv : scheduler pick and pass credit probe
// ============================================================================

module chf_perf_probe
  import chf_pkg::*;
  import chf_tb_pkg::*;
#(
    parameter chf_cfg_t CFG = CHF_CFG
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               take_i,
    input logic               token_take_i,
    input logic               can_issue_i,
    input logic               pick_valid_i,
    input logic        [15:0] pick_slot_i,
    input logic        [15:0] credits_i,
    input logic        [15:0] ready_count_i,
    input logic               pick_read_valid_i,
    input logic               read_valid_i,
    input logic               issue_valid_i,
    input logic               issue_replay_i,
    input logic               issue_finish_i,
    input int unsigned        undecided_i,
    input int unsigned        decided_i,
    input logic        [15:0] fifo_count_i,
    input logic        [ 1:0] credit_i,
    input logic               writeback_valid_i,
    input logic        [15:0] writeback_slot_i
);

  chf_issue_event event_now;

  always @(posedge clk_i) begin
    event_now.reset = !rst_ni;
    event_now.take = take_i;
    event_now.token_take = token_take_i;
    event_now.can_issue = can_issue_i;
    event_now.pick_valid = pick_valid_i;
    event_now.pick_slot = int'(pick_slot_i);
    event_now.credits = int'(credits_i);
    event_now.ready = int'(ready_count_i);

    // Two credits for each record between the pick and the box unit
    event_now.pipeline = 2 * (int'(pick_read_valid_i) + int'(read_valid_i) + int'(issue_valid_i));
    event_now.undecided = int'(undecided_i);
    event_now.decided = int'(decided_i);
    event_now.fifo = int'(fifo_count_i);
    event_now.returned = int'(credit_i);

    event_now.issue_valid = issue_valid_i;
    event_now.issue_replay = issue_replay_i;
    event_now.issue_finish = issue_finish_i;
    event_now.writeback = writeback_valid_i;
    event_now.writeback_slot = int'(writeback_slot_i);
    chf_issue_log::clock(event_now, int'(CFG.pass_fifo_depth));
  end

endmodule

// The pick and the credit places are internal to the scheduler and the box
// unit, so the bind reaches them by hierarchical names
bind chf_top chf_perf_probe #(
    .CFG(CFG)
) u_perf_probe (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .take_i           (u_rayq.u_sched.take),
    .token_take_i     (u_rayq.u_sched.token_take),
    .can_issue_i      (u_rayq.u_sched.can_issue),
    .pick_valid_i     (u_rayq.u_sched.pick_valid),
    .pick_slot_i      (16'(u_rayq.u_sched.pick_slot)),
    .credits_i        (16'(u_rayq.u_sched.credits)),
    .ready_count_i    (16'($countones(u_rayq.u_sched.ready))),
    .pick_read_valid_i(u_rayq.u_sched.pick_read_valid),
    .read_valid_i     (u_rayq.u_sched.read_valid),
    .issue_valid_i    (u_rayq.u_sched.issue_valid_o),
    .issue_replay_i   (u_rayq.u_sched.stat_replay_o),
    .issue_finish_i   (u_rayq.u_sched.stat_finish_o),
    .undecided_i      (u_box.undecided_q),
    .decided_i        (u_box.decided_passes_q),
    .fifo_count_i     (16'(u_box.fifo_count)),
    .credit_i         (u_box.credit_o),
    .writeback_valid_i(u_rayq.u_sched.writeback_valid_i),
    .writeback_slot_i (16'(u_rayq.u_sched.writeback_slot))
);
