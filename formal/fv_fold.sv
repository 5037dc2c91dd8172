// ============================================================================
// fv_fold.sv : formal harness of chf_fold
// ============================================================================

module fv_fold
  import chf_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       dist_valid_i,
    input dist_pass_t dist_i
);

  localparam chf_cfg_t CFG = CHF_CFG_FORMAL;
  localparam int unsigned RAYS = ray_slots(CFG);
  localparam int unsigned SLOT_BITS = $clog2(RAYS);

  typedef enum logic [1:0] {
    PHASE_IDLE   = 2'd0,
    PHASE_FOLD   = 2'd1,
    PHASE_REPLAY = 2'd2
  } phase_e;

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

  logic  fold_valid;
  fold_t fold;

  chf_fold #(
      .CFG(CFG)
  ) u_fold (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .dist_valid_i(dist_valid_i),
      .dist_i      (dist_i),
      .params_i    ('0),
      .fold_valid_o(fold_valid),
      .fold_o      (fold)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  // One pass group of a ray in the fold at a time, and a replay only of an
  // incomplete group with the mask it left
  phase_e                     phase_q     [RAYS];
  logic       [    CANDS-1:0] pending_q   [RAYS];
  logic                       open_q;
  logic       [SLOT_BITS-1:0] open_slot_q;
  pass_kind_e                 open_kind_q;
  logic       [SLOT_BITS-1:0] slot;
  logic       [SLOT_BITS-1:0] fold_slot;
  logic                       real_pass;

  assign slot      = dist_i.side.slot[SLOT_BITS-1:0];
  assign fold_slot = fold.side.slot[SLOT_BITS-1:0];
  assign real_pass = dist_valid_i && dist_i.side.kind != PASS_TOKEN;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q      <= 1'b0;
      open_slot_q <= '0;
      open_kind_q <= PASS_STEP;
      for (int s = 0; s < RAYS; s++) begin
        phase_q[s]   <= PHASE_IDLE;
        pending_q[s] <= '0;
      end
    end else begin
      if (real_pass) begin
        open_q      <= !dist_i.side.group_last;
        open_slot_q <= slot;
        open_kind_q <= dist_i.side.kind;
      end
      if (real_pass && dist_i.side.group_first) phase_q[slot] <= PHASE_FOLD;
      if (fold_valid) begin
        phase_q[fold_slot] <= (fold.complete || fold.side.kind == PASS_FINISH) ? PHASE_IDLE :
            PHASE_REPLAY;
        pending_q[fold_slot] <= fold.pending;
      end
    end
  end

  logic lane_repeat;

  always_comb begin
    lane_repeat = 1'b0;
    for (int j = 0; j < LANES; j++) begin
      for (int k = j + 1; k < LANES; k++) begin
        if (dist_i.lane[j].valid && dist_i.lane[k].valid &&
            dist_i.lane[j].cand == dist_i.lane[k].cand)
          lane_repeat = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Assumptions
  // ==========================================================================

  always_comb begin
    if (rst_ni && dist_valid_i) begin
      assume (dist_i.side.slot < SLOT_W'(RAYS));
      assume (!lane_repeat);
      for (int j = 0; j < LANES; j++) assume (dist_i.lane[j].outcome != LANE_SAMPLE);
      if (dist_i.side.kind == PASS_TOKEN) begin
        assume (!open_q);
      end else if (open_q) begin
        assume (!dist_i.side.group_first && slot == open_slot_q && dist_i.side.kind == open_kind_q);
      end else begin
        assume (dist_i.side.group_first);
        assume (phase_q[slot] != PHASE_FOLD);
        if (dist_i.side.kind == PASS_STEP) assume (phase_q[slot] == PHASE_IDLE);
        if (dist_i.side.kind == PASS_REPLAY) begin
          assume (phase_q[slot] == PHASE_REPLAY && dist_i.side.group_mask == pending_q[slot]);
        end
      end
    end
  end

  // ==========================================================================
  // Lemmas
  // ==========================================================================

  for (genvar s = 0; s < RAYS; s++) begin : g_slot
    l_stored :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        phase_q[s] != PHASE_REPLAY || (pending_q[s] != '0 &&
        pending_q[s] == (u_fold.step_selected_q[s] & ~u_fold.step_folded_q[s])));

    l_phase :
    assert property (@(posedge clk_i) disable iff (!rst_ni) phase_q[s] != 2'd3);
  end

  // ==========================================================================
  // Covers
  // ==========================================================================

  // Slots whose replay ended incomplete again
  logic [RAYS-1:0] replayed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replayed_q <= '0;
    end else if (fold_valid) begin
      replayed_q[fold_slot] <= fold.side.kind == PASS_REPLAY && !fold.complete;
    end
  end

  c_step_complete :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      fold_valid && fold.side.kind == PASS_STEP && fold.complete && !fold.error);

  c_step_incomplete :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      fold_valid && fold.side.kind == PASS_STEP && !fold.complete && fold.pending != '0);

  c_replay_complete :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      fold_valid && fold.side.kind == PASS_REPLAY && fold.complete && !fold.error);

  c_replay_incomplete :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      fold_valid && fold.side.kind == PASS_REPLAY && !fold.complete);

  c_second_replay_complete :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      fold_valid && fold.side.kind == PASS_REPLAY && fold.complete && replayed_q[fold_slot]);

  c_second_pass_folds :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_fold.step_pass && !u_fold.first && u_fold.fold_now != '0);

  c_every_lane_folds :
  cover property (@(posedge clk_i) disable iff (!rst_ni) u_fold.step_pass && u_fold.lane_fold == '1);

  c_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fold_valid && fold.error);

  c_park :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fold_valid && fold.park && !fold.complete);

  c_finish :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      fold_valid && fold.side.kind == PASS_FINISH);

endmodule
