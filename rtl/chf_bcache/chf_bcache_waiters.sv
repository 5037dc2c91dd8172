// ============================================================================
// chf_bcache_waiters.sv : waiter masks, reservations and wake-ups
// ============================================================================

module chf_bcache_waiters
  import chf_pkg::*;
#(
    parameter  chf_cfg_t    CFG         = CHF_CFG,
    localparam int unsigned RAYS        = ray_slots(CFG),
    localparam int unsigned MSHRS       = CFG.mshrs,
    localparam int unsigned MSHR_W      = MSHRS > 1 ? $clog2(MSHRS) : 1,
    localparam int unsigned RAY_W       = $clog2(RAYS),
    localparam int unsigned BRICK_SET_W = $clog2(CFG.cache_sets),
    localparam int unsigned IND_SET_W   = $clog2(CFG.ind_sets),
    localparam int unsigned SET_W       = BRICK_SET_W > IND_SET_W ? BRICK_SET_W : IND_SET_W,
    localparam int unsigned TURN_W      = 16
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic [       1:0]            alloc_i,
    input  logic [MSHR_W-1:0]            alloc_index_i,
    input  logic [       1:0][RAY_W-1:0] ray_i,
    input  logic [       1:0]            merge_i,
    input  logic [       1:0][MSHRS-1:0] merge_target_i,
    input  logic [       1:0]            direct_i,
    input  logic                         issue_i,
    input  logic                         step_i,
    input  logic                         finish_i,
    input  logic [       1:0]            join_i,
    input  logic [       1:0]            lost_i,
    input  logic [ MSHRS-1:0]            poison_i,
    input  logic [ MSHRS-1:0]            fill_i,
    input  logic [ MSHRS-1:0]            free_i,
    input  logic [ MSHRS-1:0]            filled_i,
    input  logic [ MSHRS-1:0]            ind_i,
    input  logic                         brick_pass_i,
    input  logic                         brick_first_i,
    input  logic                         brick_last_i,
    input  logic                         brick_replay_i,
    input  logic                         brick_decided_i,
    input  logic                         brick_displaced_i,
    input  logic                         look_ind_i,
    input  logic [       1:0]            block_i,
    input  logic [       1:0][SET_W-1:0] block_set_i,
    input  logic                         way_free_i,
    input  logic                         way_free_held_i,
    input  logic                         reserve_i,
    input  logic                         pick_reserved_i,
    input  logic                         holder_reserved_i,
    input  logic                         ahead_pass_i,
    input  logic                         ahead_first_i,
    input  logic [ RAY_W-1:0]            ahead_ray_i,
    input  logic                         slot_free_valid_i,
    input  logic [ RAY_W-1:0]            slot_free_i,
    input  logic                         ray_done_valid_i,
    input  logic [ RAY_W-1:0]            ray_done_i,
    input  logic                         step_end_valid_i,
    input  logic [ RAY_W-1:0]            step_end_i,
    output logic                         full_waiting_o,
    output logic                         request_o,
    output logic                         served_ahead_o,
    output logic                         pick_valid_o,
    output logic [ RAY_W-1:0]            pick_o,
    output logic [ MSHRS-1:0]            pinned_o,
    output logic [  RAYS-1:0]            waiting_o,
    output logic [       1:0][LANES-1:0] wait_lanes_o,
    output logic [       1:0]            served_o,
    output logic [       1:0]            served_pinned_o,
    output logic                         turn_release_o,
    output logic                         done_valid_o,
    output logic [ RAY_W-1:0]            done_ray_o,
    output logic                         hold_valid_o,
    output logic                         hold_ind_o,
    output logic [ SET_W-1:0]            hold_set_o,
    output logic [ RAY_W-1:0]            hold_ray_o,
    output logic [ RAY_W-1:0]            holder_next_o,
    output logic                         turn_valid_o,
    output logic                         turn_start_o,
    output logic                         turn_end_o,
    output logic [TURN_W-1:0]            turn_count_o,
    output logic                         wake_valid_o,
    output logic [  RAYS-1:0]            wake_mask_o
);

  localparam int unsigned BRICK = 0;
  localparam int unsigned IND = 1;
  localparam int unsigned CACHES = 2;

  logic [RAYS-1:0] freed;
  logic [RAYS-1:0] finished;
  logic [RAYS-1:0] full_q;
  logic [RAYS-1:0] way_q;
  logic [RAYS-1:0] wake;

  // A ray finished by an error line leaves the masks one cycle later, which
  // keeps the output stage's lane check off the pick and mask paths
  logic done_valid_q;
  logic [RAY_W-1:0] done_ray_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_ray_q   <= '0;
    end else begin
      done_valid_q <= ray_done_valid_i;
      done_ray_q   <= ray_done_i;
    end
  end

  assign done_valid_o = done_valid_q;
  assign done_ray_o   = done_ray_q;
  assign freed        = slot_free_valid_i ? RAYS'(1) << slot_free_i : '0;
  assign finished     = done_valid_q ? RAYS'(1) << done_ray_q : '0;

  // ==========================================================================
  // Priority turn
  // ==========================================================================

  logic [ RAYS-1:0] starved;
  logic             holder_valid;
  logic [RAY_W-1:0] holder;
  logic [      1:0] turn_pass;
  logic             served_done;
  logic             turn_release;
  logic             turn_end;
  logic             request;
  logic             request_next;
  logic [RAY_W-1:0] holder_next;
  logic             holder_waiting;
  logic             holder_joined;
  logic             holder_return;
  logic             hold_drop;
  logic             take;
  logic [RAY_W-1:0] take_ray;
  logic             take_full;
  logic [RAY_W-1:0] pick_q;

  chf_bcache_turn #(
      .CFG(CFG)
  ) u_turn (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ray_i            (ray_i),
      .issue_i          (issue_i),
      .step_i           (step_i),
      .finish_i         (finish_i),
      .brick_pass_i     (brick_pass_i),
      .brick_first_i    (brick_first_i),
      .decided_i        (brick_decided_i),
      .alloc_i          (alloc_i),
      .lost_i           (lost_i),
      .displaced_i      (brick_displaced_i),
      .join_i           (join_i),
      .block_i          (block_i),
      .block_set_i      (block_set_i),
      .reserve_i        (reserve_i),
      .pick_i           (pick_q),
      .holder_reserved_i(holder_reserved_i),
      .take_full_i      (take_full),
      .done_valid_i     (done_valid_q),
      .done_ray_i       (done_ray_q),
      .ahead_pass_i     (ahead_pass_i),
      .ahead_first_i    (ahead_first_i),
      .ahead_ray_i      (ahead_ray_i),
      .slot_free_valid_i(slot_free_valid_i),
      .slot_free_i      (slot_free_i),
      .step_end_valid_i (step_end_valid_i),
      .step_end_i       (step_end_i),
      .starved_o        (starved),
      .holder_valid_o   (holder_valid),
      .holder_o         (holder),
      .turn_pass_o      (turn_pass),
      .wait_lanes_o     (wait_lanes_o),
      .served_done_o    (served_done),
      .turn_release_o   (turn_release),
      .turn_end_o       (turn_end),
      .request_o        (request),
      .request_next_o   (request_next),
      .holder_next_o    (holder_next),
      .holder_waiting_o (holder_waiting),
      .holder_joined_o  (holder_joined),
      .holder_return_o  (holder_return),
      .served_ahead_o   (served_ahead_o),
      .hold_valid_o     (hold_valid_o),
      .hold_ind_o       (hold_ind_o),
      .hold_set_o       (hold_set_o),
      .hold_drop_o      (hold_drop),
      .take_o           (take),
      .take_ray_o       (take_ray),
      .turn_count_o     (turn_count_o)
  );

  assign hold_ray_o = holder;
  assign holder_next_o = holder_next;
  assign turn_valid_o = holder_valid;
  assign turn_start_o = take;
  assign turn_end_o = turn_end;
  assign turn_release_o = turn_release;
  assign served_o = turn_pass;
  assign request_o = request;

  // A ray in the full-file mask that takes the turn leaves the mask and
  // waits on the holder's request instead, unless it is granted a
  // reservation in that cycle. A join of that ray in the take cycle counts
  // the same way, because the holder is not yet valid to catch it.
  logic take_join;

  assign take_join = (join_i[BRICK] && ray_i[BRICK] == take_ray) ||
      (join_i[IND] && ray_i[IND] == take_ray);
  assign take_full = take && (full_q[take_ray] || take_join) &&
      !(reserve_i && pick_q == take_ray) && !freed[take_ray] && !finished[take_ray];

  // ==========================================================================
  // Records
  // ==========================================================================

  logic [CACHES-1:0][RAYS-1:0]             held;
  logic [CACHES-1:0][RAYS-1:0][MSHR_W-1:0] target;
  logic [CACHES-1:0]                       kept;
  logic [  RAYS-1:0]                       stop_wake;
  logic                                    stop_any;
  logic [CACHES-1:0]                       stage_wake;

  chf_bcache_records #(
      .CFG(CFG)
  ) u_records (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_i          (alloc_i),
      .alloc_index_i    (alloc_index_i),
      .ray_i            (ray_i),
      .merge_i          (merge_i),
      .merge_target_i   (merge_target_i),
      .poison_i         (poison_i),
      .fill_i           (fill_i),
      .free_i           (free_i),
      .filled_i         (filled_i),
      .ind_i            (ind_i),
      .brick_pass_i     (brick_pass_i),
      .brick_first_i    (brick_first_i),
      .brick_last_i     (brick_last_i),
      .brick_replay_i   (brick_replay_i),
      .look_ind_i       (look_ind_i),
      .slot_free_valid_i(slot_free_valid_i),
      .slot_free_i      (slot_free_i),
      .holder_i         (holder),
      .turn_pass_i      (turn_pass),
      .served_done_i    (served_done),
      .turn_release_i   (turn_release),
      .held_o           (held),
      .target_o         (target),
      .kept_o           (kept),
      .pinned_o         (pinned_o),
      .stop_wake_o      (stop_wake),
      .stop_any_o       (stop_any),
      .stage_wake_o     (stage_wake)
  );

  assign waiting_o = full_q | way_q | held[BRICK] | held[IND] |
      (holder_waiting ? RAYS'(1) << holder : '0);

  for (genvar c = 0; c < CACHES; c++) begin : g_served_pinned
    assign served_pinned_o[c] = kept[c] && held[c][holder] && filled_i[target[c][holder]];
  end
  // ==========================================================================
  // Reservation pick
  // ==========================================================================

  // The pick is registered to keep the slot search out of the grant path,
  // so it is checked against the mask again before it is used. The holder's
  // request takes every reservation ahead of the round-robin, and the
  // pointer stays where it was.
  logic [RAY_W-1:0] pointer_q;
  logic             pick_gone;
  logic             pick_any_q;
  logic             pick_holder_q;
  logic [RAY_W-1:0] pick;
  logic [RAY_W-1:0] pick_above;
  logic [ RAYS-1:0] above;
  logic             found_above;
  logic             found_any;

  // The last slot is at or above every pointer value
  for (genvar r = 0; r < RAYS; r++) begin : g_above
    if (r == RAYS - 1) begin : g_last
      assign above[r] = full_q[r];
    end else begin : g_compare
      assign above[r] = full_q[r] && RAY_W'(r) >= pointer_q;
    end
  end

  chf_bcache_first #(
      .N(RAYS)
  ) u_first_above (
      .bits_i (above),
      .found_o(found_above),
      .index_o(pick_above)
  );

  chf_bcache_first #(
      .N(RAYS)
  ) u_first_any (
      .bits_i (full_q),
      .found_o(found_any),
      .index_o(pick)
  );

  // The pick follows the request of the next cycle, so a holder that meets
  // the full file is picked in the cycle in which its request rises
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q     <= '0;
      pick_q        <= '0;
      pick_any_q    <= 1'b0;
      pick_holder_q <= 1'b0;
    end else begin
      pick_holder_q <= request_next;
      pick_q        <= request_next ? holder_next : found_above ? pick_above : pick;
      pick_any_q    <= found_any;
      if (reserve_i && !pick_holder_q) pointer_q <= pick_q == RAY_W'(RAYS - 1) ? '0 : pick_q + 1'b1;
    end
  end

  // A pick made before its ray issued a finish, or before the ray was
  // finished by an error, is dropped in that cycle, because that ray issues
  // no further pass. A ray that already holds a reservation is not picked.
  assign pick_gone = (issue_i && finish_i && ray_i[IND] == pick_q) || finished[pick_q] ||
      pick_reserved_i;

  assign full_waiting_o = full_q != '0 || request;
  assign pick_o = pick_q;

  assign pick_valid_o = !freed[pick_q] && !pick_gone &&
      ((pick_holder_q && request && holder == pick_q) || (pick_any_q && full_q[pick_q]));

  // ==========================================================================
  // Wake-ups
  // ==========================================================================

  // A fill or a poison wakes the rays whose records name it, and a
  // reservation wakes its ray. A way given back wakes the whole way mask, or
  // only the holder in the held set, and the end or move of the hold wakes
  // the mask too. A ray that takes the turn while parked is woken, so it
  // issues a turn group.
  logic [RAYS-1:0] way_woken;
  logic            holder_way;
  logic            take_wake;
  logic [     1:0] block_wake;
  logic [     1:0] direct_live;
  logic [     1:0] block_live;
  logic [     1:0] stage_live;
  logic            way_open;
  logic            wake_any;

  assign way_open   = way_free_i || hold_drop;
  assign way_woken  = way_open ? way_q : '0;
  assign holder_way = way_free_held_i && holder_valid && !freed[holder];
  assign take_wake  = take && waiting_o[take_ray];

  // A ray that blocks in the cycle of a way given back, or of the end of a
  // hold, is woken, because its search could not see either
  for (genvar c = 0; c < CACHES; c++) begin : g_block_wake
    assign block_wake[c] = block_i[c] && (way_open || (way_free_held_i && turn_pass[c]));
  end

  always_comb begin
    wake = stop_wake | way_woken;
    for (int unsigned c = 0; c < CACHES; c++) begin
      if (direct_i[c]) wake[ray_i[c]] = 1'b1;
      if (block_wake[c]) wake[ray_i[c]] = 1'b1;
      if (stage_wake[c]) wake[ray_i[c]] = 1'b1;
    end
    if (reserve_i) wake[pick_q] = 1'b1;
    if (take_wake) wake[take_ray] = 1'b1;
    if (holder_way) wake[holder] = 1'b1;
    wake &= ~freed;
  end

  // The valid bit is built from its terms, so the wide OR stays off the
  // path from the allocation stage
  for (genvar c = 0; c < CACHES; c++) begin : g_live
    assign direct_live[c] = direct_i[c] && !(slot_free_valid_i && slot_free_i == ray_i[c]);
    assign block_live[c]  = block_wake[c] && !(slot_free_valid_i && slot_free_i == ray_i[c]);
    assign stage_live[c]  = stage_wake[c] && !(slot_free_valid_i && slot_free_i == ray_i[c]);
  end

  assign wake_any = stop_any || (way_open && (way_q & ~freed) != '0) || direct_live != '0 ||
      block_live != '0 || stage_live != '0 || reserve_i || take_wake || holder_way;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_valid_o <= 1'b0;
      wake_mask_o  <= '0;
    end else begin
      wake_valid_o <= wake_any;
      wake_mask_o  <= wake;
    end
  end

  // ==========================================================================
  // Full-file and way masks
  // ==========================================================================

  logic [RAYS-1:0] full_d;
  logic [RAYS-1:0] way_d;

  // A new pass group leaves the full-file and way masks, and rejoins if it
  // still finds the file full or its set held. A ray finished by an error
  // leaves both for good.
  always_comb begin
    full_d = full_q;
    if (holder_return) full_d[holder] = 1'b1;
    if (take_full) full_d[take_ray] = 1'b0;
    if (issue_i) full_d[ray_i[IND]] = 1'b0;
    for (int unsigned c = 0; c < CACHES; c++) begin
      if (join_i[c] && !(holder_joined && ray_i[c] == holder) &&
          !(take_full && ray_i[c] == take_ray)) begin
        full_d[ray_i[c]] = 1'b1;
      end
    end
    if (reserve_i) full_d[pick_q] = 1'b0;
    full_d &= ~freed & ~finished;

    way_d = way_q & ~way_woken;
    if (holder_way) way_d[holder] = 1'b0;
    if (issue_i) way_d[ray_i[IND]] = 1'b0;
    for (int unsigned c = 0; c < CACHES; c++) begin
      if (block_i[c] && !block_wake[c]) way_d[ray_i[c]] = 1'b1;
    end
    way_d &= ~freed & ~finished;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q <= '0;
      way_q  <= '0;
    end else begin
      full_q <= full_d;
      way_q  <= way_d;
    end
  end

  // ==========================================================================
  // Unused
  // ==========================================================================

  logic unused_waiters;
  assign unused_waiters = ^{starved};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_issue_leaves_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_i && !(join_i[0] && ray_i[0] == ray_i[IND]) && !join_i[IND] |=> !full_q[$past(
      ray_i[IND]
  )])
  else $error("chf_bcache_waiters new pass group left its ray in the full-file mask");

  a_wake_valid_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wake_any == (wake != '0))
  else $error("chf_bcache_waiters wake valid differs from the mask");

  a_reserve_waiter :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reserve_i |-> pick_valid_o)
  else $error("chf_bcache_waiters reservation without a valid pick");

  // A ray in the full-file mask never holds a reservation, so the pick is
  // never held up by one
  a_reserve_unheld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reserve_i |-> !pick_reserved_i)
  else $error("chf_bcache_waiters second reservation for one ray");

  a_holder_out_of_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(holder_waiting && full_q[holder]))
  else $error("chf_bcache_waiters holder both in the full-file mask and on its request");

  a_pick_unreserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_any_q && full_q[pick_q] && !pick_holder_q |-> !pick_reserved_i)
  else $error("chf_bcache_waiters full-file waiter already holds a reservation");
