// ============================================================================
// chf_bcache_waiters.sv : per-ray wait records, pin counts and wake-ups
// ============================================================================

module chf_bcache_waiters
  import chf_pkg::*;
#(
    parameter  chf_cfg_t    CFG         = CHF_CFG,
    localparam int unsigned RAYS        = ray_slots(CFG),
    localparam int unsigned MSHRS       = CFG.mshrs,
    localparam int unsigned MSHR_W      = MSHRS > 1 ? $clog2(MSHRS) : 1,
    localparam int unsigned RAY_W       = $clog2(RAYS),
    localparam int unsigned COUNT_W     = $clog2(RAYS + 1),
    localparam int unsigned BRICK_SET_W = $clog2(CFG.cache_sets),
    localparam int unsigned IND_SET_W   = $clog2(CFG.ind_sets),
    localparam int unsigned SET_W       = BRICK_SET_W > IND_SET_W ? BRICK_SET_W : IND_SET_W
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
    input  logic                         finish_i,
    input  logic [       1:0]            join_i,
    input  logic [ MSHRS-1:0]            poison_i,
    input  logic [ MSHRS-1:0]            fill_i,
    input  logic [ MSHRS-1:0]            free_i,
    input  logic [ MSHRS-1:0]            filled_i,
    input  logic [ MSHRS-1:0]            ind_i,
    input  logic                         brick_pass_i,
    input  logic                         brick_first_i,
    input  logic                         brick_last_i,
    input  logic                         brick_replay_i,
    input  logic                         look_ind_i,
    input  logic [       1:0]            block_i,
    input  logic [       1:0][SET_W-1:0] block_set_i,
    input  logic                         way_free_i,
    input  logic                         reserve_i,
    input  logic                         slot_free_valid_i,
    input  logic [ RAY_W-1:0]            slot_free_i,
    input  logic                         ray_done_valid_i,
    input  logic [ RAY_W-1:0]            ray_done_i,
    output logic                         full_waiting_o,
    output logic                         pick_valid_o,
    output logic [ RAY_W-1:0]            pick_o,
    output logic [ MSHRS-1:0]            pinned_o,
    output logic [  RAYS-1:0]            waiting_o,
    output logic                         hold_valid_o,
    output logic                         hold_ind_o,
    output logic [ SET_W-1:0]            hold_set_o,
    output logic [ RAY_W-1:0]            hold_owner_o,
    output logic                         wake_valid_o,
    output logic [  RAYS-1:0]            wake_mask_o
);

  localparam int unsigned BRICK = 0;
  localparam int unsigned IND = 1;
  localparam int unsigned CACHES = 2;

  // ==========================================================================
  // State
  // ==========================================================================

  // Each ray holds at most one record per cache, the MSHR that it waits on
  // or, once that MSHR has filled, the line that it pins. Each MSHR counts
  // the records that name it.
  logic [CACHES-1:0][   RAYS-1:0]             held_q;
  logic [CACHES-1:0][   RAYS-1:0][MSHR_W-1:0] target_q;
  logic [ MSHRS-1:0][COUNT_W-1:0]             count_q;
  logic [  RAYS-1:0]                          full_q;
  logic [  RAYS-1:0]                          way_q;
  logic [  RAYS-1:0]                          freed;
  logic [  RAYS-1:0]                          finished;
  logic [  RAYS-1:0]                          wake;
  logic [ RAY_W-1:0]                          owner_q;
  logic                                       owner_full_q;
  logic                                       owner_full_d;
  logic [ RAY_W-1:0]                          owner_next;

  assign freed = slot_free_valid_i ? RAYS'(1) << slot_free_i : '0;

  assign waiting_o = full_q | way_q | held_q[BRICK] | held_q[IND];

  for (genvar m = 0; m < MSHRS; m++) begin : g_pinned
    assign pinned_o[m] = count_q[m] != '0;
  end

  // ==========================================================================
  // MSHR events
  // ==========================================================================

  // A poison, or the free of an MSHR that still has records, clears the
  // records that name it. Brick events name at most one MSHR per cycle, so
  // each record compares an index. A range invalidate can poison several
  // indirection MSHRs at once, so it clears and wakes every indirection
  // record instead, and the woken rays look up again.
  logic [ MSHRS-1:0] drop;
  logic [ MSHRS-1:0] brick_drop_bits;
  logic [ MSHRS-1:0] brick_fill_bits;
  logic [ MSHRS-1:0] ind_fill_bits;
  logic              brick_drop_any;
  logic              brick_poison_any;
  logic              brick_fill_any;
  logic              ind_fill_any;
  logic              ind_drop_any;
  logic [MSHR_W-1:0] brick_drop_index;
  logic [MSHR_W-1:0] brick_fill_index;
  logic [MSHR_W-1:0] ind_fill_index;

  assign drop             = poison_i | (free_i & pinned_o);
  assign brick_drop_bits  = drop & ~ind_i;
  assign brick_fill_bits  = fill_i & ~ind_i;
  assign ind_fill_bits    = fill_i & ind_i;

  assign brick_drop_any   = brick_drop_bits != '0;
  assign brick_poison_any = (poison_i & ~ind_i) != '0;
  assign brick_fill_any   = brick_fill_bits != '0;
  assign ind_fill_any     = ind_fill_bits != '0;
  assign ind_drop_any     = (drop & ind_i) != '0;

  always_comb begin
    brick_drop_index = '0;
    brick_fill_index = '0;
    ind_fill_index   = '0;
    for (int unsigned m = 0; m < MSHRS; m++) begin
      if (brick_drop_bits[m]) brick_drop_index |= MSHR_W'(m);
      if (brick_fill_bits[m]) brick_fill_index |= MSHR_W'(m);
      if (ind_fill_bits[m]) ind_fill_index |= MSHR_W'(m);
    end
  end

  // Record hits per ray
  logic [CACHES-1:0][RAYS-1:0] dropped;
  logic [CACHES-1:0][RAYS-1:0] stopped;

  for (genvar r = 0; r < RAYS; r++) begin : g_event
    logic brick_on_drop;
    logic brick_on_fill;
    logic ind_on_fill;

    assign brick_on_drop = target_q[BRICK][r] == brick_drop_index;
    assign brick_on_fill = target_q[BRICK][r] == brick_fill_index;
    assign ind_on_fill = target_q[IND][r] == ind_fill_index;

    assign dropped[BRICK][r] = held_q[BRICK][r] && brick_drop_any && brick_on_drop;
    assign dropped[IND][r] = held_q[IND][r] && ind_drop_any;
    assign stopped[BRICK][r] = held_q[BRICK][r] &&
        ((brick_fill_any && brick_on_fill) || (brick_poison_any && brick_on_drop));
    assign stopped[IND][r] = held_q[IND][r] && ((ind_fill_any && ind_on_fill) || ind_drop_any);
  end

  // ==========================================================================
  // Record writes
  // ==========================================================================

  // Old record of the ray at each allocation stage and of the freed slot
  logic [CACHES-1:0]             old_live;
  logic [CACHES-1:0][MSHR_W-1:0] old_target;
  logic [CACHES-1:0]             gone_live;
  logic [CACHES-1:0][MSHR_W-1:0] gone_target;
  logic [CACHES-1:0]             stage_freed;
  logic [CACHES-1:0]             new_valid;
  logic [CACHES-1:0][MSHR_W-1:0] new_target;
  logic [CACHES-1:0][MSHR_W-1:0] merge_first;
  logic [CACHES-1:0]             merge_found;
  logic [CACHES-1:0]             write;
  logic [CACHES-1:0]             release_old;

  // A record read here is compared with this cycle's drop again, which keeps
  // the per-ray compares out of the read path
  function automatic logic record_dropped(int unsigned c, logic [MSHR_W-1:0] target);
    if (c == IND) return ind_drop_any;
    return brick_drop_any && target == brick_drop_index;
  endfunction

  for (genvar c = 0; c < CACHES; c++) begin : g_stage
    assign old_target[c] = target_q[c][ray_i[c]];
    assign old_live[c] = held_q[c][ray_i[c]] && !record_dropped(c, old_target[c]);
    assign gone_target[c] = target_q[c][slot_free_i];
    assign gone_live[c] = slot_free_valid_i && held_q[c][slot_free_i] && !record_dropped(
        c, gone_target[c]
    );
    assign stage_freed[c] = slot_free_valid_i && slot_free_i == ray_i[c];

    chf_bcache_first #(
        .N(MSHRS)
    ) u_first_merge (
        .bits_i (merge_target_i[c]),
        .found_o(merge_found[c]),
        .index_o(merge_first[c])
    );

    assign new_valid[c]  = (alloc_i[c] || merge_i[c]) && !stage_freed[c];
    assign new_target[c] = alloc_i[c] ? alloc_index_i : merge_first[c];
  end

  // An indirection lookup clears the ray's record at the first pass of its
  // group, and the first wait of the group takes the record.
  assign write[IND]       = new_valid[IND] && (look_ind_i || !old_live[IND]);
  assign release_old[IND] = look_ind_i && old_live[IND] && !stage_freed[IND];

  // A brick record from an earlier group ends at the last pass of this group,
  // where a new wait can take it over, and is kept while a lane of the group
  // that hit replays, so the line stays until that lane is served. A new wait
  // that meets a record still held is not recorded. The ray is woken at once
  // to look up again only when that record names a filled MSHR, because a
  // live one will wake it. A record met that way at the first pass of a group
  // is kept through the last, so the parked ray still has its wake-up.
  typedef struct packed {
    logic             valid;
    logic [RAY_W-1:0] ray;
    logic             own;
    logic             kept;
    logic             clash;
  } group_t;

  group_t group_q;
  group_t group_d;
  logic   brick_pass;
  logic   later;
  logic   own;
  logic   kept;
  logic   clash;
  logic   renew;
  logic   conflict;
  logic   old_filled;
  logic   conflict_wake;

  assign brick_pass = brick_pass_i && !stage_freed[BRICK];
  assign later = !brick_first_i && group_q.valid && group_q.ray == ray_i[BRICK];
  assign own = later && group_q.own;
  assign kept = brick_replay_i || (later && group_q.kept);
  assign clash = later && group_q.clash;
  assign renew = new_valid[BRICK] && old_live[BRICK] && old_target[BRICK] == new_target[BRICK];
  assign release_old[BRICK] = brick_pass && brick_last_i && old_live[BRICK] && !own && !renew &&
      !kept && !clash;
  assign write[BRICK] = brick_pass && new_valid[BRICK] && (!old_live[BRICK] || release_old[BRICK]);
  assign conflict = brick_pass && new_valid[BRICK] && old_live[BRICK] && !own && !renew &&
      !release_old[BRICK];
  assign old_filled = filled_i[old_target[BRICK]];
  assign conflict_wake = conflict && old_filled;

  // A ray that keeps its record is woken, so no parked ray holds a pin
  logic keep_wake;
  assign keep_wake = brick_pass && brick_last_i && old_live[BRICK] && !own && !renew &&
      (kept || (clash && old_filled));

  always_comb begin
    group_d.valid = brick_pass && brick_first_i && !brick_last_i;
    group_d.ray   = ray_i[BRICK];
    group_d.own   = write[BRICK] || renew;
    group_d.kept  = brick_replay_i;
    group_d.clash = conflict && !old_filled;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q <= '0;
    end else begin
      group_q <= group_d;
    end
  end

  // ==========================================================================
  // Records and counts
  // ==========================================================================

  logic [CACHES-1:0][   RAYS-1:0]             held_d;
  logic [CACHES-1:0][   RAYS-1:0][MSHR_W-1:0] target_d;
  logic [ MSHRS-1:0][COUNT_W-1:0]             count_d;

  always_comb begin
    for (int unsigned c = 0; c < CACHES; c++) begin
      held_d[c]   = held_q[c] & ~dropped[c] & ~freed;
      target_d[c] = target_q[c];
      if (release_old[c]) held_d[c][ray_i[c]] = 1'b0;
      if (write[c]) begin
        held_d[c][ray_i[c]]   = 1'b1;
        target_d[c][ray_i[c]] = new_target[c];
      end
    end

    // One add per count, of at most two new records less at most four ended
    for (int unsigned m = 0; m < MSHRS; m++) begin
      logic [1:0] added;
      logic [2:0] ended;
      added = '0;
      ended = '0;
      for (int unsigned c = 0; c < CACHES; c++) begin
        added += 2'(write[c] && new_target[c] == MSHR_W'(m));
        ended += 3'(release_old[c] && old_target[c] == MSHR_W'(m));
        ended += 3'(gone_live[c] && gone_target[c] == MSHR_W'(m));
      end
      count_d[m] = count_q[m];
      if ((brick_drop_any && brick_drop_index == MSHR_W'(m)) || (ind_drop_any && ind_i[m])) begin
        count_d[m] = '0;
      end
      count_d[m] = count_d[m] + COUNT_W'(added) - COUNT_W'(ended);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q  <= '0;
      count_q <= '0;
    end else begin
      held_q  <= held_d;
      count_q <= count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    target_q <= target_d;
  end

  // ==========================================================================
  // Round-robin pick
  // ==========================================================================

  // The pick is registered to keep the 256-bit search out of the grant path,
  // so it is checked against the mask again before it is used. A way owner
  // that waits on a full file takes the next reservation ahead of the
  // round-robin, and the pointer stays where it was.
  logic [RAY_W-1:0] pointer_q;
  logic             pick_gone;
  logic [RAY_W-1:0] pick_q;
  logic             pick_any_q;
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q  <= '0;
      pick_q     <= '0;
      pick_any_q <= 1'b0;
    end else begin
      pick_q     <= owner_full_d ? owner_next : found_above ? pick_above : pick;
      pick_any_q <= found_any;
      if (reserve_i && !owner_full_q) pointer_q <= pick_q == RAY_W'(RAYS - 1) ? '0 : pick_q + 1'b1;
    end
  end

  // A pick made before its ray issued a finish, or before the owner was
  // finished by an error, is dropped in that cycle, because that ray issues
  // no further pass
  assign pick_gone = (issue_i && finish_i && ray_i[IND] == pick_q) || finished[pick_q];

  assign full_waiting_o = full_q != '0 || owner_full_q;
  assign pick_o = pick_q;

  assign pick_valid_o = !freed[pick_q] && !pick_gone &&
      (owner_full_q || (pick_any_q && full_q[pick_q]));

  // ==========================================================================
  // Way owner
  // ==========================================================================

  // One ray at a time owns the ways of the set in which it last failed to
  // find one. No other ray allocates in that set, so the owner takes the
  // next way given back there. A turn ends at the last pass of a group that
  // the owner issued after it became owner, if that group allocated in the
  // owner's known set or did not wait, or when the owner's slot is freed.
  // A group that meets a full file keeps the turn, because the lane of the
  // owned set is still to be served. The next
  // owner is picked round-robin from the way mask and woken, and only with
  // the mask empty does a ray that fails to find a way become owner at once.
  logic             owner_valid_q;
  logic             owner_known_q;
  logic             owner_ind_q;
  logic [SET_W-1:0] owner_set_q;
  logic             owner_armed_q;
  logic             owner_waited_q;
  logic             owner_took_q;
  logic             owner_vacant_q;
  logic             owner_done_q;
  logic             owner_done;
  logic             way_pick_fresh_q;
  logic [RAY_W-1:0] way_pointer_q;
  logic [RAY_W-1:0] way_pick_q;
  logic             way_pick_any_q;
  logic [RAY_W-1:0] way_pick;
  logic [RAY_W-1:0] way_pick_above;
  logic [ RAYS-1:0] way_above;
  logic             way_found_above;
  logic             way_found_any;
  logic             way_pick_valid;
  logic [      1:0] owner_block;
  logic [      1:0] owner_join;
  logic [      1:0] owner_wait;
  logic [      1:0] owner_take;
  logic [      1:0] pass_wait;
  logic             owner_reserved;
  logic             owner_full_set;
  logic             owner_issue;
  logic             owner_group_end;
  logic             turn_end;
  logic             turn_ending;
  logic             owner_open;
  logic             pick_issue;
  logic             owner_pick;
  logic             owner_claim;
  logic             claim_ind;

  for (genvar r = 0; r < RAYS; r++) begin : g_way_above
    if (r == RAYS - 1) begin : g_last
      assign way_above[r] = way_q[r];
    end else begin : g_compare
      assign way_above[r] = way_q[r] && RAY_W'(r) >= way_pointer_q;
    end
  end

  chf_bcache_first #(
      .N(RAYS)
  ) u_first_way_above (
      .bits_i (way_above),
      .found_o(way_found_above),
      .index_o(way_pick_above)
  );

  chf_bcache_first #(
      .N(RAYS)
  ) u_first_way_any (
      .bits_i (way_q),
      .found_o(way_found_any),
      .index_o(way_pick)
  );

  // A pick registered before the last pointer move is not used, so picks keep
  // round-robin order when a new owner's slot is freed at once
  assign way_pick_valid = way_pick_any_q && way_pick_fresh_q && way_q[way_pick_q] &&
      !freed[way_pick_q] && !finished[way_pick_q];

  // A block or a full file keeps the turn in either cache. Any indirection
  // wait keeps it too, because the group's brick lanes behind that entry were
  // not looked up. A brick miss elsewhere does not, so an owner whose lane of
  // the owned set was served by a hit or a merge still gives up its turn.
  for (genvar c = 0; c < CACHES; c++) begin : g_owner_pass
    if (c == IND) begin : g_ind
      assign pass_wait[c] = block_i[c] || join_i[c] || merge_i[c] || direct_i[c] || alloc_i[c];
    end else begin : g_brick
      assign pass_wait[c] = block_i[c] || join_i[c];
    end
    assign owner_block[c] = owner_valid_q && block_i[c] && ray_i[c] == owner_q;
    assign owner_join[c] = owner_valid_q && join_i[c] && ray_i[c] == owner_q;
    assign owner_take[c] = owner_valid_q && alloc_i[c] && ray_i[c] == owner_q && owner_known_q &&
        owner_ind_q == 1'(c) && block_set_i[c] == owner_set_q;
    assign owner_wait[c] = owner_valid_q && pass_wait[c] && ray_i[c] == owner_q && !owner_take[c];
  end

  assign owner_issue = owner_valid_q && issue_i && ray_i[IND] == owner_q;
  assign owner_group_end = owner_valid_q && brick_pass_i && brick_last_i &&
      ray_i[BRICK] == owner_q && owner_armed_q;

  // A pass that finishes the owner by an error drops its claim at once and
  // ends the turn one cycle later, which keeps the lane compare of the pass
  // off the hold path
  assign owner_done = owner_valid_q && ray_done_valid_i && ray_done_i == owner_q;
  assign finished = owner_done ? RAYS'(1) << owner_q : '0;

  assign turn_end = owner_valid_q && (owner_done_q ||
      (slot_free_valid_i && slot_free_i == owner_q) ||
      (owner_group_end && (owner_took_q || owner_take[BRICK] ||
       (!owner_waited_q && !owner_wait[BRICK]))));
  assign owner_open = !owner_valid_q || turn_end;
  assign owner_pick = owner_open && way_pick_valid;
  assign owner_claim = owner_open && !way_pick_any_q && block_i != '0;
  assign claim_ind = !block_i[BRICK];
  assign pick_issue = issue_i && ray_i[IND] == way_pick_q;

  // The hold is let go in the cycle in which the turn can end, so a ray that
  // misses the set then is not blocked by an owner that is leaving. The
  // owner's own brick outcome is left out to keep the hold off the grant
  // path. Only an indirection pass of another ray meets the hold in that
  // cycle, and it can take a way of a held indirection set only when every
  // indirection lane of the owner's group hit, so the owner needs none.
  assign turn_ending = owner_valid_q && (owner_done_q ||
      (slot_free_valid_i && slot_free_i == owner_q) ||
      (owner_group_end && (owner_took_q || !owner_waited_q)));

  // An owner that meets a full file waits for the next free MSHR ahead of
  // every other full-file waiter, and keeps that claim through its own
  // issues until it is granted a reservation. A finish pass, or a pass that
  // finishes the owner by an error, gives the claim up, so an owner whose
  // result is held takes no MSHR.
  assign owner_next = owner_pick ? way_pick_q : owner_claim ? ray_i[claim_ind] : owner_q;
  assign owner_reserved = reserve_i && pick_q == owner_next;

  always_comb begin
    if (owner_pick) owner_full_set = pick_issue && join_i[IND];
    else if (owner_open) owner_full_set = 1'b0;
    else owner_full_set = (owner_full_q && !(owner_issue && finish_i)) || owner_join != '0;
    owner_full_d = owner_full_set && !owner_reserved && !owner_done;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_valid_q    <= 1'b0;
      owner_known_q    <= 1'b0;
      owner_ind_q      <= 1'b0;
      owner_set_q      <= '0;
      owner_q          <= '0;
      owner_armed_q    <= 1'b0;
      owner_waited_q   <= 1'b0;
      owner_took_q     <= 1'b0;
      owner_vacant_q   <= 1'b0;
      owner_done_q     <= 1'b0;
      owner_full_q     <= 1'b0;
      way_pointer_q    <= '0;
      way_pick_q       <= '0;
      way_pick_any_q   <= 1'b0;
      way_pick_fresh_q <= 1'b1;
    end else begin
      way_pick_q       <= way_found_above ? way_pick_above : way_pick;
      way_pick_any_q   <= way_found_any;
      way_pick_fresh_q <= !owner_pick;
      owner_full_q     <= owner_full_d;
      owner_done_q     <= owner_done && !owner_open;

      // A turn that ends on a stale pick leaves the owner vacant until a
      // pick lands, so a way given back meanwhile does not wake the mask
      if (owner_pick || owner_claim) owner_vacant_q <= 1'b0;
      else if (owner_open) owner_vacant_q <= way_found_any;

      // A ray picked in the cycle its pass group issues owns that group
      if (owner_pick) begin
        owner_valid_q  <= 1'b1;
        owner_known_q  <= pick_issue && block_i[IND];
        owner_ind_q    <= 1'b1;
        owner_set_q    <= block_set_i[IND];
        owner_q        <= way_pick_q;
        owner_armed_q  <= pick_issue;
        owner_waited_q <= pick_issue && pass_wait[IND];
        owner_took_q   <= 1'b0;
        way_pointer_q  <= way_pick_q == RAY_W'(RAYS - 1) ? '0 : way_pick_q + 1'b1;
      end else if (owner_claim) begin
        owner_valid_q  <= 1'b1;
        owner_known_q  <= 1'b1;
        owner_ind_q    <= claim_ind;
        owner_set_q    <= block_set_i[claim_ind];
        owner_q        <= ray_i[claim_ind];
        owner_armed_q  <= 1'b0;
        owner_waited_q <= 1'b0;
        owner_took_q   <= 1'b0;
      end else if (owner_open) begin
        owner_valid_q <= 1'b0;
      end else begin
        // A failed search of the owner names its set
        for (int unsigned c = 0; c < CACHES; c++) begin
          if (owner_block[c]) begin
            owner_known_q <= 1'b1;
            owner_ind_q   <= 1'(c);
            owner_set_q   <= block_set_i[c];
          end
        end
        if (owner_issue) begin
          owner_armed_q  <= 1'b1;
          owner_waited_q <= owner_wait[IND];
          owner_took_q   <= owner_take[IND];
        end else if (owner_group_end) begin
          owner_armed_q  <= 1'b0;
          owner_waited_q <= 1'b0;
          owner_took_q   <= 1'b0;
        end else begin
          if (owner_wait != '0) owner_waited_q <= 1'b1;
          if (owner_take != '0) owner_took_q <= 1'b1;
        end
      end
    end
  end

  assign hold_valid_o = owner_valid_q && owner_known_q && !turn_ending;
  assign hold_ind_o   = owner_ind_q;
  assign hold_set_o   = owner_set_q;
  assign hold_owner_o = owner_q;

  // ==========================================================================
  // Wake-ups
  // ==========================================================================

  // A fill or a poison wakes the rays whose records name it, a reservation
  // wakes its ray, and a released way wakes the way owner. The other rays in
  // the way mask stay parked until they own a set, so the round-robin pick
  // always sees them. Without an owner a released way wakes the whole mask.
  logic [RAYS-1:0] stop_wake;
  logic [RAYS-1:0] way_woken;
  logic [RAYS-1:0] way_wake;
  logic [     1:0] block_wake;
  logic [     1:0] direct_live;
  logic [     1:0] block_live;
  logic            conflict_live;
  logic            wake_any;

  always_comb begin
    if (!way_free_i || owner_vacant_q) way_woken = '0;
    else if (owner_valid_q) way_woken = way_q & (RAYS'(1) << owner_q);
    else way_woken = way_q;
  end

  // A ray that blocks while the set is open, or as its owner, is woken by a
  // way given back in the same cycle, which its search could not see
  for (genvar c = 0; c < CACHES; c++) begin : g_block_wake
    assign block_wake[c] = block_i[c] && way_free_i && (owner_open || ray_i[c] == owner_q);
  end

  always_comb begin
    stop_wake = (stopped[BRICK] | stopped[IND]) & ~freed;
    way_wake = way_woken & ~freed;
    wake = stop_wake | way_wake;
    for (int unsigned c = 0; c < CACHES; c++) begin
      if (direct_i[c]) wake[ray_i[c]] = 1'b1;
      if (block_wake[c]) wake[ray_i[c]] = 1'b1;
    end
    if (conflict_wake || keep_wake) wake[ray_i[BRICK]] = 1'b1;
    if (reserve_i) wake[pick_q] = 1'b1;
    if (owner_pick) wake[way_pick_q] = 1'b1;
    wake &= ~freed;
  end

  // The valid bit is built from its terms, so the 256-bit OR stays off the
  // path from the allocation stage
  for (genvar c = 0; c < CACHES; c++) begin : g_direct_live
    assign direct_live[c] = direct_i[c] && !stage_freed[c];
    assign block_live[c]  = block_wake[c] && !stage_freed[c];
  end

  assign conflict_live = conflict_wake || keep_wake;
  assign wake_any = stop_wake != '0 || way_wake != '0 || direct_live != '0 || block_live != '0 ||
      conflict_live || reserve_i || owner_pick;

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
  // still finds the file full or its set held. An owner finished by an error
  // leaves both for good.
  always_comb begin
    full_d = full_q;
    if (issue_i) full_d[ray_i[IND]] = 1'b0;
    for (int unsigned c = 0; c < CACHES; c++) begin
      if (join_i[c]) full_d[ray_i[c]] = 1'b1;
    end
    if (reserve_i) full_d[pick_q] = 1'b0;
    full_d &= ~freed & ~finished;

    way_d = way_q & ~way_woken;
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
  assign unused_waiters = ^{merge_found};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Every ray that joined a mask or took a record keeps one until it is
  // woken, finished or freed, or issues a new pass group
  logic [RAYS-1:0] joined_q;
  logic [RAYS-1:0] joined;
  logic [RAYS-1:0] issued;

  assign issued = issue_i ? RAYS'(1) << ray_i[IND] : '0;

  always_comb begin
    joined = '0;
    for (int unsigned c = 0; c < CACHES; c++) begin
      if (alloc_i[c]) joined[ray_i[c]] = 1'b1;
      if (merge_i[c] && (merge_target_i[c] & ~poison_i) != '0) joined[ray_i[c]] = 1'b1;
      if (join_i[c]) joined[ray_i[c]] = 1'b1;
      if (block_i[c]) joined[ray_i[c]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      joined_q <= '0;
    end else begin
      joined_q <= ((joined_q & ~issued) | joined) & ~wake & ~freed & ~finished;
    end
  end

  a_parked_ray_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (joined_q & ~waiting_o) == '0)
  else $error("chf_bcache_waiters a ray left every mask without a wake-up");

  a_issue_leaves_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_i && !(join_i[0] && ray_i[0] == ray_i[IND]) && !join_i[IND] |=> !full_q[$past(
      ray_i[IND]
  )])
  else $error("chf_bcache_waiters new pass group left its ray in the full-file mask");

  a_merge_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !((merge_i[0] && (merge_target_i[0] & (poison_i | free_i | filled_i)) != '0) ||
        (merge_i[1] && (merge_target_i[1] & (poison_i | free_i | filled_i)) != '0)))
  else $error("chf_bcache_waiters merge into a poisoned, freeing or filled MSHR");

  a_alloc_not_stopping :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_i != '0 |-> !poison_i[alloc_index_i] && !fill_i[alloc_index_i] &&
          !filled_i[alloc_index_i])
  else $error("chf_bcache_waiters allocation of a busy MSHR");

  a_fill_not_filled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (fill_i & filled_i) == '0)
  else $error("chf_bcache_waiters fill of a filled MSHR");

  a_allocated_mask_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_i != '0 |-> count_q[alloc_index_i] == '0)
  else $error("chf_bcache_waiters allocated MSHR still has waiters");

  a_wake_valid_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wake_any == (wake != '0))
  else $error("chf_bcache_waiters wake valid differs from the mask");

  a_reserve_waiter :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reserve_i |-> pick_valid_o)
  else $error("chf_bcache_waiters reservation without a valid pick");

  a_reserve_not_gone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reserve_i |-> !pick_gone)
  else $error("chf_bcache_waiters reservation for a ray with no further pass");

  a_done_owner_leaves :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      owner_done_q |-> !owner_full_q && !hold_valid_o)
  else $error("chf_bcache_waiters finished owner kept its claim or its hold");

  a_one_allocation :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(alloc_i[0] && alloc_i[1]))
  else $error("chf_bcache_waiters two allocations in one cycle");

  a_brick_events_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      brick_drop_bits
  ) && $onehot0(
      brick_fill_bits
  ) && $onehot0(
      ind_fill_bits
  ))
  else $error("chf_bcache_waiters two brick drops or two fills of one cache in a cycle");

  a_write_not_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(write[BRICK] && drop[new_target[BRICK]]) && !(write[IND] && drop[new_target[IND]]))
  else $error("chf_bcache_waiters record written for a dropped MSHR");

  // An allocated MSHR takes its kind in the next cycle, so merges are checked
  a_record_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(write[BRICK] && !alloc_i[BRICK] && ind_i[new_target[BRICK]]) &&
      !(write[IND] && !alloc_i[IND] && !ind_i[new_target[IND]]))
  else $error("chf_bcache_waiters record names an MSHR of the other cache");

  // The second pass of a group reaches the brick allocation stage in the
  // cycle after the first
  a_second_pass_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      group_q.valid |-> brick_pass_i && !brick_first_i && ray_i[BRICK] == group_q.ray)
  else $error("chf_bcache_waiters second pass of a group did not follow the first");

  // Each count equals the number of records that name its MSHR
  logic [MSHRS-1:0][COUNT_W-1:0] recount;
  logic                          count_wrong;

  always_comb begin
    recount = '0;
    for (int unsigned c = 0; c < CACHES; c++) begin
      for (int unsigned r = 0; r < RAYS; r++) begin
        if (held_q[c][r]) recount[target_q[c][r]] += COUNT_W'(1);
      end
    end
    count_wrong = recount != count_q;
  end

  a_count_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !count_wrong)
  else $error("chf_bcache_waiters pin count differs from the records");
