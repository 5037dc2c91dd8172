// ============================================================================
// fv_waiters.sv : formal harness of chf_bcache_waiters
// ============================================================================

module fv_waiters
  import chf_pkg::*;
#(
    localparam chf_cfg_t    CFG    = CHF_CFG_FORMAL,
    localparam int unsigned RAYS   = ray_slots(CFG),
    localparam int unsigned MSHRS  = CFG.mshrs,
    localparam int unsigned MSHR_W = 1,
    localparam int unsigned RAY_W  = $clog2(RAYS),
    localparam int unsigned SET_W  = 4
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic [       1:0]            alloc_i,
    input logic [MSHR_W-1:0]            alloc_index_i,
    input logic [       1:0][RAY_W-1:0] ray_i,
    input logic [       1:0]            merge_i,
    input logic [       1:0][MSHRS-1:0] merge_target_i,
    input logic [       1:0]            direct_i,
    input logic                         issue_i,
    input logic                         step_i,
    input logic                         finish_i,
    input logic [       1:0]            join_i,
    input logic [       1:0]            lost_i,
    input logic [ MSHRS-1:0]            poison_i,
    input logic [ MSHRS-1:0]            fill_i,
    input logic [ MSHRS-1:0]            free_i,
    input logic [ MSHRS-1:0]            drain_i,
    input logic                         brick_pass_i,
    input logic                         brick_first_i,
    input logic                         brick_last_i,
    input logic                         brick_replay_i,
    input logic                         brick_decided_i,
    input logic                         brick_displaced_i,
    input logic [       1:0]            block_i,
    input logic [       1:0][SET_W-1:0] block_set_i,
    input logic                         reserve_i,
    input logic [  RAYS-1:0]            unreserve_i,
    input logic                         slot_free_valid_i,
    input logic [ RAY_W-1:0]            slot_free_i,
    input logic                         ray_done_valid_i,
    input logic [ RAY_W-1:0]            ray_done_i,
    input logic                         way_held_i,
    input logic                         ahead_pass_i,
    input logic                         ahead_first_i,
    input logic [ RAY_W-1:0]            ahead_ray_i,
    input logic                         step_end_valid_i,
    input logic [ RAY_W-1:0]            step_end_i
);

  localparam int unsigned BRICK = 0;
  localparam int unsigned IND = 1;

  typedef enum logic [1:0] {
    MSHR_IDLE     = 2'd0,
    MSHR_LIVE     = 2'd1,
    MSHR_POISONED = 2'd2,
    MSHR_FILLED   = 2'd3
  } mshr_state_e;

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
  // MSHR life
  // ==========================================================================

  // An MSHR is allocated, then filled and pinned until released, or
  // poisoned and drained when its fill ends. A pinned line can also be
  // released by an invalidate.
  mshr_state_e             state_q  [MSHRS];
  logic        [MSHRS-1:0] ind_q;
  logic        [MSHRS-1:0] filled;
  logic                    way_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ind_q <= '0;
      for (int m = 0; m < MSHRS; m++) state_q[m] <= MSHR_IDLE;
    end else begin
      for (int m = 0; m < MSHRS; m++) begin
        if (alloc_i != '0 && alloc_index_i == MSHR_W'(m)) begin
          state_q[m] <= MSHR_LIVE;
          ind_q[m]   <= alloc_i[IND];
        end else if (fill_i[m]) begin
          state_q[m] <= MSHR_FILLED;
        end else if (poison_i[m]) begin
          state_q[m] <= MSHR_POISONED;
        end else if (free_i[m] || drain_i[m]) begin
          state_q[m] <= MSHR_IDLE;
        end
      end
    end
  end

  always_comb begin
    for (int m = 0; m < MSHRS; m++) filled[m] = state_q[m] == MSHR_FILLED;
  end

  assign way_free = poison_i != '0 || free_i != '0;

  // ==========================================================================
  // Unit
  // ==========================================================================

  logic             pick_valid;
  logic [RAY_W-1:0] pick;
  logic [ RAYS-1:0] reserved_q;
  logic [MSHRS-1:0] pinned;
  logic [ RAYS-1:0] waiting;
  logic             hold_valid;
  logic             hold_ind;
  logic [SET_W-1:0] hold_set;
  logic [RAY_W-1:0] hold_ray;
  logic             turn_valid;

  chf_bcache_waiters #(
      .CFG(CFG)
  ) u_waiters (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_i          (alloc_i),
      .alloc_index_i    (alloc_index_i),
      .ray_i            (ray_i),
      .merge_i          (merge_i),
      .merge_target_i   (merge_target_i),
      .direct_i         (direct_i),
      .issue_i          (issue_i),
      .step_i           (step_i),
      .finish_i         (finish_i),
      .join_i           (join_i),
      .lost_i           (lost_i),
      .poison_i         (poison_i),
      .fill_i           (fill_i),
      .free_i           (free_i),
      .filled_i         (filled),
      .ind_i            (ind_q),
      .brick_pass_i     (brick_pass_i),
      .brick_first_i    (brick_first_i),
      .brick_last_i     (brick_last_i),
      .brick_replay_i   (brick_replay_i),
      .brick_decided_i  (brick_decided_i),
      .brick_displaced_i(brick_displaced_i),
      .look_ind_i       (issue_i),
      .block_i          (block_i),
      .block_set_i      (block_set_i),
      .way_free_i       (way_free && !way_held_i),
      .way_free_held_i  (way_free && way_held_i),
      .reserve_i        (reserve_i),
      .pick_reserved_i  (reserved_q[pick]),
      .holder_reserved_i(turn_valid && reserved_q[hold_ray]),
      .ahead_pass_i     (ahead_pass_i),
      .ahead_first_i    (ahead_first_i),
      .ahead_ray_i      (ahead_ray_i),
      .slot_free_valid_i(slot_free_valid_i),
      .slot_free_i      (slot_free_i),
      .ray_done_valid_i (ray_done_valid_i),
      .ray_done_i       (ray_done_i),
      .step_end_valid_i (step_end_valid_i),
      .step_end_i       (step_end_i),
      .full_waiting_o   (),
      .request_o        (),
      .served_ahead_o   (),
      .pick_valid_o     (pick_valid),
      .pick_o           (pick),
      .pinned_o         (pinned),
      .waiting_o        (waiting),
      .hold_valid_o     (hold_valid),
      .hold_ind_o       (hold_ind),
      .hold_set_o       (hold_set),
      .wait_lanes_o     (),
      .served_o         (),
      .served_pinned_o  (),
      .turn_release_o   (),
      .done_valid_o     (),
      .done_ray_o       (),
      .hold_ray_o       (hold_ray),
      .turn_valid_o     (turn_valid),
      .turn_start_o     (),
      .turn_end_o       (),
      .turn_count_o     (),
      .wake_valid_o     (),
      .wake_mask_o      ()
  );

  // ==========================================================================
  // Reservations
  // ==========================================================================

  // A reservation is held from its grant until its ray's group uses or
  // releases it, or the slot is freed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= (reserved_q & ~unreserve_i & ~(slot_free_valid_i ? RAYS'(1) << slot_free_i : '0))
          | (reserve_i ? RAYS'(1) << pick : '0);
    end
  end

  // ==========================================================================
  // Assumptions
  // ==========================================================================

  // Brick events come with a pass at the brick stage. A pass group is one
  // pass or two in consecutive cycles. A pinned line is released only by an
  // invalidate, which names one brick slot, and each cache ends at most one
  // fill per cycle.
  logic [MSHRS-1:0] brick_drop;
  logic [MSHRS-1:0] brick_fill;
  logic [MSHRS-1:0] ind_fill;

  // A pass group reaches the brick stage only after its issue at the
  // indirection stage, so a ray's brick record of an earlier group sees a
  // new group only after that group was issued
  logic [ RAYS-1:0] started_q;
  logic [ RAYS-1:0] brick_joined;

  always_comb begin
    brick_joined = '0;
    if (alloc_i[BRICK] || merge_i[BRICK] || join_i[BRICK] || block_i[BRICK]) begin
      brick_joined[ray_i[BRICK]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) started_q <= '0;
    else started_q <= (started_q | (issue_i ? RAYS'(1) << ray_i[IND] : '0)) & ~brick_joined;
  end

  // Rays with a pass group in the cache, which leaves three cycles after its
  // last pass reaches the brick stage, and rays whose last pass is still to
  // reach it
  logic [RAYS-1:0]            flight_q;
  logic [RAYS-1:0]            ahead_q;
  logic [     2:0]            tail_valid_q;
  logic [     2:0][RAY_W-1:0] tail_ray_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q     <= '0;
      ahead_q      <= '0;
      tail_valid_q <= '0;
      tail_ray_q   <= '0;
    end else begin
      tail_valid_q <= {tail_valid_q[1:0], brick_pass_i && brick_last_i};
      tail_ray_q   <= {tail_ray_q[1:0], ray_i[BRICK]};
      for (int r = 0; r < RAYS; r++) begin
        if (tail_valid_q[2] && tail_ray_q[2] == RAY_W'(r)) flight_q[r] <= 1'b0;
        if (brick_pass_i && brick_last_i && ray_i[BRICK] == RAY_W'(r)) ahead_q[r] <= 1'b0;
        if (issue_i && ray_i[IND] == RAY_W'(r)) begin
          flight_q[r] <= 1'b1;
          ahead_q[r]  <= 1'b1;
        end
      end
    end
  end

  // Rays whose group waited in the indirection cache, so the served lane of
  // that group is pending at the brick stage
  logic [RAYS-1:0] ind_waited_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ind_waited_q <= '0;
    end else begin
      for (int r = 0; r < RAYS; r++) begin
        if (issue_i && ray_i[IND] == RAY_W'(r)) ind_waited_q[r] <= 1'b0;
        if ((alloc_i[IND] || merge_i[IND] || direct_i[IND] || join_i[IND] || block_i[IND] ||
             lost_i[IND]) && ray_i[IND] == RAY_W'(r)) begin
          ind_waited_q[r] <= 1'b1;
        end
      end
    end
  end

  assign brick_drop = (poison_i | (free_i & pinned)) & ~ind_q;
  assign brick_fill = fill_i & ~ind_q;
  assign ind_fill   = fill_i & ind_q;

  always_comb begin
    // Slot numbers of the build
    for (int c = 0; c < 2; c++) assume (ray_i[c] < RAY_W'(RAYS));
    assume (slot_free_i < RAY_W'(RAYS));
    assume (ray_done_i < RAY_W'(RAYS));
    if (rst_ni) begin
      for (int m = 0; m < MSHRS; m++) begin
        assume (!fill_i[m] || state_q[m] == MSHR_LIVE);
        assume (!poison_i[m] || state_q[m] == MSHR_LIVE);
        assume (!free_i[m] || state_q[m] == MSHR_FILLED);
        assume (!drain_i[m] || state_q[m] == MSHR_POISONED);
        assume (!(fill_i[m] && poison_i[m]));
      end
      assume ((brick_drop & (brick_drop - 1'b1)) == '0);
      assume ((brick_fill & (brick_fill - 1'b1)) == '0);
      assume ((ind_fill & (ind_fill - 1'b1)) == '0);
      assume (alloc_i != 2'b11);
      assume (alloc_i == '0 || state_q[alloc_index_i] == MSHR_IDLE);
      for (int c = 0; c < 2; c++) begin
        for (int m = 0; m < MSHRS; m++) begin
          assume (!(merge_i[c] && merge_target_i[c][m]) ||
              (state_q[m] == MSHR_LIVE && !fill_i[m] && !poison_i[m] && ind_q[m] == 1'(c)));
        end
        assume (!merge_i[c] || merge_target_i[c] != '0);
      end
      assume (brick_pass_i || (alloc_i[BRICK] == 1'b0 && merge_i[BRICK] == 1'b0 &&
          direct_i[BRICK] == 1'b0 && join_i[BRICK] == 1'b0 && block_i[BRICK] == 1'b0 &&
          !brick_replay_i));
      assume (u_waiters.u_records.group_q.valid == (brick_pass_i && !brick_first_i));
      assume (!u_waiters.u_records.group_q.valid || (ray_i[BRICK] == u_waiters.u_records.group_q.ray && brick_last_i));
      assume (!reserve_i || pick_valid);
      // A ray with a reservation always has an MSHR to allocate, so it
      // never meets the full file
      for (int c = 0; c < 2; c++) assume (!(join_i[c] && reserved_q[ray_i[c]]));
      assume (!finish_i || issue_i);
      assume (!step_i || (issue_i && !finish_i));
      assume (!brick_decided_i || brick_pass_i);
      assume (!brick_displaced_i || brick_pass_i);

      // The served lane is decided only if it waited in neither cache, and
      // not while a kept record of it names an MSHR whose fill is still due
      for (int c = 0; c < 2; c++) begin
        assume (!(brick_decided_i && u_waiters.u_turn.turn_pass_o[BRICK] &&
                  u_waiters.u_records.kept_q[c] &&
                  state_q[u_waiters.u_records.target_q[c][u_waiters.u_turn.holder_q]] ==
                  MSHR_LIVE));
      end
      assume (!(brick_decided_i && ind_waited_q[ray_i[BRICK]]));
      assume (!(brick_decided_i && u_waiters.u_turn.turn_pass_o[BRICK] &&
                (alloc_i[BRICK] || merge_i[BRICK] || direct_i[BRICK] || join_i[BRICK] ||
                 block_i[BRICK] || lost_i[BRICK])));
      assume (step_end_i < RAY_W'(RAYS));
      for (int c = 0; c < 2; c++) begin
        assume (!lost_i[c] || !(alloc_i[c] || join_i[c] || block_i[c]));
      end
      assume (!lost_i[BRICK] || brick_pass_i);
      // A step ends only while its ray has no pass group in flight
      assume (!(step_end_valid_i && flight_q[step_end_i]));
      // A way given back in the held set needs a hold
      assume (!way_held_i || hold_valid);
      // A ray issues again and is freed only once its last group has left
      // the cache, and its passes meet the stages only in between
      assume (!(slot_free_valid_i && flight_q[slot_free_i]));
      assume (!(issue_i && flight_q[ray_i[IND]]));
      assume (!brick_pass_i || ahead_q[ray_i[BRICK]]);
      assume (!(alloc_i[IND] || merge_i[IND] || direct_i[IND] || join_i[IND] || block_i[IND]) ||
              issue_i || ahead_q[ray_i[IND]]);
      assume (!(slot_free_valid_i && brick_pass_i && slot_free_i == ray_i[BRICK]));

      // An error finishes a ray at the output stage, after its last pass
      // left the brick stage and before it could issue again
      assume (!ray_done_valid_i || (flight_q[ray_done_i] && !ahead_q[ray_done_i]));

      // A ray has one pass group in flight, so no ray is at both stages
      assume (!(brick_pass_i && ray_i[IND] == ray_i[BRICK] &&
                (issue_i || alloc_i[IND] || merge_i[IND] || direct_i[IND] || join_i[IND] ||
                 block_i[IND])));

      // Each request has one answer, and the MSHR file never allocates in
      // the held set for another ray. The block set is the request's set.
      for (int c = 0; c < 2; c++) begin
        assume (32'(alloc_i[c]) + 32'(join_i[c]) + 32'(block_i[c]) <= 1);
        assume (!(alloc_i[c] && hold_valid && hold_ind == 1'(c) && hold_set == block_set_i[c] &&
                  hold_ray != ray_i[c]));
      end
      assume (!(brick_pass_i && brick_first_i) || started_q[ray_i[BRICK]]);
    end
  end

  // ==========================================================================
  // Lemmas
  // ==========================================================================

  // A record names a live or filled MSHR of its own cache
  logic record_wrong;

  always_comb begin
    record_wrong = 1'b0;
    for (int c = 0; c < 2; c++) begin
      for (int r = 0; r < RAYS; r++) begin
        if (u_waiters.u_records.held_q[c][r]) begin
          if (state_q[u_waiters.u_records.target_q[c][r]] == MSHR_IDLE ||
              state_q[u_waiters.u_records.target_q[c][r]] == MSHR_POISONED ||
              ind_q[u_waiters.u_records.target_q[c][r]] != 1'(c)) begin
            record_wrong = 1'b1;
          end
        end
      end
    end
  end

  l_record_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !record_wrong);

  // A ray owed a wake-up is in a mask, on the holder's full-file request or
  // holds a record of a live MSHR, and without the brick record once its
  // next group has issued
  logic [RAYS-1:0] live_brick;
  logic [RAYS-1:0] live_other;

  always_comb begin
    live_other = u_waiters.full_q | u_waiters.way_q |
        (u_waiters.holder_waiting ? RAYS'(1) << u_waiters.holder : '0);
    live_brick = '0;
    for (int r = 0; r < RAYS; r++) begin
      if (u_waiters.u_records.held_q[IND][r] && state_q[u_waiters.u_records.target_q[IND][r]] == MSHR_LIVE) begin
        live_other[r] = 1'b1;
      end
      if (u_waiters.u_records.held_q[BRICK][r] && state_q[u_waiters.u_records.target_q[BRICK][r]] == MSHR_LIVE) begin
        live_brick[r] = 1'b1;
      end
    end
  end

  l_joined_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (u_waiters.waiter_joined_q & ~(live_other | live_brick)) == '0);

  l_joined_started :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (u_waiters.waiter_joined_q & started_q & ~live_other) == '0);

  // Until its group reaches the brick stage, a ray owes its wait to the
  // indirection cache
  l_joined_started_ind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (u_waiters.waiter_joined_q & started_q & ~ind_waited_q) == '0);

  // An indirection record is taken after the issue of the ray's group, so
  // one that names a filled MSHR has woken its ray since. The record that
  // the first pass of a group took names a live MSHR at the second pass.
  // The holder's kept record is left out, and so is the record it still
  // holds after the served lane was decided, until its next issue.
  logic [RAYS-1:0] ind_pin;
  logic [RAYS-1:0] ind_kept;
  logic [RAYS-1:0] ind_was_kept_q;

  always_comb begin
    for (int r = 0; r < RAYS; r++) begin
      ind_kept[r] = u_waiters.u_records.kept_q[IND] && u_waiters.u_turn.holder_q == RAY_W'(r);
      ind_pin[r] = u_waiters.u_records.held_q[IND][r] &&
          state_q[u_waiters.u_records.target_q[IND][r]] == MSHR_FILLED &&
          !ind_kept[r] && !ind_was_kept_q[r];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ind_was_kept_q <= '0;
    end else begin
      for (int r = 0; r < RAYS; r++) begin
        ind_was_kept_q[r] <= (ind_was_kept_q[r] || ind_kept[r]) &&
            !(issue_i && ray_i[IND] == RAY_W'(r)) && !(slot_free_valid_i && slot_free_i == RAY_W'(r));
      end
    end
  end

  l_ind_pin_woken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ind_pin & ~u_waiters.waiter_woken_q) == '0);

  // A record that the deciding pass keeps for its group can name a filled
  // MSHR, because the served lane's own fill has arrived
  logic group_decided_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) group_decided_q <= 1'b0;
    else group_decided_q <= u_waiters.u_records.decide_keep;
  end

  l_group_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(u_waiters.u_records.group_q.valid && u_waiters.u_records.group_q.own) ||
      live_brick[u_waiters.u_records.group_q.ray] || group_decided_q);

  // A pass in the cache belongs to a ray in flight
  logic tail_lost;

  always_comb begin
    tail_lost = (ahead_q & ~flight_q) != '0;
    for (int k = 0; k < 3; k++) begin
      if (tail_valid_q[k] && !flight_q[tail_ray_q[k]]) tail_lost = 1'b1;
    end
  end

  l_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !tail_lost);

  // A ray with a reservation is neither in the full-file mask nor on the
  // holder's request
  l_full_unreserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (u_waiters.full_q & reserved_q) == '0 &&
      !(u_waiters.u_turn.holder_valid_q && u_waiters.u_turn.full_wait_q &&
        reserved_q[u_waiters.u_turn.holder_q]));

  // Kept records belong to a running turn
  l_kept_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_waiters.u_records.kept_q == '0 || u_waiters.u_turn.holder_valid_q);

  logic unused;
  assign unused = ^{waiting};

endmodule
