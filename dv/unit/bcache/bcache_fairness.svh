// ============================================================================
// bcache_fairness.svh : turn fairness cases at the cache ports
// ============================================================================

// ==========================================================================
// Lines of the fairness cases
// ==========================================================================

// Lines far above those of fresh_entry, each opened by an entry of its own
// that a warm-up step reads, so every later lookup of the case hits there
localparam int FAIR_LINE_FIRST = 1 << 16;
localparam int FAIR_LATENCY = 40;
localparam int WRITEBACK_HELD = 32'h7000_0000;

int fair_lines;
int fair_used;
int fair_warm[$];

task automatic fair_reset();
  fair_lines = 0;
  fair_used  = 16;
  fair_warm  = {};
endtask

function automatic int fair_entry(int slot);
  int line;
  if (fair_used == 16) begin
    int warm_slot;
    line = FAIR_LINE_FIRST + fair_lines;
    warm_slot = fresh_slot(fair_lines % SETS);
    entry_slot[16*line] = warm_slot;
    slot_latency[warm_slot] = FAIR_LATENCY;
    fair_warm.push_back(16 * line);
    fair_lines++;
    fair_used = 1;
  end
  line = FAIR_LINE_FIRST + fair_lines - 1;
  entry_slot[16*line+fair_used] = slot;
  slot_latency[slot] = FAIR_LATENCY;
  fair_used++;
  return 16 * line + fair_used - 1;
endfunction

// A held brick on a set of the rotation, with its entry
function automatic int fair_held_entry(int set);
  int slot;
  slot = fresh_slot(set % SETS);
  slot_held[slot] = 1'b1;
  return fair_entry(slot);
endfunction

