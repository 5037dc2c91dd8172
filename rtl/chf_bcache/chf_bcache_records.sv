// ============================================================================
// chf_bcache_records.sv : per-ray wait records and pin counts
// ============================================================================

module chf_bcache_records
  import chf_pkg::*;
#(
    parameter  chf_cfg_t    CFG     = CHF_CFG,
    localparam int unsigned RAYS    = ray_slots(CFG),
    localparam int unsigned MSHRS   = CFG.mshrs,
    localparam int unsigned MSHR_W  = MSHRS > 1 ? $clog2(MSHRS) : 1,
    localparam int unsigned RAY_W   = $clog2(RAYS),
    localparam int unsigned COUNT_W = $clog2(RAYS + 1)
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic [       1:0]                        alloc_i,
    input  logic [MSHR_W-1:0]                        alloc_index_i,
    input  logic [       1:0][RAY_W-1:0]             ray_i,
    input  logic [       1:0]                        merge_i,
    input  logic [       1:0][MSHRS-1:0]             merge_target_i,
    input  logic [ MSHRS-1:0]                        poison_i,
    input  logic [ MSHRS-1:0]                        fill_i,
    input  logic [ MSHRS-1:0]                        free_i,
    input  logic [ MSHRS-1:0]                        filled_i,
    input  logic [ MSHRS-1:0]                        ind_i,
    input  logic                                     brick_pass_i,
    input  logic                                     brick_first_i,
    input  logic                                     brick_last_i,
    input  logic                                     brick_replay_i,
    input  logic                                     look_ind_i,
    input  logic                                     slot_free_valid_i,
    input  logic [ RAY_W-1:0]                        slot_free_i,
    input  logic [ RAY_W-1:0]                        holder_i,
    input  logic [       1:0]                        turn_pass_i,
    input  logic                                     served_done_i,
    input  logic                                     turn_release_i,
    output logic [       1:0][ RAYS-1:0]             held_o,
    output logic [       1:0][ RAYS-1:0][MSHR_W-1:0] target_o,
    output logic [       1:0]                        kept_o,
    output logic [ MSHRS-1:0]                        pinned_o,
    output logic [  RAYS-1:0]                        stop_wake_o,
    output logic                                     stop_any_o,
    output logic [       1:0]                        stage_wake_o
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
  logic [  RAYS-1:0]                          freed;

  assign freed    = slot_free_valid_i ? RAYS'(1) << slot_free_i : '0;
  assign held_o   = held_q;
  assign target_o = target_q;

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

  assign stop_wake_o = (stopped[BRICK] | stopped[IND]) & ~freed;
  assign stop_any_o  = stop_wake_o != '0;

  // ==========================================================================
  // Kept records
  // ==========================================================================

  // The holder's records taken during its turn are kept across its pass
  // groups, so the lines that they pin stay for the served lane. The pass
  // that decides the served lane, a FINISH group or the end of the turn
  // returns them to the ordinary rules.
  logic [CACHES-1:0] kept_q;
  logic [CACHES-1:0] kept;

  assign kept   = kept_q & {CACHES{!turn_release_i}};
  assign kept_o = kept_q;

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
  logic [CACHES-1:0]             stage_kept;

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
    assign stage_kept[c] = turn_pass_i[c] && kept[c];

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
  // group, and the first wait of the group takes the record. A kept record
  // stays, and a wait that meets it is not recorded.
  logic ind_release;
  logic ind_meet;

  assign ind_release      = look_ind_i && old_live[IND] && !stage_freed[IND] && !stage_kept[IND];
  assign write[IND]       = new_valid[IND] && (ind_release || !old_live[IND]);
  assign release_old[IND] = ind_release;
  assign ind_meet         = new_valid[IND] && old_live[IND] && !write[IND];

  // A brick record from an earlier group ends at the last pass of this group,
  // where a new wait can take it over, and is kept while a lane of the group
  // that hit replays, so the line stays until that lane is served. It is kept
  // through one such group only, because a lane displaced in every group
  // would otherwise pin the line for ever. A new wait that meets a record
  // still held is not recorded. The ray is woken at once to look up again
  // only when that record names a filled MSHR, because a live one will wake
  // it. A record met that way at the first pass of a group is kept through
  // the last, so the parked ray still has its wake-up.
  typedef struct packed {
    logic             valid;
    logic [RAY_W-1:0] ray;
    logic             own;
    logic             kept;
    logic             clash;
  } group_t;

  group_t            group_q;
  group_t            group_d;
  logic   [RAYS-1:0] replayed_q;
  logic   [RAYS-1:0] replayed_d;
  logic              brick_pass;
  logic              later;
  logic              own;
  logic              replay_hit;
  logic              replay_once;
  logic              replay_kept;
  logic              replay_keep;
  logic              clash;
  logic              renew;
  logic              conflict;
  logic              old_filled;
  logic              conflict_wake;
  logic              keep_wake;
  logic              replace;
  logic              decide_keep;

  assign brick_pass = brick_pass_i && !stage_freed[BRICK];
  assign later = !brick_first_i && group_q.valid && group_q.ray == ray_i[BRICK];
  assign own = later && group_q.own;
  assign replay_hit = brick_replay_i || (later && group_q.kept);
  assign replay_once = replayed_q[ray_i[BRICK]];
  assign replay_kept = (replay_hit && !replay_once) || stage_kept[BRICK];
  assign clash = later && group_q.clash;
  assign renew = new_valid[BRICK] && old_live[BRICK] && old_target[BRICK] == new_target[BRICK];
  assign release_old[BRICK] = (brick_pass && brick_last_i && old_live[BRICK] && !own && !renew &&
      !replay_kept && !clash && !decide_keep) || replace;
  assign write[BRICK] = brick_pass && new_valid[BRICK] && (!old_live[BRICK] || release_old[BRICK]);
  assign conflict = brick_pass && new_valid[BRICK] && old_live[BRICK] && !own && !renew &&
      !release_old[BRICK];
  assign old_filled = filled_i[old_target[BRICK]];
  assign conflict_wake = conflict && old_filled;

  // A ray that keeps its record is woken, so no parked ray holds a pin. The
  // holder's kept record is left out, because its served lane is pending
  // behind a wait of its own or replays.
  assign replay_keep = brick_pass && brick_last_i && old_live[BRICK] && !own && !renew &&
      !stage_kept[BRICK] && !decide_keep && replay_hit && !replay_once;
  assign keep_wake = replay_keep || (brick_pass && brick_last_i && old_live[BRICK] && !own &&
      !renew && !stage_kept[BRICK] && clash && old_filled);

  always_comb begin
    group_d.valid = brick_pass && brick_first_i && !brick_last_i;
    group_d.ray   = ray_i[BRICK];
    group_d.own   = write[BRICK] || renew || decide_keep;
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

  // A wait of the served lane replaces a brick record of the holder that is
  // not kept, so the MSHR that it waits on counts the holder. The
  // indirection record is replaced at the first pass of every group anyway.
  assign replace = brick_pass && turn_pass_i[BRICK] && new_valid[BRICK] && old_live[BRICK] &&
      !kept[BRICK] && !renew && !served_done_i;

  // At the deciding pass a kept brick record becomes a record of that group,
  // so a lane that hit the same line and replays finds it again in the next
  // group. The indirection record ends at the first pass of the next group.
  assign decide_keep = brick_pass && served_done_i && kept_q[BRICK] && old_live[BRICK];

  // A wait of the holder that meets its own kept record on a filled MSHR
  // makes the ray ready, because no fill will wake it
  assign stage_wake_o[BRICK] = conflict_wake || keep_wake;
  assign stage_wake_o[IND] = ind_meet && filled_i[old_target[IND]];

  // ==========================================================================
  // Records and counts
  // ==========================================================================

  logic [CACHES-1:0][   RAYS-1:0]             held_d;
  logic [CACHES-1:0][   RAYS-1:0][MSHR_W-1:0] target_d;
  logic [ MSHRS-1:0][COUNT_W-1:0]             count_d;
  logic [CACHES-1:0]                          kept_d;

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

    // A kept record is the holder's record written or renewed in a turn
    // pass, and it lapses with the record
    for (int unsigned c = 0; c < CACHES; c++) begin
      kept_d[c] = kept[c] || (write[c] && turn_pass_i[c]);
    end
    if (brick_pass && renew && turn_pass_i[BRICK]) kept_d[BRICK] = 1'b1;
  end

  logic [CACHES-1:0] holder_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q  <= '0;
      count_q <= '0;
      kept_q  <= '0;
    end else begin
      held_q  <= held_d;
      count_q <= count_d;
      kept_q  <= kept_d & holder_held;
    end
  end

  always_ff @(posedge clk_i) begin
    target_q <= target_d;
  end

  for (genvar c = 0; c < CACHES; c++) begin : g_holder_held
    assign holder_held[c] = held_d[c][holder_i];
  end

  // Records kept through a replay group, cleared with the record or by a new
  // wait of the ray
  always_comb begin
    replayed_d = replayed_q;
    if (replay_keep) replayed_d[ray_i[BRICK]] = 1'b1;
    if (brick_pass && (write[BRICK] || renew)) replayed_d[ray_i[BRICK]] = 1'b0;
    replayed_d &= held_d[BRICK];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replayed_q <= '0;
    end else begin
      replayed_q <= replayed_d;
    end
  end

  // ==========================================================================
  // Unused
  // ==========================================================================

  logic unused_records;
  assign unused_records = ^{merge_found};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_merge_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !((merge_i[0] && (merge_target_i[0] & (poison_i | free_i | filled_i)) != '0) ||
        (merge_i[1] && (merge_target_i[1] & (poison_i | free_i | filled_i)) != '0)))
  else $error("chf_bcache_records merge into a poisoned, freeing or filled MSHR");

  a_alloc_not_stopping :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_i != '0 |-> !poison_i[alloc_index_i] && !fill_i[alloc_index_i] &&
          !filled_i[alloc_index_i])
  else $error("chf_bcache_records allocation of a busy MSHR");

  a_fill_not_filled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (fill_i & filled_i) == '0)
  else $error("chf_bcache_records fill of a filled MSHR");

  a_allocated_mask_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_i != '0 |-> count_q[alloc_index_i] == '0)
  else $error("chf_bcache_records allocated MSHR still has waiters");

  a_one_allocation :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(alloc_i[0] && alloc_i[1]))
  else $error("chf_bcache_records two allocations in one cycle");

  a_brick_events_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      brick_drop_bits
  ) && $onehot0(
      brick_fill_bits
  ) && $onehot0(
      ind_fill_bits
  ))
  else $error("chf_bcache_records two brick drops or two fills of one cache in a cycle");

  a_write_not_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(write[BRICK] && drop[new_target[BRICK]]) && !(write[IND] && drop[new_target[IND]]))
  else $error("chf_bcache_records record written for a dropped MSHR");

  // An allocated MSHR takes its kind in the next cycle, so merges are checked
  a_record_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(write[BRICK] && !alloc_i[BRICK] && ind_i[new_target[BRICK]]) &&
      !(write[IND] && !alloc_i[IND] && !ind_i[new_target[IND]]))
  else $error("chf_bcache_records record names an MSHR of the other cache");

  // The second pass of a group reaches the brick allocation stage in the
  // cycle after the first
  a_second_pass_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      group_q.valid |-> brick_pass_i && !brick_first_i && ray_i[BRICK] == group_q.ray)
  else $error("chf_bcache_records second pass of a group did not follow the first");
