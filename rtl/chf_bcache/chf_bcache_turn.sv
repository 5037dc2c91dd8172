// ============================================================================
// chf_bcache_turn.sv : starved rays and the priority turn
// ============================================================================

module chf_bcache_turn
  import chf_pkg::*;
#(
    parameter  chf_cfg_t    CFG         = CHF_CFG,
    localparam int unsigned RAYS        = ray_slots(CFG),
    localparam int unsigned RAY_W       = $clog2(RAYS),
    localparam int unsigned COUNT_W     = $clog2(RAYS + 1),
    localparam int unsigned BRICK_SET_W = $clog2(CFG.cache_sets),
    localparam int unsigned IND_SET_W   = $clog2(CFG.ind_sets),
    localparam int unsigned SET_W       = BRICK_SET_W > IND_SET_W ? BRICK_SET_W : IND_SET_W,
    localparam int unsigned TURN_W      = 16
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic [       1:0][RAY_W-1:0] ray_i,
    input  logic                         issue_i,
    input  logic                         step_i,
    input  logic                         finish_i,
    input  logic                         brick_pass_i,
    input  logic                         brick_first_i,
    input  logic                         decided_i,
    input  logic [       1:0]            alloc_i,
    input  logic [       1:0]            lost_i,
    input  logic                         displaced_i,
    input  logic [       1:0]            join_i,
    input  logic [       1:0]            block_i,
    input  logic [       1:0][SET_W-1:0] block_set_i,
    input  logic                         reserve_i,
    input  logic [ RAY_W-1:0]            pick_i,
    input  logic                         holder_reserved_i,
    input  logic                         take_full_i,
    input  logic                         done_valid_i,
    input  logic [ RAY_W-1:0]            done_ray_i,
    input  logic                         ahead_pass_i,
    input  logic                         ahead_first_i,
    input  logic [ RAY_W-1:0]            ahead_ray_i,
    input  logic                         slot_free_valid_i,
    input  logic [ RAY_W-1:0]            slot_free_i,
    input  logic                         step_end_valid_i,
    input  logic [ RAY_W-1:0]            step_end_i,
    output logic [  RAYS-1:0]            starved_o,
    output logic                         holder_valid_o,
    output logic [ RAY_W-1:0]            holder_o,
    output logic [       1:0]            turn_pass_o,
    output logic [       1:0][LANES-1:0] wait_lanes_o,
    output logic                         served_done_o,
    output logic                         turn_release_o,
    output logic                         turn_end_o,
    output logic                         request_o,
    output logic                         request_next_o,
    output logic [ RAY_W-1:0]            holder_next_o,
    output logic                         holder_waiting_o,
    output logic                         holder_joined_o,
    output logic                         holder_return_o,
    output logic                         served_ahead_o,
    output logic                         hold_valid_o,
    output logic                         hold_ind_o,
    output logic [ SET_W-1:0]            hold_set_o,
    output logic                         hold_drop_o,
    output logic                         take_o,
    output logic [ RAY_W-1:0]            take_ray_o,
    output logic [TURN_W-1:0]            turn_count_o
);

  localparam int unsigned BRICK = 0;
  localparam int unsigned IND = 1;
  localparam int unsigned CACHES = 2;

  // ==========================================================================
  // Starved flags
  // ==========================================================================

  // A block, a full file or a lost allocation sets the flag of the ray at
  // either allocation stage, and so does a second fill beat displacement in
  // one step. The flag clears at the READY or DONE write-back of the step
  // and at the slot's free. The issue of a STEP or FINISH group also clears
  // it, because such a group starts a new step or has no lookup. A block in
  // the cycle of a STEP issue belongs to the new step, so it wins.
  logic [RAYS-1:0] starved_q;
  logic [RAYS-1:0] displaced_q;
  logic [RAYS-1:0] starved_set;
  logic [RAYS-1:0] displaced_set;
  logic [RAYS-1:0] step_end;
  logic [RAYS-1:0] ray_end;

  always_comb begin
    starved_set   = '0;
    displaced_set = '0;
    step_end      = '0;
    ray_end       = '0;
    for (int unsigned c = 0; c < CACHES; c++) begin
      if (block_i[c] || join_i[c] || lost_i[c]) starved_set[ray_i[c]] = 1'b1;
    end
    if (displaced_i) begin
      displaced_set[ray_i[BRICK]] = 1'b1;
      if (displaced_q[ray_i[BRICK]]) starved_set[ray_i[BRICK]] = 1'b1;
    end
    if (issue_i && (step_i || finish_i)) step_end[ray_i[IND]] = 1'b1;
    if (step_end_valid_i) step_end[step_end_i] = 1'b1;
    if (slot_free_valid_i) ray_end[slot_free_i] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      starved_q   <= '0;
      displaced_q <= '0;
    end else begin
      starved_q   <= ((starved_q & ~step_end) | starved_set) & ~ray_end;
      displaced_q <= ((displaced_q & ~step_end) | displaced_set) & ~ray_end;
    end
  end

  assign starved_o = starved_q;

  // ==========================================================================
  // Round-robin pick
  // ==========================================================================

  // The pick is registered to keep the slot search off the hand-over path.
  // A pick made before the last pointer move is not used, so every turn is
  // taken from the pointer that the previous one left.
  logic [RAY_W-1:0] pointer_q;
  logic [RAY_W-1:0] pick_q;
  logic             pick_any_q;
  logic             pick_fresh_q;
  logic [ RAYS-1:0] above;
  logic             found_above;
  logic             found_any;
  logic [RAY_W-1:0] pick_above;
  logic [RAY_W-1:0] pick_first;
  logic             holder_valid_q;
  logic [RAY_W-1:0] holder_q;
  logic             take;
  logic             turn_end;

  // The last slot is at or above every pointer value
  for (genvar r = 0; r < RAYS; r++) begin : g_above
    if (r == RAYS - 1) begin : g_last
      assign above[r] = starved_q[r];
    end else begin : g_compare
      assign above[r] = starved_q[r] && RAY_W'(r) >= pointer_q;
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
      .bits_i (starved_q),
      .found_o(found_any),
      .index_o(pick_first)
  );

  assign take = !holder_valid_q && pick_fresh_q && pick_any_q && starved_q[pick_q] &&
      !step_end[pick_q] && !ray_end[pick_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q    <= '0;
      pick_q       <= '0;
      pick_any_q   <= 1'b0;
      pick_fresh_q <= 1'b1;
    end else begin
      pick_q       <= found_above ? pick_above : pick_first;
      pick_any_q   <= found_any;
      pick_fresh_q <= !take;
      if (take) pointer_q <= pick_q == RAY_W'(RAYS - 1) ? '0 : pick_q + 1'b1;
    end
  end

  assign take_o     = take;
  assign take_ray_o = pick_q;

  // ==========================================================================
  // Holder
  // ==========================================================================

  // The holder's groups issued during its turn are turn groups. Lane 0 of
  // the first pass carries the lowest pending candidate, the served lane,
  // and no other lane of a turn group may wait.
  logic armed_q;
  logic holder_finish;

  assign turn_end = holder_valid_q && (step_end[holder_q] || ray_end[holder_q]);
  assign holder_finish = holder_valid_q && issue_i && finish_i && ray_i[IND] == holder_q;

  // A FINISH group of the holder is not a turn group, and its passes end
  // the holder's records as they would for any ray
  assign turn_pass_o[IND] = holder_valid_q && ray_i[IND] == holder_q &&
      (issue_i ? !step_i && !finish_i && !turn_end : armed_q);
  assign turn_pass_o[BRICK] = holder_valid_q && armed_q && brick_pass_i && ray_i[BRICK] == holder_q;

  assign wait_lanes_o[IND] = !turn_pass_o[IND] ? '1 : issue_i ? LANES'(1) : '0;
  assign wait_lanes_o[BRICK] = !turn_pass_o[BRICK] ? '1 : brick_first_i ? LANES'(1) : '0;

  assign served_done_o = turn_pass_o[BRICK] && brick_first_i && decided_i;
  assign turn_release_o = served_done_o || turn_end || holder_finish;

  // The served lane reaches the bank stage in the next cycle
  assign served_ahead_o = holder_valid_q && armed_q && ahead_pass_i && ahead_first_i &&
      ahead_ray_i == holder_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holder_valid_q <= 1'b0;
      holder_q       <= '0;
      armed_q        <= 1'b0;
    end else begin
      if (take) begin
        holder_valid_q <= 1'b1;
        holder_q       <= pick_q;
        armed_q        <= 1'b0;
      end else if (turn_end) begin
        holder_valid_q <= 1'b0;
        armed_q        <= 1'b0;
      end else if (issue_i && ray_i[IND] == holder_q) begin
        armed_q <= holder_valid_q && !finish_i;
      end
    end
  end

  // ==========================================================================
  // Full-file request
  // ==========================================================================

  // The holder waits on a full file from a join of any of its passes, or
  // from the take of a ray that was in the full-file mask, and never joins
  // the mask itself. The request is a level, so an MSHR that is already free
  // when the wait starts goes to the holder too. The wait ends at the grant,
  // the served lane's decision, a FINISH issue, an error finish and the end
  // of the turn.
  logic full_wait_q;
  logic full_wait_d;
  logic holder_join;
  logic holder_grant;
  logic holder_done;

  assign holder_join = holder_valid_q && !turn_end &&
      ((join_i[BRICK] && ray_i[BRICK] == holder_q) || (join_i[IND] && ray_i[IND] == holder_q));
  assign holder_grant = holder_valid_q && reserve_i && pick_i == holder_q;
  assign holder_done = holder_valid_q && done_valid_i && done_ray_i == holder_q;

  assign full_wait_d = take ? take_full_i : holder_valid_q && (full_wait_q || holder_join) &&
      !holder_grant && !turn_release_o && !holder_done;

  assign request_o = holder_valid_q && full_wait_q && !holder_reserved_i;
  assign request_next_o = full_wait_d && !(holder_valid_q && holder_reserved_i);
  assign holder_next_o = take ? pick_q : holder_q;
  assign holder_waiting_o = holder_valid_q && full_wait_q;
  assign holder_joined_o = holder_join && full_wait_d;

  // A holder still waiting when its turn ends goes back to the mask
  assign holder_return_o = turn_end && full_wait_q && !holder_reserved_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_wait_q <= 1'b0;
    end else begin
      full_wait_q <= full_wait_d;
    end
  end

  assign holder_valid_o = holder_valid_q;
  assign holder_o       = holder_q;
  assign turn_end_o     = turn_end;

  // ==========================================================================
  // Held set
  // ==========================================================================

  // A block of the served lane moves the hold to its set, and the served
  // lane's allocation there, its decision or an error finish of the holder
  // ends it. The hold is a register, so it reaches the grant one cycle after
  // the block.
  logic             hold_valid_q;
  logic             hold_ind_q;
  logic [SET_W-1:0] hold_set_q;
  logic             hold_valid_d;
  logic             hold_ind_d;
  logic [SET_W-1:0] hold_set_d;
  logic [      1:0] holder_block;
  logic [      1:0] holder_take;

  for (genvar c = 0; c < CACHES; c++) begin : g_hold
    assign holder_block[c] = block_i[c] && turn_pass_o[c];
    assign holder_take[c] = alloc_i[c] && turn_pass_o[c] && hold_valid_q &&
        hold_ind_q == 1'(c) && block_set_i[c] == hold_set_q;
  end

  always_comb begin
    hold_valid_d = hold_valid_q;
    hold_ind_d   = hold_ind_q;
    hold_set_d   = hold_set_q;
    if (holder_take != '0) hold_valid_d = 1'b0;
    for (int unsigned c = 0; c < CACHES; c++) begin
      if (holder_block[c]) begin
        hold_valid_d = 1'b1;
        hold_ind_d   = 1'(c);
        hold_set_d   = block_set_i[c];
      end
    end
    if (take || turn_release_o || holder_done) hold_valid_d = 1'b0;
  end

  // Rays blocked by the hold are woken when it ends or moves
  assign hold_drop_o = hold_valid_q &&
      !(hold_valid_d && hold_ind_d == hold_ind_q && hold_set_d == hold_set_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      hold_ind_q   <= 1'b0;
      hold_set_q   <= '0;
    end else begin
      hold_valid_q <= hold_valid_d;
      hold_ind_q   <= hold_ind_d;
      hold_set_q   <= hold_set_d;
    end
  end

  assign hold_valid_o = hold_valid_q;
  assign hold_ind_o   = hold_ind_q;
  assign hold_set_o   = hold_set_q;

  // ==========================================================================
  // Turn counter
  // ==========================================================================

  logic [TURN_W-1:0] turn_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_count_q <= '0;
    end else if (take) begin
      turn_count_q <= turn_count_q + 1'b1;
    end
  end

  assign turn_count_o = turn_count_q;

  // ==========================================================================
  // Properties
  // ==========================================================================

`ifdef CHF_FORMAL
  `define CHF_TURN_PROPERTIES
`elsif SYNTHESIS
`else
  `define CHF_TURN_PROPERTIES
`endif

`ifdef CHF_TURN_PROPERTIES
  // Turns of other rays while each ray is starved. A pick registered before
  // the ray became starved can pass it once, and every later turn moves the
  // pointer at least one slot nearer to it, so the count and the pointer's
  // distance to the ray add up to at most RAYS.
  logic [RAYS-1:0][COUNT_W-1:0] turn_seen_q;
  logic [RAYS-1:0]              turn_waits;
  logic [RAYS-1:0]              turn_waits_next;
  logic [RAYS-1:0]              turn_starved_q;
  logic                         turn_over;
  logic                         turn_far;
  logic                         turn_pick_late;

  function automatic logic [COUNT_W:0] turn_distance(logic [RAY_W-1:0] r);
    if (r >= pointer_q) return (COUNT_W + 1)'(r - pointer_q);
    return (COUNT_W + 1)'(r) + (COUNT_W + 1)'(RAYS) - (COUNT_W + 1)'(pointer_q);
  endfunction

  always_comb begin
    logic [COUNT_W:0] sum;
    turn_over      = 1'b0;
    turn_far       = 1'b0;
    turn_pick_late = 1'b0;
    for (int unsigned r = 0; r < RAYS; r++) begin
      turn_waits[r] = starved_q[r] && !(holder_valid_q && holder_q == RAY_W'(r));
      turn_waits_next[r] = ((starved_q[r] && !step_end[r]) || starved_set[r]) && !ray_end[r] &&
          !(take && pick_q == RAY_W'(r)) && !(holder_valid_q && !turn_end &&
          holder_q == RAY_W'(r));
      sum = {1'b0, turn_seen_q[r]} + turn_distance(RAY_W'(r));
      if (turn_waits[r] && turn_seen_q[r] > COUNT_W'(RAYS)) turn_over = 1'b1;
      if (turn_waits[r] && sum > (COUNT_W + 1)'(RAYS)) turn_far = 1'b1;

      // A fresh pick made while the ray was starved is at or before it
      if (pick_fresh_q && pick_any_q && turn_starved_q[r] && turn_distance(
              pick_q
          ) > turn_distance(
              RAY_W'(r)
          )) begin
        turn_pick_late = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_seen_q    <= '0;
      turn_starved_q <= '0;
    end else begin
      turn_starved_q <= starved_q;
      for (int unsigned r = 0; r < RAYS; r++) begin
        if (!turn_waits_next[r]) turn_seen_q[r] <= '0;
        else if (take && turn_waits[r]) turn_seen_q[r] <= turn_seen_q[r] + 1'b1;
      end
    end
  end

  // A starved ray takes the turn within RAYS turns of other rays
  f_turn_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !turn_over);

  f_turn_pointer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !turn_far && !turn_pick_late);

  // The holder is starved, and the hold and the full-file flag live only in
  // a turn
  f_holder_starved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(holder_valid_q && !starved_q[holder_q]) && !(hold_valid_q && !holder_valid_q) &&
      !(full_wait_q && !holder_valid_q) && !(armed_q && !holder_valid_q));

  // Only the served lane of a turn group may wait, so the holder's records
  // and its reservation are taken for one lane
  f_served_lane :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(turn_pass_o[IND] && (wait_lanes_o[IND] & ~LANES'(1)) != '0) &&
      !(turn_pass_o[BRICK] && (wait_lanes_o[BRICK] & ~LANES'(1)) != '0) &&
      !(turn_pass_o[IND] && !issue_i && wait_lanes_o[IND] != '0) &&
      !(turn_pass_o[BRICK] && !brick_first_i && wait_lanes_o[BRICK] != '0));

  // A holder that holds a reservation is not offered another
  f_holder_one_reservation :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(request_o && holder_reserved_i));

  // The request starts only at a join of the holder or a take, and each of
  // its ends clears it in the next cycle
  logic wait_was_q;
  logic wait_cause_q;
  logic wait_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_was_q   <= 1'b0;
      wait_cause_q <= 1'b0;
      wait_end_q   <= 1'b0;
    end else begin
      wait_was_q   <= full_wait_q;
      wait_cause_q <= holder_join || take;
      wait_end_q   <= full_wait_q && (holder_grant || turn_release_o || holder_done);
    end
  end

  f_request_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(full_wait_q && !wait_was_q && !wait_cause_q));

  f_request_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(wait_end_q && full_wait_q));

  // An error finish of the holder ends its hold in the next cycle
  logic done_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_seen_q <= 1'b0;
    end else begin
      done_seen_q <= holder_done;
    end
  end

  f_hold_error_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(done_seen_q && hold_valid_q));

  f_slot_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pointer_q < RAY_W'(RAYS) && (!pick_any_q || pick_q < RAY_W'(RAYS)) &&
      holder_q < RAY_W'(RAYS));

  c_turn_taken :
  cover property (@(posedge clk_i) disable iff (!rst_ni) take && turn_seen_q[pick_q] != '0);

  c_turn_after_many :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      take && turn_seen_q[pick_q] >= COUNT_W'(2));

  c_hold_moved :
  cover property (@(posedge clk_i) disable iff (!rst_ni) hold_drop_o && hold_valid_d);

  c_holder_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) request_o && reserve_i);

  c_take_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) take && take_full_i);

  c_served_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni) served_done_o && hold_valid_q);

  c_hold_error_end :
  cover property (@(posedge clk_i) disable iff (!rst_ni) holder_done && hold_valid_q);

`ifndef CHF_FORMAL
  a_request_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(full_wait_q && !wait_was_q && !wait_cause_q))
  else $error("chf_bcache_turn holder request set without a join or a take");

  a_request_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(wait_end_q && full_wait_q))
  else $error("chf_bcache_turn holder request outlived its grant, decision or turn");

  a_request_unreserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(request_o && holder_reserved_i))
  else $error("chf_bcache_turn holder request while it holds a reservation");

  for (genvar r = 0; r < RAYS; r++) begin : g_turn_bound
    a_turn_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        turn_waits[r] |-> turn_seen_q[r] <= COUNT_W'(RAYS))
    else $error("chf_bcache_turn ray %0d saw more than %0d turns while starved", r, RAYS);
  end
`endif
  `undef CHF_TURN_PROPERTIES
`endif

endmodule