task automatic warm_lines();
  int start;
  foreach (fair_warm[k]) begin
    admit(k, fair_warm[k], -1, -1, -1, 1'b0);
    settle(2);
  end
  start = cycle;
  while (!quiet() && cycle - start < SETUP_LIMIT) @(negedge clk);
  if (!quiet()) fail("setup: the warm-up steps did not drain");
endtask

// ==========================================================================
// Monitor
// ==========================================================================

bit monitor_on;
bit starved_poll;
bit writeback_hold;
bit reorder_watch;
bit reorder_on;

// Starved rays seen at once. A ray counts once an outcome has come back
// with a pending lane whose brick was never requested and no fill of its
// own in flight, because its lines are resident.
bit seen_starved[RAYS];
int starved_now;
int starved_most;

// Write-backs of decided steps held until the case schedules them
bit writeback_keep[RAYS];
int writeback_at[RAYS];

// Memory reordering: while a turn is held every other burst is delayed
// by REORDER_HOLD cycles, the newest burst that is due goes first, and a
// burst due for REORDER_HOLD cycles goes ahead of the newer ones
localparam int REORDER_HOLD = 500;
int reorder_base[int];
int reorder_shown[int];
int reorder_order[int];
int reorder_due[int];
bit reorder_kept[int];
logic [31:0] reorder_addr[int];
int reorder_next;
int reorder_longest;
int reorder_ahead;
int reorder_current[2];

task automatic monitor_start();
  monitor_on   = 1'b1;
  starved_now  = 0;
  starved_most = 0;
  for (int r = 0; r < RAYS; r++) begin
    seen_starved[r]   = 1'b0;
    writeback_keep[r] = 1'b0;
    writeback_at[r]   = -1;
  end
  reorder_base.delete();
  reorder_shown.delete();
  reorder_order.delete();
  reorder_due.delete();
  reorder_kept.delete();
  reorder_addr.delete();
  reorder_next = 0;
  reorder_longest = 0;
  reorder_ahead = 0;
  reorder_current = '{-1, -1};
  fork
    monitor();
  join_none
endtask

task automatic monitor_stop();
  monitor_on = 1'b0;
  starved_poll = 1'b0;
  writeback_hold = 1'b0;
  reorder_watch = 1'b0;
  reorder_on = 1'b0;
  settle(2);
endtask

task automatic monitor();
  while (monitor_on) begin
    @(negedge clk);
    if (starved_poll) poll_starved();
    if (writeback_hold) hold_writebacks();
    if (reorder_watch) for (int p = 0; p < 2; p++) reorder_port(p);
  end
endtask

task automatic poll_starved();
  starved_now = 0;
  for (int r = 0; r < RAYS; r++) begin
    if (ray_done_at[r] >= 0 || ray_state[r] == RAY_FREE) begin
      seen_starved[r] = 1'b0;
      continue;
    end
    if (ray_state[r] == RAY_PARKED || ray_return[r] >= 0) begin
      bit missed;
      bit filling;
      missed  = 1'b0;
      filling = 1'b0;
      for (int c = 0; c < LANES; c++) begin
        int slot;
        if (!ray_pending[r][c]) continue;
        slot = entry_slot[ray_entry[r][c]];
        if (slot_requested.exists(slot) && slot_requested[slot]) filling = 1'b1;
        else missed = 1'b1;
      end
      if (missed && !filling) seen_starved[r] = 1'b1;
    end
    if (seen_starved[r]) starved_now++;
  end
  if (starved_now > starved_most) starved_most = starved_now;
endtask

task automatic hold_writebacks();
  for (int r = 0; r < RAYS; r++) begin
    if (writeback_keep[r] && ray_state[r] == RAY_FLIGHT && ray_pending[r] == '0 &&
          ray_return[r] >= 0 && ray_return[r] != WRITEBACK_HELD) begin
      ray_return[r] = WRITEBACK_HELD;
    end
  end
endtask

function automatic bit writeback_waiting(int r);
  return ray_state[r] == RAY_FLIGHT && ray_return[r] == WRITEBACK_HELD;
endfunction

task automatic schedule_writeback(int r, int at);
  writeback_keep[r] = 1'b0;
  writeback_at[r]   = at;
  ray_return[r]     = at;
endtask

// The model takes the first ready burst in request order at the next
// edge, so every ready burst but the chosen one is shown as ready one
// cycle late, and this is redone at every falling edge.
task automatic reorder_port(int p);
  int chosen;
  int key;
  bit overdue;

  // New bursts, every other one delayed while a turn is held
  foreach (responses[p][i]) begin
    key = 256 * p + responses[p][i].tag;
    if (!reorder_base.exists(
            key
        ) || reorder_addr[key] != responses[p][i].addr ||
            (responses[p][i].ready != reorder_shown[key] &&
             responses[p][i].ready != reorder_base[key])) begin
      reorder_base[key]  = responses[p][i].ready;
      reorder_shown[key] = responses[p][i].ready;
      reorder_addr[key]  = responses[p][i].addr;
      reorder_order[key] = reorder_next;
      reorder_due[key]   = responses[p][i].ready;
      reorder_kept[key]  = 1'b0;
      if (reorder_on && turn_held && reorder_next % 2 == 0) reorder_due[key] += REORDER_HOLD;
      reorder_next++;
    end
  end

  // Bursts that the case holds are left out of the longest wait
  foreach (responses[p][i]) if (response_held(p, i)) reorder_kept[256*p+responses[p][i].tag] = 1'b1;

  // A burst that the model has started, and the older ready ones it passed
  if (current[p] >= 0 && current[p] != reorder_current[p]) begin
    key = 256 * p + responses[p][current[p]].tag;
    foreach (responses[p][i]) begin
      int other;
      other = 256 * p + responses[p][i].tag;
      if (i == current[p] || response_held(p, i)) continue;
      if (reorder_base[other] <= cycle && reorder_order[other] < reorder_order[key]) begin
        reorder_ahead++;
        break;
      end
    end
    if (!reorder_kept[key] && cycle - reorder_base[key] > reorder_longest) begin
      reorder_longest = cycle - reorder_base[key];
    end
  end
  reorder_current[p] = current[p];
  if (!reorder_on) return;

  // The oldest burst kept past the limit, otherwise the newest that is due
  chosen  = -1;
  overdue = 1'b0;
  foreach (responses[p][i]) begin
    int best;
    key = 256 * p + responses[p][i].tag;
    if (i == current[p] || reorder_due[key] > cycle + 1 || response_held(p, i)) continue;
    best = chosen < 0 ? -1 : reorder_order[256*p+responses[p][chosen].tag];
    if (cycle + 1 - reorder_due[key] >= REORDER_HOLD) begin
      if (!overdue || reorder_order[key] < best) chosen = i;
      overdue = 1'b1;
    end else if (!overdue && (chosen < 0 || reorder_order[key] > best)) begin
      chosen = i;
    end
  end
  foreach (responses[p][i]) begin
    key = 256 * p + responses[p][i].tag;
    if (i == current[p]) continue;
    if (i == chosen) responses[p][i].ready = reorder_base[key];
    else if (reorder_base[key] <= cycle + 1) responses[p][i].ready = cycle + 2;
    reorder_shown[key] = responses[p][i].ready;
  end
endtask

// ==========================================================================
// Case 11 (O6): every ray slot starved at once
// ==========================================================================

// Fillers take the whole MSHR file with held fills, then every other slot
// misses and finds it full. Each filler's fill returns in turn, its lane 0
// hits and its lane 1 finds the file full, while every MSHR that frees is
// allocated again for a held fill. Every slot, the reserved ones included,
// is then starved, and the held fills return.
task automatic every_slot_case();
  localparam int FILLERS_ALL = MSHRS;
  int e_lane0[RAYS];
  int e_lane1[FILLERS_ALL];
  int start;

  fair_reset();
  for (int r = 0; r < RAYS; r++) e_lane0[r] = fair_held_entry(r);
  for (int f = 0; f < FILLERS_ALL; f++) e_lane1[f] = fair_held_entry(f + 7);
  monitor_start();
  warm_lines();
  brick_requests = 0;

  for (int f = 0; f < FILLERS_ALL; f++) begin
    admit(f, e_lane0[f], e_lane1[f]);
    ray_return[f] = -1;
    settle(3);
  end
  wait_requests(FILLERS_ALL, "the fillers");
  starved_poll = 1'b1;
  for (int r = FILLERS_ALL; r < RAYS; r++) begin
    admit(r, e_lane0[r]);
    ray_return[r] = -1;
  end
  settle(RAYS + 600);
  for (int r = FILLERS_ALL; r < RAYS; r++) mark_starved(r);
  if (brick_requests != FILLERS_ALL) begin
    fail($sformatf(
         "setup: %0d brick fills with the file full, expected %0d", brick_requests, FILLERS_ALL));
  end

  // Fillers one at a time, each MSHR taken again by a held fill
  for (int f = 0; f < FILLERS_ALL; f++) begin
    slot_held[entry_slot[e_lane0[f]]] = 1'b0;
    settle(400);
    mark_starved(f);
  end
  $display("%s: %0d of %0d slots starved at once by cycle %0d, turn held by slot %0d", label(),
           starved_most, RAYS, cycle, turn_held ? turn_holder : -1);
  if (starved_most < RAYS) begin
    fail($sformatf("not covered: %0d of %0d slots starved at once", starved_most, RAYS));
  end

  // Every held fill returns
  starved_poll = 1'b0;
  foreach (slot_held[slot]) slot_held[slot] = 1'b0;
  start = cycle;
  finish_case(0, RAYS);
  monitor_stop();
  $display("%s: %0d turns over %0d slots in %0d cycles", label(), turns, RAYS, cycle - start);
endtask

// ==========================================================================
// Case 12 (F4): bursts reordered across IDs during a turn
// ==========================================================================

// The steps of turn_full_file run twice on a fresh cache, first with the
// bench memory, which returns the oldest ready burst first, and then
// with the reordering above. T and W are checked in the first run only,
// because with reordering the bound depends on how long the memory holds
// a burst back.
task automatic reorder_case();
  int in_order_turn;

  monitor_start();
  reorder_watch = 1'b1;
  full_file_case(1'b0);
  monitor_stop();
  in_order_turn = longest_turn;
  $display("%s: in order, %0d turns, longest %0d cycles against T = %0d", label(), turns,
           in_order_turn, turn_bound);
  $display("%s: %0d bursts went ahead of an older one, a burst waited up to %0d cycles", label(),
           reorder_ahead, reorder_longest);

  // Reordered run, unbounded
  reset_unit();
  build_pool();
  turns = 0;
  longest_turn = 0;
  turn_bound = 64'h7fff_ffff;
  wait_bound = 64'h7fff_ffff;
  monitor_start();
  reorder_watch = 1'b1;
  reorder_on = 1'b1;
  full_file_case(1'b0);
  monitor_stop();
  $display("%s: reordered, %0d turns, longest %0d cycles (T not checked)", label(), turns,
           longest_turn);
  $display("%s: %0d bursts went ahead of an older one, a burst waited up to %0d cycles", label(),
           reorder_ahead, reorder_longest);
  $display("%s: the reordering adds %0d cycles to the longest turn", label(),
           longest_turn - in_order_turn);
  if (reorder_ahead == 0) fail("not covered: no burst went ahead of an older one");
endtask

// ==========================================================================
// Case 13 (F5): turn picks dropped at a step end
// ==========================================================================

// Fillers take the file with held fills, and the holder and the chain
// rays behind it in slot order find it full. Their fills then return and
// their write-backs are held. The holder's write-back shows the cycle in
// which a pick lands. In each later hand-over the next slots' write-backs
// fall one a cycle from that landing cycle, so each of their picks is
// dropped, and the turn must land on the first slot whose step goes on.
localparam int CHAIN_RAYS = 12;
localparam int HANDOVERS = 4;
localparam int CHAIN_LENGTH[HANDOVERS] = '{0, 2, 3, 3};

task automatic dropped_pick_case();
  localparam int HOLDER_SLOT = MSHRS;
  localparam int LAST_SLOT = MSHRS + CHAIN_RAYS;
  chf_turn_bound_pkg::turn_terms_t terms;
  int e_lane[LAST_SLOT+1];
  int start;
  int holder;
  int landing;
  int dropped_total;
  int most_dropped;

  terms = chf_turn_bound_pkg::turn_terms(RAYS, STEP_LOOP, BRICK_LATENCY_MAX);
  fair_reset();
  for (int r = 0; r <= LAST_SLOT; r++) e_lane[r] = fair_held_entry(r);
  for (int r = HOLDER_SLOT; r <= LAST_SLOT; r++) slot_held[entry_slot[e_lane[r]]] = 1'b0;
  monitor_start();
  warm_lines();
  brick_requests = 0;

  // File full, then the holder and the chain starve on it
  for (int f = 0; f < MSHRS; f++) begin
    admit(f, e_lane[f], -1, -1, -1, 1'b0);
    settle(3);
  end
  wait_requests(MSHRS, "the fillers");
  writeback_hold = 1'b1;
  for (int r = HOLDER_SLOT; r <= LAST_SLOT; r++) writeback_keep[r] = 1'b1;
  admit(HOLDER_SLOT, e_lane[HOLDER_SLOT]);
  settle(300);
  if (!(turn_held && turn_holder == HOLDER_SLOT)) begin
    fail($sformatf("setup: slot %0d did not take the turn", HOLDER_SLOT));
  end
  for (int r = HOLDER_SLOT + 1; r <= LAST_SLOT; r++) begin
    admit(r, e_lane[r]);
    settle(3);
  end
  settle(300);
  for (int r = HOLDER_SLOT; r <= LAST_SLOT; r++) mark_starved(r);

  // Every step decided, with its write-back held
  for (int f = 0; f < MSHRS; f++) begin
    return_fill(f);
    settle(150);
  end
  start = cycle;
  while (cycle - start < CASE_LIMIT) begin
    bit all_kept;
    all_kept = 1'b1;
    for (int r = HOLDER_SLOT; r <= LAST_SLOT; r++) if (!writeback_waiting(r)) all_kept = 1'b0;
    if (all_kept) break;
    @(negedge clk);
  end
  for (int r = HOLDER_SLOT; r <= LAST_SLOT; r++) begin
    if (!writeback_waiting(r)) fail($sformatf("setup: ray %0d did not decide its step", r));
  end
  if (!(turn_held && turn_holder == HOLDER_SLOT)) begin
    fail($sformatf("setup: slot %0d lost the turn before its write-back", HOLDER_SLOT));
  end

  // Hand-overs, the first without a drop to find the landing cycle
  holder = HOLDER_SLOT;
  landing = -1;
  dropped_total = 0;
  most_dropped = 0;
  for (int h = 0; h < HANDOVERS && holder < LAST_SLOT; h++) begin
    int ended;
    int started;
    int at;
    int next;
    int skipped;

    at = cycle + 20;
    schedule_writeback(holder, at);
    for (int k = 1; k <= CHAIN_LENGTH[h] && holder + k < LAST_SLOT; k++) begin
      schedule_writeback(holder + k, at + landing - 1 + (k - 1));
    end

    // Turn end, then the landing and its holder
    ended = -1;
    start = cycle;
    while (cycle - start < SETUP_LIMIT) begin
      @(negedge clk);
      if (ended < 0 && stat.turn_end) ended = cycle + 1;
      if (ended >= 0 && turn_held && !turn_landing && turn_holder >= 0 && turn_started >= ended)
        break;
    end
    if (!(ended >= 0 && turn_held && turn_started >= ended)) begin
      fail($sformatf("hand-over %0d from slot %0d did not land", h, holder));
      break;
    end
    started = turn_started;
    next = turn_holder;
    if (h == 0) begin
      landing = started - at;
      if (landing < 2) begin
        fail($sformatf("the turn landed %0d cycles after the holder's write-back", landing));
        break;
      end
    end
    skipped = 0;
    for (int r = holder + 1; r < next && r <= LAST_SLOT; r++) begin
      skipped++;
      if (writeback_at[r] < 0 || writeback_at[r] + 1 > started) begin
        fail($sformatf("the turn passed slot %0d while its step was pending", r));
      end
    end
    $display("%s: hand-over %0d from slot %0d to %0d, end at %0d, landing at %0d, %0d passed",
             label(), h, holder, next, ended, started, skipped);

    if (writeback_at[next] >= 0 && writeback_at[next] + 1 <= started) begin
      fail($sformatf(
           "the turn landed on slot %0d at cycle %0d, and its step ended at its write-back in cycle %0d",
           next,
           started,
           writeback_at[next] + 1
           ));
    end
    if (next <= holder || next > LAST_SLOT) begin
      fail($sformatf("the turn went from slot %0d to slot %0d past a starved slot", holder, next));
    end
    if (started - ended > 2 + skipped) begin
      fail($sformatf(
           "the hand-over from slot %0d took %0d cycles with %0d slots dropped, expected at most %0d",
           holder,
           started - ended,
           skipped,
           2 + skipped
           ));
    end
    if (started - ended > terms.hand_over) begin
      fail($sformatf(
           "the hand-over took %0d cycles against H = %0d", started - ended, terms.hand_over));
    end
    dropped_total += skipped;
    if (skipped > most_dropped) most_dropped = skipped;
    holder = next;
  end
  $display("%s: %0d picks passed over, at most %0d in one hand-over, H = %0d", label(),
           dropped_total, most_dropped, terms.hand_over);
  if (most_dropped < 2) fail("not covered: no hand-over dropped two picks in a row");

  // Remaining write-backs, one a cycle
  writeback_hold = 1'b0;
  for (int r = HOLDER_SLOT; r <= LAST_SLOT; r++) begin
    if (writeback_waiting(r)) schedule_writeback(r, cycle + 20 + (r - HOLDER_SLOT));
  end
  finish_case(0, LAST_SLOT + 1);
  monitor_stop();
endtask