`endif

  // ==========================================================================
  // Properties
  // ==========================================================================

`ifdef CHF_FORMAL
  `define CHF_RECORDS_PROPERTIES
`elsif SYNTHESIS
`else
  `define CHF_RECORDS_PROPERTIES
`endif

`ifdef CHF_RECORDS_PROPERTIES
  // Each count equals the number of records that name its MSHR
  logic [MSHRS-1:0][COUNT_W-1:0] record_count;

  always_comb begin
    record_count = '0;
    for (int unsigned c = 0; c < CACHES; c++) begin
      for (int unsigned r = 0; r < RAYS; r++) begin
        if (held_q[c][r]) record_count[target_q[c][r]] += COUNT_W'(1);
      end
    end
  end

  f_count_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_count == count_q);

  // A kept record is never ended by a pass group of its holder, so the line
  // that it pins stays until the served lane is decided
  f_kept_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(release_old[IND] && stage_kept[IND]) && !(release_old[BRICK] && stage_kept[BRICK]));

  // A kept record names the MSHR of a record that is held
  f_kept_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(kept_q[IND] && !held_q[IND][holder_i]) && !(kept_q[BRICK] && !held_q[BRICK][holder_i]));

  // A brick record is kept through one replay group, and ends at the last
  // pass of the next group whatever its lanes do
  f_replay_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(brick_pass && brick_last_i && old_live[BRICK] && replay_once && !own && !renew &&
        !stage_kept[BRICK] && !clash && !decide_keep && !release_old[BRICK]));

  // A wait of the served lane leaves the holder with a kept brick record, and
  // the deciding pass turns that record into one of its own group
  logic             served_wait_q;
  logic             decide_keep_q;
  logic [RAY_W-1:0] decide_ray_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      served_wait_q <= 1'b0;
      decide_keep_q <= 1'b0;
      decide_ray_q  <= '0;
    end else begin
      served_wait_q <= brick_pass && turn_pass_i[BRICK] && new_valid[BRICK] && !turn_release_i;
      decide_keep_q <= decide_keep;
      decide_ray_q  <= ray_i[BRICK];
    end
  end

  f_served_wait_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(served_wait_q && !(kept_q[BRICK] && held_q[BRICK][holder_i])));

  f_decided_record_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(decide_keep_q && !(held_q[BRICK][decide_ray_q] && !kept_q[BRICK])));

  c_served_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) served_wait_q);

  c_decide_keep :
  cover property (@(posedge clk_i) disable iff (!rst_ni) decide_keep_q);

  c_replay_once :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      brick_pass && brick_last_i && replay_hit && replay_once && release_old[BRICK]);

  c_kept_through_group :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      look_ind_i && stage_kept[IND] && old_live[IND]);

  c_kept_pin :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      kept_q[BRICK] && filled_i[target_q[BRICK][holder_i]] && brick_pass_i && brick_last_i &&
      turn_pass_i[BRICK]);
  `undef CHF_RECORDS_PROPERTIES
`endif

endmodule