`endif

  // ==========================================================================
  // Formal properties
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
  logic [RAYS-1:0] waiter_owner_due_q;
  logic [RAYS-1:0] waiter_woken;
  logic [RAYS-1:0] waiter_owner;

  assign waiter_issued = issue_i ? RAYS'(1) << ray_i[IND] : '0;
  assign waiter_woken  = wake_valid_o ? wake_mask_o : '0;
  assign waiter_owner  = owner_valid_q ? RAYS'(1) << owner_q : '0;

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
  // way owner, or the whole way mask without one, when a way is given back
  always_comb begin
    waiter_due = '0;
    for (int unsigned c = 0; c < CACHES; c++) begin
      for (int unsigned r = 0; r < RAYS; r++) begin
        if (held_q[c][r] && (fill_i[target_q[c][r]] || poison_i[target_q[c][r]])) begin
          waiter_due[r] = 1'b1;
        end
        if (c == IND && held_q[c][r] && (poison_i & ind_i) != '0) waiter_due[r] = 1'b1;
      end
    end
    waiter_due &= ~freed;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiter_joined_q    <= '0;
      waiter_woken_q     <= '0;
      waiter_due_q       <= '0;
      waiter_owner_due_q <= '0;
    end else begin
      waiter_woken_q <= (waiter_woken_q & ~waiter_issued) | wake;
      waiter_joined_q <= ((waiter_joined_q & ~waiter_issued) |
          (waiter_joined & ~(waiter_woken_q & ~waiter_issued))) & ~wake & ~freed & ~finished;
      waiter_due_q <= waiter_due;
      waiter_owner_due_q <= !way_free_i || owner_vacant_q ? '0 :
          (owner_valid_q ? way_q & waiter_owner : way_q) & ~freed;
    end
  end

  // Each count equals the number of records that name its MSHR
  logic [MSHRS-1:0][COUNT_W-1:0] waiter_count;

  always_comb begin
    waiter_count = '0;
    for (int unsigned c = 0; c < CACHES; c++) begin
      for (int unsigned r = 0; r < RAYS; r++) begin
        if (held_q[c][r]) waiter_count[target_q[c][r]] += COUNT_W'(1);
      end
    end
  end

  // Nothing is lost: a waiting ray leaves its record and masks only with a
  // wake-up
  f_waiter_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (waiter_joined_q & ~waiting_o) == '0);

  // A fill or a poison wakes the rays whose records name it one cycle later
  f_wake_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (waiter_due_q & ~waiter_woken) == '0);

  f_count_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) waiter_count == count_q);

  // A way given back wakes the parked way owner, or the whole way mask while
  // no ray owns a set and no pick is pending
  f_owner_woken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (waiter_owner_due_q & ~waiter_woken) == '0);

  // One owner at a time, and a way given back wakes no other ray of the way
  // mask while it owns
  f_owner_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(owner_valid_q && (way_woken & ~waiter_owner) != '0) &&
      !(hold_valid_o && !owner_valid_q));

  // A pending pick leaves no owner, and a turn that can end holds no set
  // unless the owner's own brick pass takes the way
  f_owner_leaves :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(owner_vacant_q && owner_valid_q) && !(turn_end && hold_valid_o && !owner_take[BRICK]));

  // Turns of other rays while each ray waits in the way mask. The first
  // cycle of a wait can meet one pick or claim made without it, and every
  // later pick moves the pointer at least one slot nearer, so the count and
  // the pointer's distance to the ray add up to at most RAYS.
  logic [RAYS-1:0][COUNT_W-1:0] waiter_turns_q;
  logic [RAYS-1:0]              waiter_way;
  logic [RAYS-1:0]              waiter_way_next;
  logic                         waiter_start;
  logic                         waiter_owner_next_valid;
  logic                         waiter_turns_over;
  logic                         waiter_turns_far;
  logic                         waiter_group_full_q;
  logic                         waiter_group_full;
  logic                         waiter_group_took_q;
  logic                         waiter_group_took;
  logic                         waiter_owner_freed;
  logic                         waiter_claim_held;

  assign waiter_start = owner_pick || owner_claim;
  assign waiter_owner_next_valid = waiter_start || (owner_valid_q && !owner_open);

  // Round-robin distance from the pointer, modulo the slot count
  function automatic logic [COUNT_W:0] waiter_distance(int unsigned r);
    if (RAY_W'(r) >= way_pointer_q) return (COUNT_W + 1)'(RAY_W'(r) - way_pointer_q);
    return (COUNT_W + 1)'(r + RAYS) - (COUNT_W + 1)'(way_pointer_q);
  endfunction

  always_comb begin
    logic [COUNT_W:0] distance;
    waiter_turns_over = 1'b0;
    waiter_turns_far  = 1'b0;
    for (int unsigned r = 0; r < RAYS; r++) begin
      waiter_way[r] = way_q[r] && !(owner_valid_q && owner_q == RAY_W'(r));
      waiter_way_next[r] = way_d[r] && !(waiter_owner_next_valid && owner_next == RAY_W'(r));
      if (waiter_way[r] && waiter_turns_q[r] > COUNT_W'(RAYS)) waiter_turns_over = 1'b1;
      distance = {1'b0, waiter_turns_q[r]} + waiter_distance(r);
      if (waiter_way[r] && distance > (COUNT_W + 1)'(RAYS)) waiter_turns_far = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiter_turns_q <= '0;
    end else begin
      for (int unsigned r = 0; r < RAYS; r++) begin
        if (!waiter_way_next[r]) waiter_turns_q[r] <= '0;
        else if (waiter_start && owner_next != RAY_W'(r)) begin
          waiter_turns_q[r] <= waiter_turns_q[r] + 1'b1;
        end
      end
    end
  end

  // Full-file joins and allocations in the owned set of the owner's group
  assign waiter_group_full  = (owner_issue ? 1'b0 : waiter_group_full_q) || owner_join != '0;
  assign waiter_group_took  = (owner_issue ? 1'b0 : waiter_group_took_q) || owner_take != '0;
  assign waiter_owner_freed = owner_valid_q && slot_free_valid_i && slot_free_i == owner_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiter_group_full_q <= 1'b0;
      waiter_group_took_q <= 1'b0;
    end else if (owner_pick) begin
      waiter_group_full_q <= pick_issue && join_i[IND];
      waiter_group_took_q <= 1'b0;
    end else if (owner_open || owner_group_end) begin
      waiter_group_full_q <= 1'b0;
      waiter_group_took_q <= 1'b0;
    end else begin
      waiter_group_full_q <= waiter_group_full;
      waiter_group_took_q <= waiter_group_took;
    end
  end

  // A claim made from a block that only the hold caused would park on a set
  // with ways to give
  assign waiter_claim_held = owner_claim && hold_valid_o && hold_ind_o == claim_ind &&
      hold_set_o == block_set_i[claim_ind] && hold_owner_o != ray_i[claim_ind];

  // At most RAYS turns of other rays start while a ray waits in the way mask
  f_way_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !waiter_turns_over);

  f_way_pointer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !waiter_turns_far);

  // Slot numbers stay below the slot count, which need not be a power of two
  f_slot_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      way_pointer_q < RAY_W'(RAYS) && pointer_q < RAY_W'(RAYS) && owner_q < RAY_W'(RAYS));

  // A group of the owner that meets a full file and takes no way keeps the turn
  f_turn_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(owner_group_end && turn_end && !waiter_owner_freed && waiter_group_full &&
        !waiter_group_took));

  f_turn_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(owner_valid_q && waiter_group_full_q && !owner_waited_q) &&
      !(owner_valid_q && waiter_group_took_q != owner_took_q));

  // An owner that waits on a full file is the only ray that can be granted a
  // reservation
  f_owner_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(owner_full_q && (!owner_valid_q || pick_q != owner_q)));

  f_claim_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !waiter_claim_held);

  // A ray that issues a finish or is finished by an error is granted no
  // reservation, and a finished owner keeps no claim or hold
  f_reserve_gone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(reserve_i && pick_gone) && !(owner_done_q && (owner_full_q || hold_valid_o)));

`ifndef CHF_FORMAL
  // Concurrent forms of the bounded wait for the simulation builds
  for (genvar r = 0; r < RAYS; r++) begin : g_way_bound
    a_way_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        waiter_way[r] |-> waiter_turns_q[r] <= COUNT_W'(RAYS))
    else $error("chf_bcache_waiters ray %0d saw more than %0d turns in the way mask", r, RAYS);
  end

  a_turn_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      owner_group_end && waiter_group_full && !waiter_group_took && !waiter_owner_freed |=>
      owner_valid_q && owner_q == $past(
      owner_q
  ))
  else $error("chf_bcache_waiters owner's turn ended on a full MSHR file");

  a_owner_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reserve_i && owner_full_q |-> owner_valid_q && pick_q == owner_q)
  else $error("chf_bcache_waiters reservation passed a way owner that waits on a full file");
`endif
  `undef CHF_WAITERS_PROPERTIES
`endif

endmodule
