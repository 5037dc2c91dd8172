// ============================================================================
// chf_bcache_mshr.sv : miss status registers, allocation and reservations
// ============================================================================

module chf_bcache_mshr
  import chf_pkg::*;
#(
    parameter  chf_cfg_t    CFG         = CHF_CFG,
    localparam int unsigned MSHRS       = CFG.mshrs,
    localparam int unsigned MSHR_W      = MSHRS > 1 ? $clog2(MSHRS) : 1,
    localparam int unsigned RAY_W       = $clog2(ray_slots(CFG)),
    localparam int unsigned LINE_W      = ADDR_W - $clog2(BEAT_BYTES),
    localparam int unsigned SET_W       = $clog2(CFG.cache_sets),
    localparam int unsigned IND_SET_W   = $clog2(CFG.ind_sets),
    localparam int unsigned WAY_W       = CFG.cache_ways > 1 ? $clog2(CFG.cache_ways) : 1,
    localparam int unsigned IND_WAY_W   = CFG.ind_ways > 1 ? $clog2(CFG.ind_ways) : 1,
    localparam int unsigned ENTRY_WAY_W = WAY_W > IND_WAY_W ? WAY_W : IND_WAY_W,
    localparam int unsigned HOLD_SET_W  = SET_W > IND_SET_W ? SET_W : IND_SET_W
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic        [         LANES-1:0][     LINE_W-1:0] ind_key_i,
    output logic        [         LANES-1:0]                  ind_match_o,
    output logic        [         LANES-1:0][     MSHR_W-1:0] ind_index_o,
    input  atlas_slot_t [         LANES-1:0]                  brick_key_i,
    output logic        [         LANES-1:0]                  brick_match_o,
    output logic        [         LANES-1:0][     MSHR_W-1:0] brick_index_o,
    input  logic        [     IND_SET_W-1:0]                  ind_held_set_i,
    output logic        [  CFG.ind_ways-1:0]                  ind_held_o,
    input  logic        [         SET_W-1:0]                  brick_held_set_i,
    output logic        [CFG.cache_ways-1:0]                  brick_held_o,
    input  logic                                              range_i,
    input  logic        [        LINE_W-1:0]                  range_low_i,
    input  logic        [          LINE_W:0]                  range_high_i,
    input  logic                                              inval_i,
    input  atlas_slot_t                                       inval_slot_i,
    output logic        [         MSHRS-1:0]                  poison_o,
    input  logic        [               1:0]                  request_i,
    input  logic        [               1:0][      RAY_W-1:0] request_ray_i,
    input  logic        [               1:0][     LINE_W-1:0] request_key_i,
    input  logic        [               1:0][ENTRY_WAY_W-1:0] request_way_i,
    input  logic        [               1:0]                  request_found_i,
    input  addr_t       [               1:0]                  request_addr_i,
    input  logic                                              full_waiting_i,
    input  logic                                              hold_valid_i,
    input  logic                                              hold_ind_i,
    input  logic        [    HOLD_SET_W-1:0]                  hold_set_i,
    input  logic        [         RAY_W-1:0]                  hold_ray_i,
    input  logic        [               1:0]                  served_i,
    input  logic                                              turn_valid_i,
    input  logic                                              turn_release_i,
    input  logic                                              done_valid_i,
    input  logic        [         RAY_W-1:0]                  done_ray_i,
    output logic        [         MSHRS-1:0]                  in_hold_o,
    output logic        [               1:0]                  grant_o,
    output logic        [               1:0]                  full_o,
    output logic        [               1:0]                  blocked_o,
    output logic        [               1:0]                  lost_o,
    output logic        [        MSHR_W-1:0]                  grant_index_o,
    output logic                                              last_valid_o,
    output logic                                              last_ind_o,
    output logic        [        LINE_W-1:0]                  last_key_o,
    output logic        [        MSHR_W-1:0]                  last_index_o,
    input  logic                                              arm_i,
    input  logic        [         RAY_W-1:0]                  arm_ray_i,
    input  logic                                              end_i,
    input  logic        [         RAY_W-1:0]                  end_ray_i,
    input  logic                                              reserve_i,
    input  logic        [         RAY_W-1:0]                  reserve_ray_i,
    output logic                                              reserve_open_o,
    input  logic        [         RAY_W-1:0]                  check_ray_i,
    output logic                                              check_reserved_o,
    output logic                                              holder_reserved_o,
    input  logic                                              slot_free_valid_i,
    input  logic        [         RAY_W-1:0]                  slot_free_i,
    input  logic                                              brick_free_i,
    input  logic                                              brick_fill_i,
    input  logic        [        MSHR_W-1:0]                  brick_free_index_i,
    input  logic                                              brick_error_i,
    input  logic        [        MSHR_W-1:0]                  brick_error_index_i,
    input  logic                                              ind_free_i,
    input  logic                                              ind_fill_i,
    input  logic        [        MSHR_W-1:0]                  ind_free_index_i,
    input  logic        [         MSHRS-1:0]                  pinned_i,
    output logic        [         MSHRS-1:0]                  release_o,
    output logic        [         MSHRS-1:0]                  live_o,
    output logic        [         MSHRS-1:0]                  filled_o,
    output logic        [         MSHRS-1:0]                  active_o,
    output logic        [         MSHRS-1:0]                  poisoned_o,
    output logic        [         MSHRS-1:0]                  settled_o,
    output logic        [         MSHRS-1:0]                  error_o,
    output logic        [         MSHRS-1:0]                  ind_o,
    output logic        [         MSHRS-1:0][     LINE_W-1:0] key_o,
    output logic        [         MSHRS-1:0][ENTRY_WAY_W-1:0] way_o,
    output logic        [               1:0]                  rd_req_valid_o,
    input  logic        [               1:0]                  rd_req_ready_i,
    output mem_rd_req_t [               1:0]                  rd_req_o
);

  localparam int unsigned REQ_BRICK = 0;
  localparam int unsigned REQ_IND = 1;
  localparam int unsigned COUNT_W = $clog2(MSHRS + 1);

  // ==========================================================================
  // State
  // ==========================================================================

  logic [MSHRS-1:0]                  live_q;
  logic [MSHRS-1:0]                  filled_q;
  logic [MSHRS-1:0]                  poisoned_q;
  logic [MSHRS-1:0]                  ind_q;
  logic [MSHRS-1:0]                  error_q;
  logic [MSHRS-1:0]                  settled_q;
  logic [MSHRS-1:0]                  reserved_q;
  logic [MSHRS-1:0]                  armed_q;
  logic [MSHRS-1:0][      RAY_W-1:0] owner_q;
  logic [MSHRS-1:0][     LINE_W-1:0] key_q;
  logic [MSHRS-1:0][ENTRY_WAY_W-1:0] way_q;
  logic [MSHRS-1:0]                  active;

  assign active     = live_q & ~poisoned_q;
  assign live_o     = live_q;
  assign filled_o   = filled_q;
  assign active_o   = active;
  assign poisoned_o = poisoned_q;
  assign settled_o  = settled_q;
  assign error_o    = error_q;
  assign ind_o      = ind_q;
  assign key_o      = key_q;
  assign way_o      = way_q;

  // ==========================================================================
  // Lookup ports
  // ==========================================================================

  for (genvar l = 0; l < LANES; l++) begin : g_lookup
    logic [MSHRS-1:0] ind_hit;
    logic [MSHRS-1:0] brick_hit;

    for (genvar m = 0; m < MSHRS; m++) begin : g_entry
      assign ind_hit[m]   = active[m] && ind_q[m] && key_q[m] == ind_key_i[l];
      assign brick_hit[m] = active[m] && !ind_q[m] && key_q[m] == LINE_W'(brick_key_i[l]);
    end

    // Matches are one-hot, so the index is the OR of the matching entries
    always_comb begin
      ind_index_o[l]   = '0;
      brick_index_o[l] = '0;
      for (int unsigned m = 0; m < MSHRS; m++) begin
        if (ind_hit[m]) ind_index_o[l] |= MSHR_W'(m);
        if (brick_hit[m]) brick_index_o[l] |= MSHR_W'(m);
      end
    end

    assign ind_match_o[l]   = |ind_hit;
    assign brick_match_o[l] = |brick_hit;
  end

  // ==========================================================================
  // Ways held by live fills and pinned lines
  // ==========================================================================

  logic [MSHRS-1:0] holds;
  logic [1:0][MSHRS-1:0] in_set;

  assign holds = active | filled_q;

  for (genvar m = 0; m < MSHRS; m++) begin : g_in_set
    assign in_set[REQ_IND][m]   = holds[m] && ind_q[m] && key_q[m][IND_SET_W-1:0] == ind_held_set_i;
    assign in_set[REQ_BRICK][m] = holds[m] && !ind_q[m] && key_q[m][SET_W-1:0] == brick_held_set_i;
  end

  always_comb begin
    ind_held_o   = '0;
    brick_held_o = '0;
    for (int unsigned m = 0; m < MSHRS; m++) begin
      if (in_set[REQ_IND][m]) ind_held_o[way_q[m][IND_WAY_W-1:0]] = 1'b1;
      if (in_set[REQ_BRICK][m]) brick_held_o[way_q[m][WAY_W-1:0]] = 1'b1;
    end
  end

  // ==========================================================================
  // Poison
  // ==========================================================================

  // An invalidate of a pinned line ends the pin, since the line is gone
  logic [MSHRS-1:0] dropped;

  for (genvar m = 0; m < MSHRS; m++) begin : g_poison
    logic by_range;
    logic by_slot;

    assign by_range = range_i && ind_q[m] && key_q[m] >= range_low_i &&
        {1'b0, key_q[m]} < range_high_i;
    assign by_slot = inval_i && !ind_q[m] && key_q[m] == LINE_W'(inval_slot_i);
    assign poison_o[m] = active[m] && (by_range || by_slot);
    assign dropped[m] = filled_q[m] && (by_range || by_slot);
  end

  // ==========================================================================
  // Pinned lines
  // ==========================================================================

  // A filled MSHR keeps its way until every ray that waited on the fill has
  // looked the line up again or left, so no miss can evict it first
  assign release_o = filled_q & (~pinned_i | dropped);

  // ==========================================================================
  // Allocation
  // ==========================================================================

  logic [ MSHRS-1:0]             free_open;
  logic                          free_any;
  logic [MSHR_W-1:0]             free_index;
  logic [       1:0][ MSHRS-1:0] reserved_by;
  logic [       1:0][MSHR_W-1:0] reserved_index;
  logic [       1:0]             has_reservation;
  logic [       1:0]             can;
  logic [       1:0]             held_for_other;
  logic [       1:0]             found;
  logic [       1:0]             want;
  logic [       1:0][MSHR_W-1:0] target;
  logic                          winner;
  logic                          priority_q;
  logic                          grant_any;

  assign free_open = ~live_q & ~filled_q & ~reserved_q;

  chf_bcache_first #(
      .N(MSHRS)
  ) u_first_free (
      .bits_i (free_open),
      .found_o(free_any),
      .index_o(free_index)
  );

  // The held set takes allocations of the turn holder only
  assign held_for_other[REQ_BRICK] = hold_valid_i && !hold_ind_i &&
      request_key_i[REQ_BRICK][SET_W-1:0] == SET_W'(hold_set_i) &&
      request_ray_i[REQ_BRICK] != hold_ray_i;
  assign held_for_other[REQ_IND] = hold_valid_i && hold_ind_i &&
      request_key_i[REQ_IND][IND_SET_W-1:0] == IND_SET_W'(hold_set_i) &&
      request_ray_i[REQ_IND] != hold_ray_i;
  assign found = request_found_i & ~held_for_other;

  // A ray that holds a reservation allocates only its reserved MSHR. Other
  // rays allocate a free MSHR only while no ray waits on a full file, so every
  // freed MSHR reaches a full-file waiter.
  for (genvar r = 0; r < 2; r++) begin : g_request
    for (genvar m = 0; m < MSHRS; m++) begin : g_entry
      assign reserved_by[r][m] = reserved_q[m] && owner_q[m] == request_ray_i[r];
    end

    always_comb begin
      reserved_index[r] = '0;
      for (int unsigned m = 0; m < MSHRS; m++) begin
        if (reserved_by[r][m]) reserved_index[r] |= MSHR_W'(m);
      end
    end

    assign has_reservation[r] = |reserved_by[r];
    assign can[r] = has_reservation[r] || (!full_waiting_i && free_any);
    assign target[r] = has_reservation[r] ? reserved_index[r] : free_index;
    assign want[r] = request_i[r] && can[r] && found[r];
    assign full_o[r] = request_i[r] && !can[r];
    assign blocked_o[r] = request_i[r] && can[r] && !found[r];
    assign lost_o[r] = want[r] && !grant_o[r];
  end

  // The served lane of the turn holder wins a tie, and otherwise the
  // requester that lost the last tie wins the next one
  always_comb begin
    if (want[REQ_BRICK] && want[REQ_IND]) begin
      if (served_i[REQ_IND]) winner = 1'b1;
      else if (served_i[REQ_BRICK]) winner = 1'b0;
      else winner = priority_q;
    end else begin
      winner = want[REQ_IND];
    end
  end

  assign grant_o[REQ_BRICK] = want[REQ_BRICK] && !winner;
  assign grant_o[REQ_IND]   = want[REQ_IND] && winner;
  assign grant_any          = |grant_o;
  assign grant_index_o      = target[winner];

  // ==========================================================================
  // Reservations
  // ==========================================================================

  logic [MSHR_W-1:0] reserve_index;

  logic [ MSHRS-1:0] check_by;

  assign reserve_open_o = free_any;
  assign reserve_index  = free_index;

  for (genvar m = 0; m < MSHRS; m++) begin : g_check
    assign check_by[m] = reserved_q[m] && owner_q[m] == check_ray_i;
  end

  assign check_reserved_o = check_by != '0;

  // Reservation of the turn holder
  logic [MSHRS-1:0] holder_by;

  for (genvar m = 0; m < MSHRS; m++) begin : g_holder_by
    assign holder_by[m] = reserved_q[m] && owner_q[m] == hold_ray_i;
  end

  assign holder_reserved_o = turn_valid_i && holder_by != '0;

  // MSHRs whose way lies in the held set
  for (genvar m = 0; m < MSHRS; m++) begin : g_in_hold
    assign in_hold_o[m] = hold_valid_i && ind_q[m] == hold_ind_i && (ind_q[m] ?
        key_q[m][IND_SET_W-1:0] == IND_SET_W'(hold_set_i) :
        key_q[m][SET_W-1:0] == SET_W'(hold_set_i));
  end

  // ==========================================================================
  // Update
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q     <= '0;
      filled_q   <= '0;
      poisoned_q <= '0;
      ind_q      <= '0;
      error_q    <= '0;
      settled_q  <= '0;
      reserved_q <= '0;
      armed_q    <= '0;
      owner_q    <= '0;
      priority_q <= 1'b0;
    end else begin
      if (want[REQ_BRICK] && want[REQ_IND]) priority_q <= !winner;

      for (int unsigned m = 0; m < MSHRS; m++) begin
        settled_q[m] <= live_q[m];

        if (grant_any && grant_index_o == MSHR_W'(m)) begin
          live_q[m]     <= 1'b1;
          poisoned_q[m] <= 1'b0;
          ind_q[m]      <= winner;
          error_q[m]    <= 1'b0;
          settled_q[m]  <= 1'b0;
          reserved_q[m] <= 1'b0;
          armed_q[m]    <= 1'b0;
        end else begin
          // Fill progress
          if (poison_o[m]) poisoned_q[m] <= 1'b1;
          if (brick_error_i && brick_error_index_i == MSHR_W'(m)) error_q[m] <= 1'b1;
          if ((brick_free_i && brick_free_index_i == MSHR_W'(m)) ||
              (ind_free_i && ind_free_index_i == MSHR_W'(m))) begin
            live_q[m] <= 1'b0;
          end
          if ((brick_fill_i && brick_free_index_i == MSHR_W'(m)) ||
              (ind_fill_i && ind_free_index_i == MSHR_W'(m))) begin
            filled_q[m] <= 1'b1;
          end
          if (release_o[m]) filled_q[m] <= 1'b0;

          // Reservation life
          if (reserve_i && reserve_index == MSHR_W'(m)) begin
            reserved_q[m] <= 1'b1;
            owner_q[m]    <= reserve_ray_i;
            armed_q[m]    <= 1'b0;
          end
          // A group that started after the grant uses it or gives it back,
          // as does the turn holder at the end of its turn and a ray
          // finished by an error line
          if (reserved_q[m]) begin
            if (arm_i && owner_q[m] == arm_ray_i) armed_q[m] <= 1'b1;
            if (end_i && owner_q[m] == end_ray_i && armed_q[m]) begin
              reserved_q[m] <= 1'b0;
              armed_q[m]    <= 1'b0;
            end
            if (turn_valid_i && turn_release_i && owner_q[m] == hold_ray_i) begin
              reserved_q[m] <= 1'b0;
            end
            if (done_valid_i && owner_q[m] == done_ray_i) reserved_q[m] <= 1'b0;
            if (slot_free_valid_i && owner_q[m] == slot_free_i) reserved_q[m] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant_any) begin
      key_q[grant_index_o] <= request_key_i[winner];
      way_q[grant_index_o] <= request_way_i[winner];
    end
  end

  // Previous allocation, for the bypass compare of the next stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_o <= 1'b0;
    end else begin
      last_valid_o <= grant_any;
    end
  end

  always_ff @(posedge clk_i) begin
    last_ind_o   <= winner;
    last_key_o   <= request_key_i[winner];
    last_index_o <= grant_index_o;
  end

  // ==========================================================================
  // Read requests
  // ==========================================================================

  // One queue per port, as deep as the MSHR file, so a push always has room
  logic        [1:0]              queue_ready;
  logic        [1:0][COUNT_W-1:0] queue_count;
  mem_rd_req_t [1:0]              queue_entry;

  for (genvar r = 0; r < 2; r++) begin : g_queue
    assign queue_entry[r].addr = request_addr_i[r];
    assign queue_entry[r].beats_minus_one = r == REQ_BRICK ? 5'(BRICK_BEATS - 1) : 5'd0;
    assign queue_entry[r].tag = 8'(grant_index_o);

    chf_fifo #(
        .T    (mem_rd_req_t),
        .DEPTH(MSHRS)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (grant_o[r]),
        .in_ready_o (queue_ready[r]),
        .in_data_i  (queue_entry[r]),
        .out_valid_o(rd_req_valid_o[r]),
        .out_ready_i(rd_req_ready_i[r]),
        .out_data_o (rd_req_o[r]),
        .count_o    (queue_count[r])
    );
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic duplicate;
  logic double_reservation;

  always_comb begin
    duplicate = 1'b0;
    double_reservation = 1'b0;
    for (int unsigned a = 0; a < MSHRS; a++) begin
      for (int unsigned b = a + 1; b < MSHRS; b++) begin
        if (active[a] && active[b] && ind_q[a] == ind_q[b] && key_q[a] == key_q[b]) begin
          duplicate = 1'b1;
        end
        if (reserved_q[a] && reserved_q[b] && owner_q[a] == owner_q[b]) double_reservation = 1'b1;
      end
    end
  end

  a_one_allocation :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(grant_o[REQ_BRICK] && grant_o[REQ_IND]))
  else $error("chf_bcache_mshr two allocations in one cycle");

  logic allocation_over_live;

  always_comb begin
    allocation_over_live = 1'b0;
    for (int unsigned m = 0; m < MSHRS; m++) begin
      if (grant_any && active[m] && ind_q[m] == winner && key_q[m] == request_key_i[winner]) begin
        allocation_over_live = 1'b1;
      end
    end
  end

  a_no_allocation_over_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !allocation_over_live)
  else $error("chf_bcache_mshr allocation for a key with a live MSHR");

  a_one_live_mshr_per_key :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !duplicate)
  else $error("chf_bcache_mshr two live MSHRs for one key");

  a_allocate_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_any |-> !live_q[grant_index_o] && !filled_q[grant_index_o])
  else $error("chf_bcache_mshr allocated a live or filled MSHR");

  a_reserved_is_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (reserved_q & (live_q | filled_q)) == '0)
  else $error("chf_bcache_mshr reserved MSHR is live or filled");

  a_filled_not_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (filled_q & live_q) == '0)
  else $error("chf_bcache_mshr MSHR both live and filled");

  a_fill_not_poisoned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!brick_fill_i || (brick_free_i && !poisoned_q[brick_free_index_i])) &&
      (!ind_fill_i || (ind_free_i && !poisoned_q[ind_free_index_i])))
  else $error("chf_bcache_mshr fill completed on a poisoned MSHR");

  a_one_reservation_per_ray :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !double_reservation)
  else $error("chf_bcache_mshr a ray holds two reservations");

  a_reserve_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reserve_i |-> |free_open)
  else $error("chf_bcache_mshr reservation without a free MSHR");

  // Reservation grants and allocations of unreserved MSHRs never meet
  a_reserve_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reserve_i |-> !(grant_any && !reserved_q[grant_index_o]))
  else $error("chf_bcache_mshr reservation in the cycle of a free allocation");

  a_no_free_allocation_while_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(grant_any && full_waiting_i && !reserved_q[grant_index_o]))
  else $error("chf_bcache_mshr allocated past a full-file waiter");

  a_free_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!brick_free_i || live_q[brick_free_index_i]) && (!ind_free_i || live_q[ind_free_index_i]))
  else $error("chf_bcache_mshr free of an MSHR that is not live");

  a_free_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!brick_free_i || !ind_q[brick_free_index_i]) && (!ind_free_i || ind_q[ind_free_index_i]))
  else $error("chf_bcache_mshr fill completed on an MSHR of the other kind");

  for (genvar r = 0; r < 2; r++) begin : g_queue_checks
    a_queue_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni) grant_o[r] |-> queue_ready[r])
    else $error("chf_bcache_mshr read request queue %0d full", r);

    a_request_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_req_valid_o[r] && !rd_req_ready_i[r] |=> rd_req_valid_o[r] && $stable(
        rd_req_o[r]
    ))
    else $error("chf_bcache_mshr read request %0d dropped while stalled", r);

    a_queue_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni) queue_count[r] <= COUNT_W'(MSHRS))
    else $error("chf_bcache_mshr read request queue %0d above depth", r);
  end
