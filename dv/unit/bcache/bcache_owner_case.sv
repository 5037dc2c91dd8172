// ============================================================================
// bcache_owner_case.sv : directed way-owner cases at the waiter ports
// ============================================================================

module bcache_owner_case
  import chf_pkg::*;
#(
    parameter chf_cfg_t CFG  = CHF_CFG,
    parameter int       CASE = 7
) (
    output bit done_o,
    output int errors_o
);

  // ==========================================================================
  // Cases
  // ==========================================================================

  // 7: a turn ends one cycle after the picked ray issued, and a way is given
  //    back in the next cycle
  // 8: a ray picked in the cycle its last pass group issues
  // 9: an owner whose group finds the MSHR file full, against a reserved ray
  //    that the hold blocks
  // 10: an owner whose group allocates for its indirection line and returns
  //    without meeting the owned set
  // 11: an owner that waits on a full file and is finished by an error line
  // 12: an owner that waits on a full file and issues a finish in the cycle
  //    an MSHR frees
  localparam int STALE_PICK = 7;
  localparam int PICK_AT_ISSUE = 8;
  localparam int FULL_OWNER = 9;
  localparam int OTHER_LINE = 10;
  localparam int ERROR_OWNER = 11;
  localparam int FINISH_OWNER = 12;

  localparam int RAYS = int'(ray_slots(CFG));
  localparam int MSHRS = CFG.mshrs;
  localparam int RAY_W = $clog2(RAYS);
  localparam int MSHR_W = MSHRS > 1 ? $clog2(MSHRS) : 1;
  localparam int BRICK_SET_W = $clog2(CFG.cache_sets);
  localparam int IND_SET_W = $clog2(CFG.ind_sets);
  localparam int SET_W = BRICK_SET_W > IND_SET_W ? BRICK_SET_W : IND_SET_W;

  localparam int BRICK = 0;
  localparam int IND = 1;

  // A pass reaches the brick allocation stage four cycles after its issue
  localparam int BRICK_DELAY = 4;
  localparam int RETURN_DELAY = 12;
  localparam int CASE_LIMIT = 4000;

  // Rays of the cases, in slot order B < C < D < A so that the round-robin
  // pick from slot 0 meets B first
  localparam int RAY_A = 5;
  localparam int RAY_B = 1;
  localparam int RAY_C = 2;
  localparam int RAY_D = 3;
  localparam int HELD_SET = 3;

  // ==========================================================================
  // Unit
  // ==========================================================================

  logic                         clk;
  logic                         rst_n;
  logic [       1:0]            alloc;
  logic [MSHR_W-1:0]            alloc_index;
  logic [       1:0][RAY_W-1:0] ray;
  logic                         issue;
  logic                         finish;
  logic [       1:0]            join_full;
  logic                         brick_pass;
  logic                         brick_first;
  logic                         brick_last;
  logic [       1:0]            block;
  logic [       1:0][SET_W-1:0] block_set;
  logic                         way_free;
  logic                         reserve;
  logic                         slot_free_valid;
  logic [ RAY_W-1:0]            slot_free;
  logic                         finished_valid;
  logic [ RAY_W-1:0]            finished_ray;
  logic                         full_waiting;
  logic                         pick_valid;
  logic [ RAY_W-1:0]            pick;
  logic [ MSHRS-1:0]            pinned;
  logic [  RAYS-1:0]            waiting;
  logic                         hold_valid;
  logic                         hold_ind;
  logic [ SET_W-1:0]            hold_set;
  logic [ RAY_W-1:0]            hold_owner;
  logic                         wake_valid;
  logic [  RAYS-1:0]            wake_mask;

  chf_bcache_waiters #(
      .CFG(CFG)
  ) u_waiters (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .alloc_i          (alloc),
      .alloc_index_i    (alloc_index),
      .ray_i            (ray),
      .merge_i          ('0),
      .merge_target_i   ('0),
      .direct_i         ('0),
      .issue_i          (issue),
      .finish_i         (finish),
      .join_i           (join_full),
      .poison_i         ('0),
      .fill_i           ('0),
      .free_i           ('0),
      .filled_i         ('0),
      .ind_i            ('0),
      .brick_pass_i     (brick_pass),
      .brick_first_i    (brick_first),
      .brick_last_i     (brick_last),
      .brick_replay_i   (1'b0),
      .look_ind_i       (issue),
      .block_i          (block),
      .block_set_i      (block_set),
      .way_free_i       (way_free),
      .reserve_i        (reserve),
      .slot_free_valid_i(slot_free_valid),
      .slot_free_i      (slot_free),
      .ray_done_valid_i (finished_valid),
      .ray_done_i       (finished_ray),
      .full_waiting_o   (full_waiting),
      .pick_valid_o     (pick_valid),
      .pick_o           (pick),
      .pinned_o         (pinned),
      .waiting_o        (waiting),
      .hold_valid_o     (hold_valid),
      .hold_ind_o       (hold_ind),
      .hold_set_o       (hold_set),
      .hold_owner_o     (hold_owner),
      .wake_valid_o     (wake_valid),
      .wake_mask_o      (wake_mask)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // Pass schedule
  // ==========================================================================

  typedef enum int {
    OUT_NONE,
    OUT_BLOCK,
    OUT_ALLOC,
    OUT_JOIN,
    OUT_MODEL
  } outcome_e;

  typedef struct {
    int       ray;
    outcome_e outcome;
  } brick_event_t;

  int           errors;
  int           cycle;
  int           issue_at    [int];
  brick_event_t brick_at    [int];
  int           free_at     [int];
  bit           way_free_at [int];
  bit           ind_alloc_at[int];
  int           done_at     [int];
  bit           finish_at   [int];
  bit           offer_at    [int];

  task automatic fail(string message);
    errors++;
    $display("ERROR at cycle %0d (case %0d): %s", cycle, CASE, message);
  endtask

  // One pass group of one pass, at the brick stage four cycles after issue
  task automatic group(int r, int at, outcome_e outcome);
    if (issue_at.exists(at) || brick_at.exists(at + BRICK_DELAY)) begin
      fail($sformatf("setup: two passes of one stage in cycle %0d", at));
    end
    issue_at[at] = r;
    brick_at[at+BRICK_DELAY] = '{ray: r, outcome: outcome};
  endtask

  // ==========================================================================
  // Full-file model
  // ==========================================================================

  // Case 9 stands in for the MSHR file: every MSHR is live but the ones the
  // case frees, each reserved for the waiter that the unit picks. A
  // reservation is used or released by the group that its ray issues after
  // the grant. The held set has no way until the case gives one back.
  localparam int FULL_RAYS = 4;
  localparam int FULL_Q0 = 6;
  localparam int FREE_GAP = 40;

  bit ray_ready [RAYS];
  bit ray_flight[RAYS];
  bit ray_flag  [RAYS];
  bit ray_park  [RAYS];
  int ray_return[RAYS];
  bit ray_done  [RAYS];
  int ray_set   [RAYS];

  bit reserved;
  bit reserve_armed;
  int reserve_ray;
  int spare;
  int next_index;
  int set_free;
  int ways_given;

  // Owner of the held set, the owner when its first way was given back, and
  // the cycle and ray of each allocation in the held set
  bit owner_was_valid;
  int owner_was;
  int first_owner;
  int first_taker;
  int alloc_cycle[RAYS];

  // Outcome of a miss of ray r at the brick allocation stage
  function automatic outcome_e model_outcome(int r);
    bit has_reservation;
    bit can;
    bit held;
    has_reservation = reserved && reserve_ray == r;
    can = has_reservation || (!full_waiting && spare > 0);
    held = hold_valid && !hold_ind && int'(hold_set) == ray_set[r] && int'(hold_owner) != r;
    if (!can) return OUT_JOIN;
    if (held || (ray_set[r] == HELD_SET && set_free == 0)) return OUT_BLOCK;
    return OUT_ALLOC;
  endfunction

  // ==========================================================================
  // Cycle model
  // ==========================================================================

  // Case 7, 8 and 10 checks
  int stale_at;
  int picked_at;
  int turn_seen;
  bit wake_checked;
  bit turn_lost;
  int offer_ray;

  initial begin
    errors = 0;
    cycle = 0;
    done_o = 1'b0;
    errors_o = 0;
    stale_at = -1;
    picked_at = -1;
    turn_seen = -1;
    wake_checked = 1'b0;
    turn_lost = 1'b0;
    offer_ray = -1;
    reserved = 1'b0;
    reserve_armed = 1'b0;
    reserve_ray = -1;
    spare = 0;
    next_index = 0;
    set_free = 0;
    ways_given = 0;
    owner_was_valid = 1'b0;
    owner_was = -1;
    first_owner = -1;
    first_taker = -1;
    for (int r = 0; r < RAYS; r++) begin
      ray_ready[r]  = 1'b0;
      ray_flight[r] = 1'b0;
      ray_flag[r]   = 1'b0;
      ray_park[r]   = 1'b0;
      ray_return[r] = -1;
      ray_done[r]   = 1'b0;
      ray_set[r]    = HELD_SET;
      alloc_cycle[r] = -1;
    end

    // Three rays join the way mask behind the first, which claims the set
    unique case (CASE)
      STALE_PICK: begin
        group(RAY_A, 0, OUT_BLOCK);
        group(RAY_B, 1, OUT_BLOCK);
        group(RAY_C, 2, OUT_BLOCK);
        group(RAY_D, 3, OUT_BLOCK);
        group(RAY_B, 20, OUT_NONE);
        free_at[21] = RAY_A;
        way_free_at[22] = 1'b1;
      end
      PICK_AT_ISSUE: begin
        group(RAY_A, 0, OUT_BLOCK);
        group(RAY_B, 1, OUT_BLOCK);
        group(RAY_C, 2, OUT_BLOCK);
        free_at[20] = RAY_A;
        group(RAY_B, 20, OUT_NONE);
        way_free_at[40] = 1'b1;
      end
      OTHER_LINE: begin
        group(RAY_A, 0, OUT_BLOCK);
        group(RAY_B, 1, OUT_BLOCK);
        group(RAY_A, 20, OUT_NONE);
        ind_alloc_at[20] = 1'b1;
        way_free_at[40]  = 1'b1;
        group(RAY_A, 42, OUT_ALLOC);
      end
      ERROR_OWNER, FINISH_OWNER: begin
        // The owner claims the set, B parks in the way mask and C in the
        // full-file mask, then the owner's next group finds the file full
        group(RAY_A, 0, OUT_BLOCK);
        group(RAY_B, 1, OUT_BLOCK);
        group(RAY_C, 2, OUT_JOIN);
        way_free_at[10] = 1'b1;
        group(RAY_A, 12, OUT_JOIN);
        if (CASE == ERROR_OWNER) begin
          done_at[20]  = RAY_A;
          offer_at[30] = 1'b1;
        end else begin
          group(RAY_A, 24, OUT_NONE);
          finish_at[24] = 1'b1;
          offer_at[24]  = 1'b1;
          offer_at[25]  = 1'b1;
        end
      end
      default: begin
        for (int r = 0; r < FULL_RAYS; r++) ray_ready[FULL_Q0+r] = 1'b1;
        ray_ready[RAY_A] = 1'b1;
        ray_ready[RAY_B] = 1'b1;
        for (int r = 0; r < FULL_RAYS; r++) ray_set[FULL_Q0+r] = HELD_SET + 1 + r;
      end
    endcase

    rst_n = 1'b0;
    alloc = '0;
    alloc_index = '0;
    ray = '0;
    issue = 1'b0;
    finish = 1'b0;
    join_full = '0;
    brick_pass = 1'b0;
    brick_first = 1'b0;
    brick_last = 1'b0;
    block = '0;
    block_set = '0;
    way_free = 1'b0;
    reserve = 1'b0;
    slot_free_valid = 1'b0;
    slot_free = '0;
    finished_valid = 1'b0;
    finished_ray = '0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    forever begin
      @(posedge clk);
      #1;
      cycle++;

      // Wake-ups of the last cycle, then returns
      if (CASE == FULL_OWNER) begin
        for (int r = 0; r < RAYS; r++) begin
          if (wake_valid && wake_mask[r]) begin
            if (ray_flight[r]) ray_flag[r] = 1'b1;
            else if (!ray_done[r]) ray_ready[r] = 1'b1;
          end
          if (ray_flight[r] && ray_return[r] == cycle) begin
            ray_flight[r] = 1'b0;
            if (!ray_done[r] && (!ray_park[r] || ray_flag[r])) ray_ready[r] = 1'b1;
            ray_flag[r] = 1'b0;
          end
        end
      end

      // Stage inputs of this cycle
      alloc = '0;
      issue = 1'b0;
      finish = 1'b0;
      join_full = '0;
      brick_pass = 1'b0;
      brick_first = 1'b0;
      brick_last = 1'b0;
      block = '0;
      block_set[BRICK] = SET_W'(HELD_SET);
      block_set[IND] = '0;
      way_free = way_free_at.exists(cycle);
      slot_free_valid = free_at.exists(cycle);
      slot_free = slot_free_valid ? RAY_W'(free_at[cycle]) : '0;
      finished_valid = done_at.exists(cycle);
      finished_ray = finished_valid ? RAY_W'(done_at[cycle]) : '0;
      reserve = 1'b0;
      offer_ray = -1;

      // Case 9 issue: one ready ray a cycle, lowest slot first
      if (CASE == FULL_OWNER) begin
        for (int r = 0; r < RAYS; r++) begin
          if (ray_ready[r] && !issue_at.exists(
                  cycle
              ) && !brick_at.exists(
                  cycle + BRICK_DELAY
              )) begin
            ray_ready[r]  = 1'b0;
            ray_flight[r] = 1'b1;
            ray_park[r]   = 1'b0;
            group(r, cycle, OUT_MODEL);
            break;
          end
        end
      end

      if (issue_at.exists(cycle)) begin
        issue = 1'b1;
        finish = finish_at.exists(cycle);
        ray[IND] = RAY_W'(issue_at[cycle]);
        if (ind_alloc_at.exists(cycle)) begin
          alloc[IND]  = 1'b1;
          alloc_index = MSHR_W'(MSHRS - 1);
        end
        if (CASE == FULL_OWNER && reserved && reserve_ray == issue_at[cycle]) reserve_armed = 1'b1;
      end

      // The hold depends on the brick pass, so the outcome is taken once the
      // pass inputs have settled
      if (brick_at.exists(cycle)) begin
        brick_pass = 1'b1;
        brick_first = 1'b1;
        brick_last = 1'b1;
        ray[BRICK] = RAY_W'(brick_at[cycle].ray);
        block_set[BRICK] = SET_W'(ray_set[brick_at[cycle].ray]);
      end
      #1;

      if (brick_at.exists(cycle)) begin
        brick_event_t event_now;
        outcome_e     outcome;
        event_now = brick_at[cycle];
        outcome = event_now.outcome == OUT_MODEL ? model_outcome(event_now.ray) : event_now.outcome;
        unique case (outcome)
          OUT_BLOCK: block[BRICK] = 1'b1;
          OUT_JOIN:  join_full[BRICK] = 1'b1;
          OUT_ALLOC: begin
            alloc[BRICK] = 1'b1;
            alloc_index  = MSHR_W'(next_index % MSHRS);
            next_index++;
          end
          default:   ;
        endcase
        if (CASE == FULL_OWNER) begin
          int r;
          r = event_now.ray;
          ray_park[r] = outcome != OUT_ALLOC;
          ray_return[r] = cycle + RETURN_DELAY;
          if (outcome == OUT_ALLOC) begin
            // Rays of the other sets miss again on their next group
            ray_done[r] = ray_set[r] == HELD_SET;
            if (ray_set[r] == HELD_SET) begin
              set_free--;
              alloc_cycle[r] = cycle;
              if (first_taker < 0) first_taker = r;
            end
            if (reserved && reserve_ray == r) reserved = 1'b0;
            else spare--;
          end else if (reserved && reserve_ray == r && reserve_armed) begin
            // An unused reservation passes on at the end of the group
            reserved = 1'b0;
            spare++;
          end
        end
      end

      // Case 9: an MSHR frees every so often, a way of the held set is
      // given back once, and a free MSHR is reserved for the picked waiter
      if (CASE == FULL_OWNER) begin
        if (cycle % FREE_GAP == 0) spare++;
        if (cycle == 3 * FREE_GAP + 10 || cycle == 9 * FREE_GAP + 10) begin
          way_free = 1'b1;
          set_free++;
          ways_given++;
          if (ways_given == 1 && u_waiters.owner_valid_q) first_owner = int'(u_waiters.owner_q);
        end
        if (!reserved && spare > 0 && pick_valid && !slot_free_valid) begin
          reserve = 1'b1;
          reserved = 1'b1;
          reserve_armed = 1'b0;
          reserve_ray = int'(pick);
          spare--;
        end
      end

      // Cases 11 and 12: an MSHR frees and is reserved for the pick
      if (offer_at.exists(cycle) && pick_valid) begin
        reserve   = 1'b1;
        offer_ray = int'(pick);
      end

      #1;

      // Checks, on the state after the edge at the start of this cycle
      unique case (CASE)
        STALE_PICK: begin
          if (cycle == 21) begin
            if (!(u_waiters.owner_valid_q && int'(u_waiters.owner_q) == RAY_A)) begin
              fail("setup: the first ray does not own the set");
            end
            if (int'(u_waiters.way_pick_q) != RAY_B || u_waiters.way_q[RAY_B]) begin
              fail("setup: the registered pick is not the ray that issued");
            end else begin
              stale_at = cycle;
            end
          end
          if (cycle == 23) begin
            wake_checked = 1'b1;
            if (!wake_valid || wake_mask != RAYS'(1) << RAY_C) begin
              fail($sformatf(
                   "way given back after the stale pick woke %0d rays, expected ray %0d",
                   $countones(
                       wake_valid ? wake_mask : '0
                   ),
                   RAY_C
                   ));
            end
            if (!(u_waiters.owner_valid_q && int'(u_waiters.owner_q) == RAY_C)) begin
              fail("the pick after the stale one did not make the next ray owner");
            end
            if (!u_waiters.way_q[RAY_D]) fail("the last ray left the way mask unpicked");
            group(RAY_C, 24, OUT_ALLOC);
          end
          if (cycle > 23 && wake_valid && wake_mask[RAY_D] && picked_at < 0) begin
            picked_at = cycle;
            if (!(u_waiters.owner_valid_q && int'(u_waiters.owner_q) == RAY_D)) begin
              fail("the last ray was woken without owning the set");
            end
          end
        end
        PICK_AT_ISSUE: begin
          if (cycle == 20 && !(u_waiters.owner_valid_q && int'(u_waiters.owner_q) == RAY_A &&
                               int'(u_waiters.way_pick_q) == RAY_B && u_waiters.way_q[RAY_B])) begin
            fail("setup: the next pick is not the ray that issues with the turn end");
          end
          if (cycle == 21 && !(u_waiters.owner_valid_q && int'(u_waiters.owner_q) == RAY_B)) begin
            fail("setup: the ray issued with the turn end was not picked");
          end
          if (cycle == 24) turn_seen = u_waiters.turn_end ? cycle : -1;
          if (cycle > 24 && wake_valid && wake_mask[RAY_C] && picked_at < 0) begin
            picked_at = cycle;
            if (!(u_waiters.owner_valid_q && int'(u_waiters.owner_q) == RAY_C)) begin
              fail("the last ray was woken without owning the set");
            end
          end
        end
        OTHER_LINE: begin
          if (cycle == 10 && !(u_waiters.owner_valid_q && int'(u_waiters.owner_q) == RAY_A &&
                               u_waiters.way_q[RAY_B])) begin
            fail("setup: the first ray does not own the set with the second parked");
          end
          if (cycle > 10 && cycle <= 46 && !turn_lost &&
              !(u_waiters.owner_valid_q && int'(u_waiters.owner_q) == RAY_A)) begin
            turn_lost = 1'b1;
            fail("the owner lost its turn before it allocated in the owned set");
          end
          if (cycle > 10 && wake_valid && wake_mask[RAY_B] && picked_at < 0) begin
            picked_at = cycle;
            if (!(u_waiters.owner_valid_q && int'(u_waiters.owner_q) == RAY_B)) begin
              fail("the parked ray was woken without owning the set");
            end
          end
        end
        ERROR_OWNER, FINISH_OWNER: begin
          if (cycle == 18 && !(u_waiters.owner_valid_q && int'(u_waiters.owner_q) == RAY_A &&
                               u_waiters.owner_full_q && u_waiters.way_q[RAY_B] &&
                               u_waiters.full_q[RAY_C])) begin
            fail("setup: the owner does not wait on the full file with B and C parked");
          end
          if (offer_ray == RAY_A) fail("an MSHR was reserved for the owner after it finished");
          if (offer_at.exists(cycle) && cycle != 24 && offer_ray != RAY_C) begin
            fail($sformatf(
                 "the freed MSHR went to ray %0d, not to the full-file waiter %0d", offer_ray, RAY_C
                 ));
          end
          if (CASE == ERROR_OWNER && cycle == 21 &&
              (u_waiters.owner_full_q || u_waiters.full_q[RAY_A] ||
               (hold_valid && int'(hold_owner) == RAY_A))) begin
            fail("the finished owner kept its claim, its full-file bit or its hold");
          end
          if (cycle > 10 && wake_valid && wake_mask[RAY_B] && picked_at < 0) picked_at = cycle;
        end
        default: begin
          // The owner of the held set keeps it until it allocates there
          if (owner_was_valid && (!u_waiters.owner_valid_q || int'(u_waiters.owner_q) != owner_was) &&
              alloc_cycle[owner_was] != cycle - 1) begin
            fail($sformatf(
                 "ray %0d lost its turn on the held set before it allocated there", owner_was));
          end
          owner_was_valid = u_waiters.owner_valid_q;
          owner_was = int'(u_waiters.owner_q);
        end
      endcase

      // End of the case
      if (CASE == STALE_PICK && cycle == 60) begin
        if (!wake_checked || stale_at < 0) fail("setup: the stale pick was not reached");
        if (picked_at < 0 || picked_at > 40) begin
          fail($sformatf("the last ray was not picked by cycle 40 (%0d)", picked_at));
        end
        break;
      end
      if (CASE == PICK_AT_ISSUE && cycle == 60) begin
        if (turn_seen < 0)
          fail("the turn of the ray picked at its issue did not end with its group");
        if (picked_at < 0 || picked_at > 30) begin
          fail($sformatf("the next ray was not picked by cycle 30 (%0d)", picked_at));
        end
        break;
      end
      if (CASE == OTHER_LINE && cycle == 80) begin
        if (picked_at < 0 || picked_at > 60) begin
          fail($sformatf("the parked ray was not picked by cycle 60 (%0d)", picked_at));
        end
        break;
      end
      if ((CASE == ERROR_OWNER || CASE == FINISH_OWNER) && cycle == 50) begin
        if (picked_at < 0 || picked_at > 40) begin
          fail($sformatf("the parked ray was not picked by cycle 40 (%0d)", picked_at));
        end
        break;
      end
      if (CASE == FULL_OWNER && (ray_done[RAY_A] && ray_done[RAY_B] || cycle == CASE_LIMIT)) begin
        if (!ray_done[RAY_A] || !ray_done[RAY_B]) begin
          fail($sformatf(
               "rays waiting for a way of the held set did not allocate in %0d cycles", CASE_LIMIT
               ));
        end
        if (ways_given == 0 || first_owner < 0) fail("setup: no way was given back to an owner");
        else if (first_taker != first_owner) begin
          fail($sformatf(
               "the first way given back went to ray %0d, not to the owner %0d",
               first_taker,
               first_owner
               ));
        end
        break;
      end
    end

    // The inputs of the last cycle stay driven, so the unit is held in reset
    // from here on
    rst_n = 1'b0;

    $display("case %0d: done by cycle %0d", CASE, cycle);
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