`endif

  // ==========================================================================
  // Properties
  // ==========================================================================

`ifdef CHF_FORMAL
  `define CHF_WAITERS_PROPERTIES
`elsif SYNTHESIS
`else
  `define CHF_WAITERS_PROPERTIES
`endif

`ifdef CHF_WAITERS_PROPERTIES
  // Rays that entered a mask or took a record and have not been woken,
  // finished, freed or reissued. A wake-up after the issue of a pass group
  // sets the ray's flag in the scheduler, so a later wait of that group is
  // owed nothing.
  logic [RAYS-1:0] waiter_woken_q;
  logic [RAYS-1:0] waiter_joined_q;
  logic [RAYS-1:0] waiter_joined;
  logic [RAYS-1:0] waiter_issued;
  logic [RAYS-1:0] waiter_due;
  logic [RAYS-1:0] waiter_due_q;
  logic [RAYS-1:0] waiter_way_due_q;
  logic [RAYS-1:0] waiter_woken;

  assign waiter_issued = issue_i ? RAYS'(1) << ray_i[IND] : '0;
  assign waiter_woken  = wake_valid_o ? wake_mask_o : '0;

  always_comb begin
    waiter_joined = '0;
    for (int unsigned c = 0; c < CACHES; c++) begin
      if (alloc_i[c]) waiter_joined[ray_i[c]] = 1'b1;
      if (merge_i[c] && (merge_target_i[c] & ~poison_i) != '0) waiter_joined[ray_i[c]] = 1'b1;
      if (join_i[c]) waiter_joined[ray_i[c]] = 1'b1;
      if (block_i[c]) waiter_joined[ray_i[c]] = 1'b1;
    end
  end

  // Rays owed a wake-up in the next cycle: every record that names a filling
  // or poisoned MSHR, every indirection record at a range poison, and the
  // way mask when a way is given back or a hold ends
  always_comb begin
    waiter_due = '0;
    for (int unsigned c = 0; c < CACHES; c++) begin
      for (int unsigned r = 0; r < RAYS; r++) begin
        if (held[c][r] && (fill_i[target[c][r]] || poison_i[target[c][r]])) begin
          waiter_due[r] = 1'b1;
        end
        if (c == IND && held[c][r] && (poison_i & ind_i) != '0) waiter_due[r] = 1'b1;
      end
    end
    waiter_due &= ~freed;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiter_joined_q  <= '0;
      waiter_woken_q   <= '0;
      waiter_due_q     <= '0;
      waiter_way_due_q <= '0;
    end else begin
      waiter_woken_q <= (waiter_woken_q & ~waiter_issued) | wake;
      waiter_joined_q <= ((waiter_joined_q & ~waiter_issued) |
          (waiter_joined & ~(waiter_woken_q & ~waiter_issued))) & ~wake & ~freed & ~finished;
      waiter_due_q <= waiter_due;
      waiter_way_due_q <= way_open ? way_q & ~freed : '0;
    end
  end

  // Nothing is lost: a waiting ray leaves its record and masks only with a
  // wake-up
  f_waiter_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (waiter_joined_q & ~waiting_o) == '0);

  // A fill or a poison wakes the rays whose records name it one cycle later
  f_wake_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (waiter_due_q & ~waiter_woken) == '0);

  // A way given back or a hold that ends wakes the whole way mask
  f_way_woken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (waiter_way_due_q & ~waiter_woken) == '0);

  // The holder is reserved an MSHR only while it holds none, and the pick
  // never names a ray that holds one
  f_one_reservation :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(reserve_i && pick_reserved_i));

  f_holder_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(pick_holder_q && request && (!holder_valid || pick_q != holder)));

  f_slot_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pointer_q < RAY_W'(RAYS));

  c_holder_reserved :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      reserve_i && pick_holder_q && full_q != '0);

  c_hold_wakes :
  cover property (@(posedge clk_i) disable iff (!rst_ni) hold_drop && way_q != '0);
  `undef CHF_WAITERS_PROPERTIES
`endif

endmodule
