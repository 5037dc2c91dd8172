// ============================================================================
// fv_turn_end.sv : formal harness of the end of a priority turn
// ============================================================================

module fv_turn_end
  import chf_pkg::*;
#(
    localparam chf_cfg_t    CFG       = CHF_CFG_FORMAL,
    localparam int unsigned RAYS      = ray_slots(CFG),
    localparam int unsigned RAY_W     = $clog2(RAYS),
    localparam int unsigned SET_W     = 4,
    localparam int unsigned LANE_MAX  = CFG.candidates,
    localparam int unsigned LANE_W    = $clog2(LANE_MAX + 1),
    // Environment bounds in cycles
    localparam int unsigned FLY_MAX   = 4,
    localparam int unsigned WAIT_MAX  = 8,
    localparam int unsigned PASS_MAX  = 16,
    localparam int unsigned WRITE_MAX = 16,
    // Waits of one served lane other than its own brick fill
    localparam int unsigned OTHER_MAX = 9,
    localparam int unsigned TRY_MAX   = OTHER_MAX + 1,
    localparam int unsigned PERIOD    = FLY_MAX + WAIT_MAX + PASS_MAX + FLY_MAX,
    localparam int unsigned TURN_MAX  = LANE_MAX * (TRY_MAX + 1) * PERIOD + WRITE_MAX,
    localparam int unsigned AGE_W     = 12
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic [       1:0][RAY_W-1:0] ray_i,
    input logic                         issue_i,
    input logic                         step_i,
    input logic                         finish_i,
    input logic                         brick_pass_i,
    input logic                         decided_i,
    input logic [       1:0]            alloc_i,
    input logic [       1:0]            lost_i,
    input logic                         displaced_i,
    input logic [       1:0]            join_i,
    input logic [       1:0]            block_i,
    input logic [       1:0][SET_W-1:0] block_set_i,
    input logic                         reserve_i,
    input logic [ RAY_W-1:0]            pick_i,
    input logic                         holder_reserved_i,
    input logic                         take_full_i,
    input logic                         done_valid_i,
    input logic [ RAY_W-1:0]            done_ray_i,
    input logic                         ahead_pass_i,
    input logic                         ahead_first_i,
    input logic [ RAY_W-1:0]            ahead_ray_i,
    input logic                         slot_free_valid_i,
    input logic [ RAY_W-1:0]            slot_free_i,
    input logic                         step_end_valid_i,
    input logic [ RAY_W-1:0]            step_end_i,
    input logic [LANE_W-1:0]            take_lanes_i,
    input logic                         pass_wait_i,
    input logic                         own_fill_i,
    input logic                         wait_end_i
);

  localparam int unsigned BRICK = 0;
  localparam int unsigned IND = 1;

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic initial_q = 1'b1;

  always @(posedge clk_i) initial_q <= 1'b0;

  always_comb begin
    if (initial_q) assume (!rst_ni);
  end

  // ==========================================================================
  // Unit
  // ==========================================================================

  logic             holder_valid;
  logic [RAY_W-1:0] holder;
  logic [      1:0] turn_pass;
  logic             served_done;
  logic             turn_end;
  logic             take;
  logic [RAY_W-1:0] take_ray;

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
      .brick_first_i    (1'b1),
      .decided_i        (decided_i),
      .alloc_i          (alloc_i),
      .lost_i           (lost_i),
      .displaced_i      (displaced_i),
      .join_i           (join_i),
      .block_i          (block_i),
      .block_set_i      (block_set_i),
      .reserve_i        (reserve_i),
      .pick_i           (pick_i),
      .holder_reserved_i(holder_reserved_i),
      .take_full_i      (take_full_i),
      .done_valid_i     (done_valid_i),
      .done_ray_i       (done_ray_i),
      .ahead_pass_i     (ahead_pass_i),
      .ahead_first_i    (ahead_first_i),
      .ahead_ray_i      (ahead_ray_i),
      .slot_free_valid_i(slot_free_valid_i),
      .slot_free_i      (slot_free_i),
      .step_end_valid_i (step_end_valid_i),
      .step_end_i       (step_end_i),
      .starved_o        (),
      .holder_valid_o   (holder_valid),
      .holder_o         (holder),
      .turn_pass_o      (turn_pass),
      .wait_lanes_o     (),
      .served_done_o    (served_done),
      .turn_release_o   (),
      .turn_end_o       (turn_end),
      .request_o        (),
      .request_next_o   (),
      .holder_next_o    (),
      .holder_waiting_o (),
      .holder_joined_o  (),
      .holder_return_o  (),
      .served_ahead_o   (),
      .hold_valid_o     (),
      .hold_ind_o       (),
      .hold_set_o       (),
      .hold_drop_o      (),
      .take_o           (take),
      .take_ray_o       (take_ray),
      .turn_count_o     ()
  );

  // ==========================================================================
  // Groups in flight
  // ==========================================================================

  // Every ray has at most one pass group between its issue and its first
  // pass at the brick allocation stage. Later passes of a group do not
  // decide the served lane, so they are left out.
  logic [RAYS-1:0]      flight_q;
  logic [RAYS-1:0][2:0] flight_age_q;
  logic [RAYS-1:0]      issued;
  logic [RAYS-1:0]      landed;

  always_comb begin
    issued = '0;
    landed = '0;
    if (issue_i) issued[ray_i[IND]] = 1'b1;
    if (brick_pass_i) landed[ray_i[BRICK]] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q     <= '0;
      flight_age_q <= '0;
    end else begin
      for (int r = 0; r < RAYS; r++) begin
        if (issued[r]) begin
          flight_q[r]     <= 1'b1;
          flight_age_q[r] <= '0;
        end else if (landed[r]) begin
          flight_q[r] <= 1'b0;
        end else if (flight_q[r] && flight_age_q[r] != 3'd7) begin
          flight_age_q[r] <= flight_age_q[r] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Holder progress
  // ==========================================================================

  // Counted from the take: the lanes left, the passes of the current served
  // lane that did not decide it, its waits other than its own brick fill,
  // the cycles since the last first pass of the holder, and the cycles of
  // the current wait or idle spell
  logic              turn_pass_first;
  logic              pass_undecided;
  logic [LANE_W-1:0] lanes_q;
  logic [LANE_W-1:0] lanes_done_q;
  logic [       3:0] tries_q;
  logic [       3:0] others_q;
  logic              own_q;
  logic              filled_q;
  logic              after_fill_q;
  logic              wait_q;
  logic [       3:0] wait_age_q;
  logic [       4:0] idle_q;
  logic [       5:0] phase_q;
  logic [       4:0] write_age_q;
  logic [ AGE_W-1:0] turn_age_q;
  logic              holder_issue;
  logic              holder_flight;
  logic              holder_pass;

  assign holder_issue    = holder_valid && issued[holder];
  assign holder_flight   = holder_valid && flight_q[holder];
  assign holder_pass     = holder_valid && landed[holder];
  assign turn_pass_first = turn_pass[BRICK];
  assign pass_undecided  = turn_pass_first && !decided_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lanes_q      <= '0;
      lanes_done_q <= '0;
      tries_q      <= '0;
      others_q     <= '0;
      own_q        <= 1'b0;
      filled_q     <= 1'b0;
      after_fill_q <= 1'b0;
      wait_q       <= 1'b0;
      wait_age_q   <= '0;
      idle_q       <= '0;
      phase_q      <= '0;
      write_age_q  <= '0;
      turn_age_q   <= '0;
    end else if (take) begin
      lanes_q      <= take_lanes_i;
      lanes_done_q <= '0;
      tries_q      <= '0;
      others_q     <= '0;
      own_q        <= 1'b0;
      filled_q     <= 1'b0;
      after_fill_q <= 1'b0;
      wait_q       <= 1'b0;
      wait_age_q   <= '0;
      idle_q       <= '0;
      phase_q      <= '0;
      write_age_q  <= '0;
      turn_age_q   <= '0;
    end else if (holder_valid) begin
      if (turn_age_q != '1) turn_age_q <= turn_age_q + 1'b1;
      if (lanes_q == '0 && write_age_q != '1) write_age_q <= write_age_q + 1'b1;
      if (phase_q != '1) phase_q <= phase_q + 1'b1;

      // Served lane decided or waiting
      if (served_done) begin
        lanes_q      <= lanes_q == '0 ? '0 : lanes_q - 1'b1;
        lanes_done_q <= lanes_done_q + 1'b1;
        tries_q      <= '0;
        others_q     <= '0;
        own_q        <= 1'b0;
        filled_q     <= 1'b0;
        after_fill_q <= 1'b0;
      end else if (pass_undecided) begin
        tries_q <= tries_q + 1'b1;
        if (own_fill_i) own_q <= 1'b1;
        else others_q <= others_q + 1'b1;
      end
      if (turn_pass_first) phase_q <= '0;

      // Wait for an event after a first pass of the holder
      if (holder_pass && pass_wait_i) begin
        wait_q     <= 1'b1;
        wait_age_q <= '0;
      end else if (wait_q && wait_end_i) begin
        wait_q <= 1'b0;
        if (own_q) filled_q <= 1'b1;
      end else if (wait_q) begin
        wait_age_q <= wait_age_q + 1'b1;
      end

      // Idle spell between the event and the next issue
      if (holder_flight || wait_q || holder_pass) idle_q <= '0;
      else if (idle_q != '1) idle_q <= idle_q + 1'b1;

      if (holder_issue && !served_done) after_fill_q <= filled_q;
    end
  end

  // ==========================================================================
  // Assumptions
  // ==========================================================================

  // Slot numbers of the build
  always_comb begin
    for (int c = 0; c < 2; c++) assume (ray_i[c] < RAY_W'(RAYS));
    assume (slot_free_i < RAY_W'(RAYS));
    assume (done_ray_i < RAY_W'(RAYS));
    assume (step_end_i < RAY_W'(RAYS));
    assume (pick_i < RAY_W'(RAYS));
    assume (ahead_ray_i < RAY_W'(RAYS));
  end

  always_comb begin
    if (rst_ni) begin
      // One group in flight per ray
      assume (!(issue_i && flight_q[ray_i[IND]]));
      assume (!brick_pass_i || flight_q[ray_i[BRICK]]);
      assume (take_lanes_i <= LANE_MAX);

      // Pass period of the holder. Its group reaches the brick stage within
      // FLY_MAX cycles of the issue, and it issues within PASS_MAX cycles of
      // the pass or of the event that the pass waited for. A waiting holder
      // is parked and does not issue.
      for (int r = 0; r < RAYS; r++) assume (!(flight_q[r] && flight_age_q[r] >= 3'(FLY_MAX)));
      assume (!(holder_valid && lanes_q != '0 && !holder_flight && !wait_q &&
                idle_q >= 5'(PASS_MAX)));
      assume (!(holder_valid && wait_q && issue_i && ray_i[IND] == holder));

      // Fills and the other events of a wait, including the write responses
      // that free an MSHR pinned by an error waiter, come within WAIT_MAX
      assume (!(holder_valid && wait_q && wait_age_q >= 4'(WAIT_MAX)));
      assume (!pass_undecided || pass_wait_i);
      assume (!own_fill_i || pass_undecided);

      // Lookup outcome of a turn pass. The pass after the lane's own brick
      // fill decides it, and the other waits of one lane are bounded.
      assume (!(turn_pass_first && after_fill_q && !decided_i));
      assume (!(pass_undecided && !own_fill_i && others_q >= 4'(OTHER_MAX)));
      assume (!(pass_undecided && own_fill_i && own_q));

      // The step writes back within WRITE_MAX of its last decision
      assume (!(holder_valid && lanes_q == '0 && write_age_q >= 5'(WRITE_MAX)) ||
              (step_end_valid_i && step_end_i == holder));
      assume (!(served_done && lanes_q == '0));
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Every turn ends within TURN_MAX cycles of its take
  f_turn_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(holder_valid && turn_age_q > AGE_W'(TURN_MAX)));

  // ==========================================================================
  // Lemmas
  // ==========================================================================

  // The cycles spent are bounded by the lanes decided, the passes of the
  // served lane and the cycles since the last pass
  logic [AGE_W+1:0] spent_bound;
  logic [AGE_W+1:0] write_bound;

  assign spent_bound = (AGE_W + 2)'(lanes_done_q) * (AGE_W + 2)'((TRY_MAX + 1) * PERIOD) +
      (AGE_W + 2)'(tries_q) * (AGE_W + 2)'(PERIOD) + (AGE_W + 2)'(phase_q);
  assign write_bound = (AGE_W + 2)'(lanes_done_q) * (AGE_W + 2)'((TRY_MAX + 1) * PERIOD) +
      (AGE_W + 2)'(write_age_q);

  l_age :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !holder_valid || lanes_q == '0 || (AGE_W + 2)'(turn_age_q) <= spent_bound);

  l_write_age :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !holder_valid || lanes_q != '0 || (AGE_W + 2)'(turn_age_q) <= write_bound);

  l_lanes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !holder_valid || 32'(lanes_q) + 32'(lanes_done_q) <= LANE_MAX);

  l_write_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !holder_valid || lanes_q == '0 || write_age_q == '0);

  l_tries :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !holder_valid || (tries_q == others_q + 4'(own_q) && others_q <= 4'(OTHER_MAX)));

  // After its own fill the lane is decided at the next pass
  l_own :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !holder_valid || !own_q || wait_q || filled_q);

  l_filled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !holder_valid || !filled_q || (own_q && !wait_q));

  l_after_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !holder_valid || !after_fill_q || !holder_flight || filled_q);

  l_filled_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !holder_valid || !filled_q || !holder_flight || after_fill_q || !u_turn.armed_q);

  // Phase of the period since the last pass
  l_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !holder_valid || lanes_q == '0 ||
      (holder_flight && u_turn.armed_q &&
       32'(phase_q) <= FLY_MAX + WAIT_MAX + PASS_MAX + 32'(flight_age_q[holder])) ||
      (holder_flight && !u_turn.armed_q && 32'(phase_q) <= 32'(flight_age_q[holder])) ||
      (!holder_flight && wait_q && 32'(phase_q) <= FLY_MAX + 32'(wait_age_q)) ||
      (!holder_flight && !wait_q && 32'(phase_q) <= FLY_MAX + WAIT_MAX + 32'(idle_q)));

  l_ages :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !holder_valid || ((flight_age_q[holder] <= 3'(FLY_MAX) || !holder_flight) &&
      (wait_age_q <= 4'(WAIT_MAX) || !wait_q) && (idle_q <= 5'(PASS_MAX) || lanes_q == '0) &&
      write_age_q <= 5'(WRITE_MAX)));

  l_wait_parked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(holder_valid && wait_q && holder_flight));

  // ==========================================================================
  // Covers
  // ==========================================================================

  // A turn that writes back after its lane was decided behind its own fill
  logic fill_decided_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fill_decided_q <= 1'b0;
    else if (take) fill_decided_q <= 1'b0;
    else if (served_done && after_fill_q) fill_decided_q <= 1'b1;
  end

  c_turn_ends_after_fill :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      turn_end && fill_decided_q && lanes_q == '0 && step_end_valid_i);

  c_lane_after_waits :
  cover property (@(posedge clk_i) disable iff (!rst_ni) served_done && tries_q >= 4'd3);

  logic unused;
  assign unused = ^{take_ray};

endmodule