`endif

  // ==========================================================================
  // Formal properties
  // ==========================================================================

`ifdef CHF_FORMAL
  `define CHF_MSHR_PROPERTIES
`elsif SYNTHESIS
`else
  `define CHF_MSHR_PROPERTIES
`endif

`ifdef CHF_MSHR_PROPERTIES
  logic key_shared;
  logic way_shared;
  logic owner_shared;

  // Pairs of MSHRs that hold one key, one way of a set or one ray's reservation
  always_comb begin
    key_shared   = 1'b0;
    way_shared   = 1'b0;
    owner_shared = 1'b0;
    for (int unsigned a = 0; a < MSHRS; a++) begin
      for (int unsigned b = a + 1; b < MSHRS; b++) begin
        if (active[a] && active[b] && ind_q[a] == ind_q[b] && key_q[a] == key_q[b]) begin
          key_shared = 1'b1;
        end
        if (holds[a] && holds[b] && ind_q[a] && ind_q[b] &&
            key_q[a][IND_SET_W-1:0] == key_q[b][IND_SET_W-1:0] &&
            way_q[a][IND_WAY_W-1:0] == way_q[b][IND_WAY_W-1:0]) begin
          way_shared = 1'b1;
        end
        if (holds[a] && holds[b] && !ind_q[a] && !ind_q[b] &&
            key_q[a][SET_W-1:0] == key_q[b][SET_W-1:0] &&
            way_q[a][WAY_W-1:0] == way_q[b][WAY_W-1:0]) begin
          way_shared = 1'b1;
        end
        if (reserved_q[a] && reserved_q[b] && owner_q[a] == owner_q[b]) owner_shared = 1'b1;
      end
    end
  end

  // An MSHR is granted only when nothing holds it, or to the ray that reserved it
  f_grant_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(grant_any && (live_q[grant_index_o] || filled_q[grant_index_o] ||
        (reserved_q[grant_index_o] && owner_q[grant_index_o] != request_ray_i[winner]))));

  f_reserved_unheld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (reserved_q & (live_q | filled_q)) == '0);

  f_one_reservation_per_ray :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !owner_shared);

  f_one_mshr_per_key :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !key_shared);

  // A cache way is held by at most one fill or pinned line
  f_way_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !way_shared);

  // No ray but the holder allocates in the held set
  f_held_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(grant_o[REQ_BRICK] && hold_valid_i && !hold_ind_i &&
        request_key_i[REQ_BRICK][SET_W-1:0] == SET_W'(hold_set_i) &&
        request_ray_i[REQ_BRICK] != hold_ray_i) &&
      !(grant_o[REQ_IND] && hold_valid_i && hold_ind_i &&
        request_key_i[REQ_IND][IND_SET_W-1:0] == IND_SET_W'(hold_set_i) &&
        request_ray_i[REQ_IND] != hold_ray_i));

  // The reservation report names exactly the rays that hold one
  f_check_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_reserved_o == (check_by != '0));

  c_held_set_blocks :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      request_i[REQ_BRICK] && held_for_other[REQ_BRICK] && request_found_i[REQ_BRICK]);

  c_reserved_grant :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      grant_any && reserved_q[grant_index_o] && hold_valid_i);
  `undef CHF_MSHR_PROPERTIES
`endif

endmodule
