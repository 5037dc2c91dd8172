// ============================================================================
// bcache_progress.sv : priority turn cases at the cache ports
// ============================================================================

module bcache_progress
  import chf_pkg::*;
#(
    parameter chf_cfg_t CFG = CHF_CFG
) (
    output bit done_o,
    output int errors_o
);

  // ==========================================================================
  // Cases
  // ==========================================================================

  // 0 (C4): the first starved ray meets a full MSHR file against a reserved
  //    ray that its hold blocks
  // 1 (G1): ways given back wake the first starved ray again and again while
  //    MSHRs free in pairs during its flight
  // 2 (G2): its indirection line is evicted while it waits for a way, then a
  //    second round where its other lane waits on a held line
  // 3 (O1): it waits on a full file and on a held indirection line, and
  //    MSHRs free before and after its group passes the brick stage
  // 4 (O2): its indirection line is evicted again and again while the file
  //    stays full
  // 5 (O3): it is finished by an error line while its result is held, and
  //    the next starved ray must take the way
  // 6 (O7): its group allocates for a line of another set ahead of its lane
  //    of the held set
  // 7: random steps on bricks that overfill four sets
  // 8: it merged on another ray's held fill before its turn, and its
  //    served lane then allocates in the turn
  // 9 (D5): it blocks on the held set before its turn lands, another ray
  //    takes a way given back there, and its first group of the turn blocks
  //    and holds the set
  // 10 (R3): its lanes 0 and 2 are on one brick, lane 0 is decided by a hit
  //    and lane 2 replays for a third sub-bank entry
  // 11 (V6): indirection fills of other rays meet its served lane's
  //    indirection lookup on every pass of its turn
  // 12 (V1): every MSHR that frees is reserved for a waiter when its served
  //    lane misses
  // 13 (R2): it waits on a full file with its request set and is finished
  //    by an error line, and the next MSHR freed must reach a waiter
  // 14 (O6): every ray slot starved at once
  // 15 (F4): the memory returns bursts out of request order during a turn
  // 16 (F5): turn picks dropped at a step end over several hand-overs
  localparam int CASE_C4 = 0;
  localparam int CASE_G1 = 1;
  localparam int CASE_G2 = 2;
  localparam int CASE_O1 = 3;
  localparam int CASE_O2 = 4;
  localparam int CASE_O3 = 5;
  localparam int CASE_O7 = 6;
  localparam int CASE_OVERFILL = 7;
  localparam int CASE_R1 = 8;
  localparam int CASE_D5 = 9;
  localparam int CASE_R3 = 10;
  localparam int CASE_V6 = 11;
  localparam int CASE_V1 = 12;
  localparam int CASE_R2 = 13;
  localparam int CASE_O6 = 14;
  localparam int CASE_F4 = 15;
  localparam int CASE_F5 = 16;
  localparam int CASES = 17;

  int case_now;

  localparam int RAYS = int'(ray_slots(CFG));
  localparam int MSHRS = CFG.mshrs;
  localparam int WAYS = CFG.cache_ways;
  localparam int SETS = CFG.cache_sets;
  localparam int IND_SETS = CFG.ind_sets;
  localparam int IND_WAYS = CFG.ind_ways;

  // Priority turn bounds
  localparam int STEP_LOOP = chf_turn_bound_pkg::step_loop(CFG.smooth_blend);

  // A case that has not finished by then has hung, because every fill it
  // holds has returned long before
  localparam int CASE_LIMIT = 60000;
  localparam int SETUP_LIMIT = 4000;

  // Ray loop outside the cache, which the top level makes about 96 cycles
  localparam int RETURN_DELAY = 96;
  localparam int FREE_DELAY = 10;
  localparam int HELD_FREE_DELAY = 5000;
  localparam int IND_LATENCY = 30;
  localparam int BRICK_LATENCY_MIN = 150;
  localparam int BRICK_LATENCY_MAX = 400;
  localparam int OVERFILL_LATENCY_MIN = 40;
  localparam int OVERFILL_LATENCY_MAX = 120;

  // Sets of the case: the held brick set, a set whose lines the cases
  // evict, and the indirection set of the first starved ray's line
  localparam int HELD_SET = 5;
  localparam int EVICT_SET = 9;
  localparam int FIRST_IND_SET = 7;

  // Background rays keep the MSHR file full with slow fills on other sets
  localparam int BACKGROUND = 20;
  localparam int POOL_ENTRIES = 480;

  // Overfill phase: three lines for every way of four sets, and most lanes
  // on them
  localparam int OVERFILL_SETS = 4;
  localparam int OVERFILL_LINES = 3 * WAYS;
  localparam int OVERFILL_RAYS = RAYS < 128 ? RAYS : 128;
  localparam int OVERFILL_CYCLES = WAYS <= 2 ? 1150000 : 640000;
  localparam int OVERFILL_SHARE = 80;
  localparam int OVERFILL_MIN_TURNS = WAYS <= 2 ? 2000 : 20;

  // Trials of case 3, one issue offset of the first starved ray each
  localparam int O1_TRIALS = 10;

  localparam logic [31:0] TABLE_BASE = 32'h0010_0000;
  localparam logic [31:0] ATLAS_BASE = 32'h0400_0000;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                           clk;
  logic                           rst_n;
  logic                           grid_valid;
  grid_pass_t                     grid;
  logic                           sample_valid;
  sample_pass_t                   sample;
  cache_params_t [MAX_EPOCHS-1:0] params;
  inst_t                          token_index;
  logic                           token_done_valid;
  token_done_t                    token_done;
  logic                           wake_valid;
  logic          [      RAYS-1:0] wake_mask;
  logic                           slot_free_valid;
  slot_t                          slot_free;
  logic                           writeback_valid;
  writeback_t                     writeback;
  logic          [           1:0] rd_req_valid;
  logic          [           1:0] rd_req_ready;
  mem_rd_req_t   [           1:0] rd_req;
  logic          [           1:0] rd_beat_valid;
  logic          [           1:0] rd_beat_ready;
  mem_rd_beat_t  [           1:0] rd_beat;
  bcache_stat_t                   stat;
  logic                           idle;

  chf_bcache #(
      .CFG(CFG)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .grid_valid_i      (grid_valid),
      .grid_i            (grid),
      .sample_valid_o    (sample_valid),
      .sample_o          (sample),
      .params_i          (params),
      .atlas_base_i      (ATLAS_BASE),
      .token_index_o     (token_index),
      .token_inval_i     ('0),
      .token_done_valid_o(token_done_valid),
      .token_done_o      (token_done),
      .wake_valid_o      (wake_valid),
      .wake_mask_o       (wake_mask),
      .slot_free_valid_i (slot_free_valid),
      .slot_free_i       (slot_free),
      .writeback_valid_i (writeback_valid),
      .writeback_i       (writeback),
      .rd_req_valid_o    (rd_req_valid),
      .rd_req_ready_i    (rd_req_ready),
      .rd_req_o          (rd_req),
      .rd_beat_valid_i   (rd_beat_valid),
      .rd_beat_ready_o   (rd_beat_ready),
      .rd_beat_i         (rd_beat),
      .stat_o            (stat),
      .idle_o            (idle)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // Scene
  // ==========================================================================

  int errors;
  int cycle;
  bit trace;

  // T for one turn and W for the wait of a starved ray, from the terms of
  // the forward-progress bound at the case's longest fill latency. A ray's
  // wait is counted from its step's first issue, or from the return of a
  // fill that the case holds for it, which is no later than its first
  // starved cycle.
  longint turn_bound;
  longint wait_bound;

  task automatic set_bounds(int latency);
    chf_turn_bound_pkg::turn_terms_t terms;
    terms = chf_turn_bound_pkg::turn_terms(RAYS, STEP_LOOP, latency);
    turn_bound = terms.turn;
    wait_bound = terms.wait_cycles;
  endtask

  int entry_slot    [int];
  bit slot_held     [int];
  bit slot_error    [int];
  int slot_ray      [int];
  int slot_latency  [int];
  bit slot_requested[int];
  bit line_held     [int];
  int next_slot     [    SETS];
  int next_line     [IND_SETS];
  int line_used     [int];
  bit line_fetched  [int];

  function automatic string label();
    string names[CASES] = '{
        "turn_full_file",
        "turn_in_flight",
        "turn_ind_evict",
        "turn_one_reservation",
        "turn_ind_thrash",
        "turn_error_line",
        "turn_two_lanes",
        "turn_overfill",
        "turn_prior_record",
        "turn_hold_start",
        "turn_same_line",
        "turn_ind_write",
        "turn_all_reserved",
        "turn_error_request",
        "turn_every_slot",
        "turn_reorder",
        "turn_dropped_pick"
    };
    return names[case_now];
  endfunction

  task automatic fail(string message);
    errors++;
    $display("ERROR at cycle %0d (%s): %s", cycle, label(), message);
  endtask

  function automatic int fresh_slot(int set);
    next_slot[set]++;
    return set + SETS * next_slot[set];
  endfunction

  // A new entry on a line of the given indirection set, sixteen to a line
  // unless the case asks for a line of its own
  function automatic int fresh_entry(int ind_set, int slot, bit own_line = 1'b0);
    int line;
    line = ind_set + IND_SETS * next_line[ind_set];
    if (!line_used.exists(line)) line_used[line] = 0;

    // A line already read keeps its content, so new entries go to a new one
    if ((own_line && line_used[line] != 0) || line_fetched.exists(line)) begin
      next_line[ind_set]++;
      line = ind_set + IND_SETS * next_line[ind_set];
      line_used[line] = 0;
    end
    entry_slot[16*line+line_used[line]] = slot;
    line_used[line]++;
    if (own_line || line_used[line] == 16) next_line[ind_set]++;
    return 16 * line + line_used[line] - 1;
  endfunction

  function automatic logic [7:0] brick_byte(int slot);
    return 8'(slot * 37 + 11);
  endfunction

  function automatic logic [DATA_W-1:0] line_image(logic [31:0] address);
    logic [DATA_W-1:0] line;
    line = '0;
    for (int e = 0; e < 16; e++) begin
      int index;
      index = int'(({address[31:5], 5'd0} - TABLE_BASE) >> 1) + e;
      if (entry_slot.exists(index)) line[16*e+:16] = {1'b1, 15'(entry_slot[index])};
    end
    return line;
  endfunction

  function automatic int entry_line(int entry);
    return entry / 16;
  endfunction

  // ==========================================================================
  // Memory model
  // ==========================================================================

  typedef struct {
    int          tag;
    int          ready;
    int          beats;
    int          next;
    int          key;
    logic [31:0] addr;
  } response_t;

  response_t responses      [   2] [$];
  int        current        [   2];
  int        brick_requests;
  int        line_requests;
  int        set_requests   [SETS];

  // Way grants in the watched set: the ray that must take the next way
  // given back there, and the allocations seen since
  int        watch_set;
  int        watch_ray;
  bit        watch_active;
  int        watch_grants;
  int        watch_from;

  // Reads of the priority ray's indirection line during its turn, which
  // its kept record pins after the first
  int        watch_line;
  int        line_refills;

  // Reads of the served lane's brick, which its kept record pins after the
  // first
  int        watch_slot;
  int        slot_refills;

  task automatic accept_request(int port, mem_rd_req_t request);
    response_t response;
    response.tag  = int'(request.tag);
    response.next = 0;
    response.addr = request.addr;
    if (port == 0) begin
      int slot;
      int set;
      slot = int'((request.addr - ATLAS_BASE) >> 9);
      set = slot % SETS;
      response.beats = BRICK_BEATS;
      response.key = slot;
      if (slot_latency.exists(slot)) response.ready = cycle + slot_latency[slot];
      else if (case_now == CASE_OVERFILL)
        response.ready = cycle + $urandom_range(OVERFILL_LATENCY_MIN, OVERFILL_LATENCY_MAX);
      else response.ready = cycle + $urandom_range(BRICK_LATENCY_MIN, BRICK_LATENCY_MAX);
      brick_requests++;
      set_requests[set]++;
      if (slot == watch_slot) slot_refills++;
      slot_requested[slot] = 1'b1;
      check_served(slot);
      if (trace && set == HELD_SET) begin
        $display("%s: cycle %0d brick read of slot %0d for ray %0d, turn %0d", label(), cycle,
                 slot, slot_ray.exists(slot) ? slot_ray[slot] : -1, turn_holder);
      end
      if (watch_active && set == watch_set) begin
        int taker;
        taker = slot_ray.exists(slot) ? slot_ray[slot] : -1;
        watch_grants++;
        if (taker != watch_ray) begin
          fail($sformatf(
               "a way of held set %0d went to ray %0d (slot %0d) ahead of the priority ray %0d",
               set,
               taker,
               slot,
               watch_ray
               ));
        end else begin
          $display("%s: priority ray %0d took a way of set %0d at cycle %0d, %0d cycles later",
                   label(), watch_ray, set, cycle, cycle - watch_from);
        end
        watch_active = 1'b0;
      end
    end else begin
      response.beats = 1;
      response.key = int'((request.addr - TABLE_BASE) >> 5);
      response.ready = cycle + IND_LATENCY;
      line_fetched[response.key] = 1'b1;
      if (response.key == watch_line && turn_held && turn_holder == watch_ray) line_refills++;
      line_requests++;
    end
    responses[port].push_back(response);
  endtask

  function automatic bit response_held(int port, int index);
    if (port == 0)
      return slot_held.exists(responses[0][index].key) && slot_held[responses[0][index].key];
    return line_held.exists(responses[1][index].key) && line_held[responses[1][index].key];
  endfunction

  // ==========================================================================
  // Ray model
  // ==========================================================================

  typedef enum int {
    RAY_FREE,
    RAY_READY,
    RAY_FLIGHT,
    RAY_PARKED,
    RAY_DONE
  } ray_state_e;

  typedef enum int {
    ROLE_SCRIPT,
    ROLE_BACKGROUND
  } role_e;

  ray_state_e             ray_state      [RAYS];
  role_e                  ray_role       [RAYS];
  bit                     ray_flag       [RAYS];
  bit                     ray_park       [RAYS];
  bit                     ray_error      [RAYS];
  bit                     ray_gate       [RAYS];
  bit                     ray_watched    [RAYS];
  bit                     ray_admitted   [RAYS];
  bit                     ray_first      [RAYS];
  int                     ray_ready_at   [RAYS];
  int                     ray_return     [RAYS];
  int                     ray_free_at    [RAYS];
  int                     ray_free_delay [RAYS];
  int                     ray_error_delay[RAYS];
  int                     ray_wake_delay [RAYS];
  int                     ray_steps      [RAYS];
  int                     ray_done_at    [RAYS];
  int                     ray_wait_from  [RAYS];
  int                     ray_issued_at  [RAYS];
  int                     ray_entry      [RAYS] [LANES];
  int                     ray_cell_z     [RAYS] [LANES];
  logic       [LANES-1:0] ray_pending    [RAYS];
  int                     issued_cand    [RAYS] [LANES];
  int                     pointer;
  int                     longest_wait;
  int                     longest_ray;
  bit                     background_on;
  bit                     ind_evict;
  int                     pool           [   $];

  task automatic clear_rays();
    for (int r = 0; r < RAYS; r++) begin
      ray_state[r] = RAY_FREE;
      ray_role[r] = ROLE_SCRIPT;
      ray_flag[r] = 1'b0;
      ray_park[r] = 1'b0;
      ray_error[r] = 1'b0;
      ray_gate[r] = 1'b0;
      ray_watched[r] = 1'b0;
      ray_admitted[r] = 1'b0;
      ray_first[r] = 1'b0;
      ray_ready_at[r] = 0;
      ray_return[r] = -1;
      ray_free_at[r] = 0;
      ray_free_delay[r] = FREE_DELAY;
      ray_error_delay[r] = RETURN_DELAY;
      ray_wake_delay[r] = 0;
      ray_steps[r] = 0;
      ray_done_at[r] = -1;
      ray_wait_from[r] = 0;
      ray_issued_at[r] = -1;
      ray_pending[r] = '0;
      for (int l = 0; l < LANES; l++) begin
        ray_entry[r][l]   = -1;
        ray_cell_z[r][l]  = 0;
        issued_cand[r][l] = -1;
      end
    end
  endtask

  // One step of up to four candidates, each an entry index or -1
  task automatic admit(int r, int e0, int e1 = -1, int e2 = -1, int e3 = -1, bit watched = 1'b1);
    int entries[LANES];
    entries = '{e0, e1, e2, e3};
    ray_state[r] = RAY_READY;
    ray_steps[r] = 1;
    ray_flag[r] = 1'b0;
    ray_error[r] = 1'b0;
    ray_done_at[r] = -1;
    ray_ready_at[r] = cycle;
    ray_wait_from[r] = cycle;
    ray_watched[r] = watched;
    ray_admitted[r] = 1'b1;
    ray_first[r] = 1'b1;
    ray_pending[r] = '0;
    for (int l = 0; l < LANES; l++) begin
      ray_entry[r][l] = entries[l];
      if (entries[l] >= 0) begin
        ray_pending[r][l] = 1'b1;
        slot_ray[entry_slot[entries[l]]] = r;
      end
    end
  endtask

  // A background step: one candidate on a slow brick outside the held
  // set, and in the indirection-evicting cases on a new line of the
  // first starved ray's indirection set
  task automatic background_step(int r);
    int entry;
    if (case_now == CASE_OVERFILL) begin
      overfill_step(r);
      return;
    end
    if (ind_evict) begin
      int set;
      do set = $urandom_range(0, SETS - 1); while (set == HELD_SET);
      entry = fresh_entry(FIRST_IND_SET, fresh_slot(set), 1'b1);
    end else begin
      entry = pool[$urandom_range(0, pool.size()-1)];
    end
    for (int l = 0; l < LANES; l++) ray_entry[r][l] = -1;
    ray_entry[r][0] = entry;
    ray_pending[r] = 4'b0001;
    ray_first[r] = 1'b1;
    ray_wait_from[r] = cycle;
  endtask

  // Overfill steps: one to four candidates, most on the overfilled sets
  int overfill_entries[   $];
  bit overfill_set    [SETS];
  bit ray_starved     [RAYS];
  int starved_passes;
  int starved_steps;
  int overfill_steps;

  task automatic overfill_step(int r);
    int count;
    count = $urandom_range(1, LANES);
    for (int l = 0; l < LANES; l++) begin
      if (l < count) begin
        ray_entry[r][l] = $urandom_range(0, 99) < OVERFILL_SHARE ? overfill_entries[
            $urandom_range(0, overfill_entries.size()-1)] : pool[$urandom_range(0, pool.size()-1)];
      end else begin
        ray_entry[r][l] = -1;
      end
    end
    ray_pending[r] = 4'((1 << count) - 1);
    ray_first[r] = 1'b1;
    ray_starved[r] = 1'b0;
    ray_wait_from[r] = cycle;
  endtask

  task automatic build_overfill();
    overfill_entries = {};
    for (int s = 0; s < SETS; s++) overfill_set[s] = 1'b0;
    for (int k = 0; k < OVERFILL_SETS; k++) begin
      int set;
      set = 2 + 4 * k;
      overfill_set[set] = 1'b1;
      for (int n = 0; n < OVERFILL_LINES; n++) begin
        overfill_entries.push_back(fresh_entry(4 + k, fresh_slot(set)));
      end
    end
  endtask

  // A parked pass with a pending lane on an overfilled set whose slot has
  // no fill in flight waits for a way or for an MSHR
  function automatic bit starved_pass(int r);
    for (int c = 0; c < LANES; c++) begin
      if (ray_pending[r][c]) begin
        int slot;
        bit filling;
        slot = entry_slot[ray_entry[r][c]];
        filling = 1'b0;
        foreach (responses[0][i]) if (responses[0][i].key == slot) filling = 1'b1;
        if (overfill_set[slot%SETS] && !filling) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic start_background(int first, int count);
    for (int r = first; r < first + count; r++) begin
      ray_role[r] = ROLE_BACKGROUND;
      ray_state[r] = RAY_READY;
      ray_ready_at[r] = cycle + $urandom_range(0, 200);
      ray_steps[r] = 1000000;
      ray_watched[r] = 1'b1;
      ray_done_at[r] = -1;
      ray_admitted[r] = 1'b1;
      background_step(r);
    end
  endtask

  // Entries on slots of every set but the held one, on indirection lines
  // of their own sets, so they stay cached
  task automatic build_pool();
    pool = {};
    for (int i = 0; i < POOL_ENTRIES; i++) begin
      int set;
      int ind_set;
      do set = $urandom_range(0, SETS - 1); while (set == HELD_SET);
      ind_set = 8 + i % 8;
      pool.push_back(fresh_entry(ind_set, fresh_slot(set)));
    end
    plan_entries();
  endtask

  function automatic grid_pass_t build_pass(int r);
    grid_pass_t pass;
    int         lane;
    pass = '0;
    pass.side.kind = ray_first[r] ? PASS_STEP : PASS_REPLAY;
    pass.side.slot = slot_t'(r);
    pass.side.group_first = 1'b1;
    pass.side.group_last = 1'b1;
    pass.side.group_mask = 8'(ray_pending[r]);
    pass.floor = FIX_MAX;
    pass.floor_second = FIX_MAX;
    lane = 0;
    for (int c = 0; c < LANES; c++) begin
      if (ray_pending[r][c]) begin
        pass.lane[lane].valid = 1'b1;
        pass.lane[lane].cand = cand_t'(c);
        pass.lane[lane].ind_index = IND_INDEX_W'(ray_entry[r][c]);
        pass.lane[lane].margin = fix_t'(32'h0001_0000);
        pass.lane[lane].dist_scale = dscale_t'(16'h1000);
        pass.lane[lane].cell_z = 3'(ray_cell_z[r][c]);
        lane++;
      end
    end
    return pass;
  endfunction

  function automatic bit all_done(int first, int count);
    for (int r = first; r < first + count; r++) begin
      if (ray_admitted[r] && ray_done_at[r] < 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit quiet();
    for (int r = 0; r < RAYS; r++) begin
      if (ray_state[r] != RAY_FREE) return 1'b0;
    end
    return responses[0].size() == 0 && responses[1].size() == 0;
  endfunction

  // ==========================================================================
  // Turn probe
  // ==========================================================================

  // The turn held, the cycle by which its end is due after the holder's
  // write-back or slot free, and the holder's served candidate at its last
  // issue
  bit turn_held;
  bit turn_landing;
  int turn_holder;
  int turn_started;
  int turn_due;
  int turns;
  int longest_turn;
  int ray_closed_at[RAYS];
  int ray_served   [RAYS];
  bit known_starved[RAYS];
  bit turn_seen    [RAYS] [RAYS];

  localparam int TURN_END_DELAY = 4;
  localparam int TURN_GRACE = 10;

  // A ray that the case has made starved, which no slot may pass twice
  task automatic mark_starved(int r);
    known_starved[r] = 1'b1;
    for (int k = 0; k < RAYS; k++) turn_seen[r][k] = 1'b0;
  endtask

  task automatic check_turn();
    if (stat.turn_end) begin
      if (!turn_held) begin
        fail("a turn ends while no slot holds one");
      end else begin
        if (turn_holder >= 0 && cycle - ray_closed_at[turn_holder] > TURN_END_DELAY) begin
          fail($sformatf(
               "the turn of slot %0d ends without its write-back or slot free", turn_holder));
        end
        if (cycle - turn_started > longest_turn) longest_turn = cycle - turn_started;
      end
      turn_held = 1'b0;
      turn_landing = 1'b0;
      turn_due = -1;
    end
    if (turn_held && !turn_landing && int'(stat.turn_slot) != turn_holder) begin
      fail($sformatf("turn slot moves from %0d to %0d", turn_holder, stat.turn_slot));
      turn_holder = int'(stat.turn_slot);
    end
    if (turn_held && turn_due >= 0 && cycle > turn_due) begin
      fail($sformatf("the turn of slot %0d outlasts its write-back or slot free", turn_holder));
      turn_due = -1;
    end
    if (turn_held && cycle - turn_started == turn_bound + 1) begin
      fail($sformatf("the turn of slot %0d lasts more than T = %0d cycles", turn_holder, turn_bound
           ));
    end

    // The unit shows the new holder's slot from the cycle after the landing
    if (turn_landing) begin
      int slot;
      turn_landing = 1'b0;
      slot = int'(stat.turn_slot);
      if (slot >= RAYS) fail($sformatf("turn slot %0d out of range", slot));
      else begin
        for (int r = 0; r < RAYS; r++) begin
          if (!known_starved[r]) continue;
          if (r == slot) begin
            known_starved[r] = 1'b0;
          end else if (turn_seen[r][slot]) begin
            fail($sformatf("slot %0d takes the turn twice while ray %0d stays starved", slot, r));
          end else begin
            turn_seen[r][slot] = 1'b1;
          end
        end
        turn_holder = slot;
        ray_served[slot] = -1;
      end
    end
    if (stat.turn_start) begin
      if (turn_held) fail($sformatf("a turn lands while slot %0d holds one", turn_holder));
      turns++;
      turn_held    = 1'b1;
      turn_landing = 1'b1;
      turn_holder  = -1;
      turn_started = cycle;
      turn_due     = -1;
    end
  endtask

  // Passes of the same-line case's ray in which lane 0 hit and lane 2 of the
  // same brick replayed
  int same_line_ray;
  int same_line_replays;

  // The holder's served lane is still pending and no fill of its brick is in
  // flight, so with a way of its set free it waits on a full file
  int cover_error_full;

  function automatic bit waits_on_file(int r);
    int c;
    int slot;
    c = ray_served[r];
    if (c < 0 || !ray_pending[r][c]) return 1'b0;
    slot = entry_slot[ray_entry[r][c]];
    return !(slot_requested.exists(slot) && slot_requested[slot]);
  endfunction

  // A fill that the priority ray causes is for its served candidate, which
  // only the scripted rays' own slots show
  task automatic check_served(int slot);
    int r;
    if (!turn_held || case_now == CASE_OVERFILL || !slot_ray.exists(slot)) return;
    r = slot_ray[slot];
    if (r != turn_holder || ray_role[r] != ROLE_SCRIPT || cycle - turn_started < TURN_GRACE) return;
    if (ray_served[r] < 0 || entry_slot[ray_entry[r][ray_served[r]]] != slot) begin
      fail($sformatf(
           "the priority ray %0d allocated slot %0d for another lane than its served one", r, slot
           ));
    end
  endtask

  // ==========================================================================
  // Cycle model
  // ==========================================================================

  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        grid_valid <= 1'b0;
        slot_free_valid <= 1'b0;
        writeback_valid <= 1'b0;
        rd_beat_valid <= '0;
        continue;
      end
      cycle++;
      check_turn();

      // Pass outcomes
      if (sample_valid && sample.side.kind != PASS_TOKEN) begin
        int r;
        r = int'(sample.side.slot);
        if (ray_state[r] != RAY_FLIGHT) fail($sformatf("ray %0d returned while not in flight", r));
        ray_park[r] = sample.park;
        if (sample.side.kind != PASS_FINISH) begin
          for (int l = 0; l < LANES; l++) begin
            int c;
            int slot;
            c = issued_cand[r][l];
            if (c < 0) begin
              if (sample.lane[l].valid) fail($sformatf("ray %0d lane %0d valid", r, l));
              continue;
            end
            slot = entry_slot[ray_entry[r][c]];
            unique case (sample.lane[l].outcome)
              LANE_SAMPLE: begin
                for (int b = 0; b < 8; b++) begin
                  if (sample.lane[l].sample[b] != brick_byte(slot)) begin
                    fail($sformatf("ray %0d lane %0d read another brick than slot %0d", r, l, slot
                         ));
                    break;
                  end
                end
                ray_pending[r][c] = 1'b0;
              end
              LANE_PENDING: ;
              LANE_ERROR: begin
                if (!(slot_error.exists(slot) && slot_error[slot])) begin
                  fail($sformatf("ray %0d lane %0d error on slot %0d", r, l, slot));
                end
                ray_error[r] = 1'b1;
                if (turn_held && turn_holder == r && waits_on_file(r)) cover_error_full++;
              end
              default: begin
                fail($sformatf(
                     "ray %0d lane %0d outcome %s on slot %0d",
                     r,
                     l,
                     sample.lane[l].outcome.name(),
                     slot
                     ));
                ray_pending[r][c] = 1'b0;
              end
            endcase
          end
        end
        if (case_now == CASE_R3 && r == same_line_ray && sample.side.kind != PASS_FINISH &&
            issued_cand[r][0] == 0 && issued_cand[r][1] == 1 && issued_cand[r][2] == 2 &&
            sample.lane[0].outcome == LANE_SAMPLE && sample.lane[1].outcome == LANE_SAMPLE &&
            sample.lane[2].outcome == LANE_PENDING) begin
          same_line_replays++;
        end
        ray_return[r] = cycle + (ray_error[r] ? ray_error_delay[r] : RETURN_DELAY);
      end

      // Wake-ups, then returns, so a wake in the return cycle is kept
      if (wake_valid) begin
        for (int r = 0; r < RAYS; r++) begin
          if (wake_mask[r] && ray_state[r] == RAY_PARKED) begin
            ray_state[r] = RAY_READY;
            ray_ready_at[r] = cycle + ray_wake_delay[r];
          end else if (wake_mask[r] && ray_state[r] == RAY_FLIGHT) begin
            ray_flag[r] = 1'b1;
          end
        end
      end

      // Returns write back, one a cycle because every pass takes the same
      // loop
      writeback_valid <= 1'b0;
      for (int r = 0; r < RAYS; r++) begin
        if (ray_state[r] == RAY_FLIGHT && ray_return[r] == cycle) begin
          writeback_t back;
          back = '0;
          back.slot = slot_t'(r);
          back.pending = 8'(ray_pending[r]);
          if (ray_error[r] || ray_pending[r] == '0) begin
            ray_steps[r]--;
            overfill_steps++;
            if (ray_starved[r]) starved_steps++;
            known_starved[r] = 1'b0;
            back.step_done   = !ray_error[r];
            ray_closed_at[r] = cycle;
            if (turn_held && turn_holder == r) turn_due = cycle + TURN_END_DELAY;
            if (ray_steps[r] > 0 && !ray_error[r] &&
                (ray_role[r] != ROLE_BACKGROUND || background_on)) begin
              background_step(r);
              back.action = WB_READY;
              ray_state[r] = RAY_READY;
              ray_ready_at[r] = cycle;
            end else begin
              back.action = WB_DONE;
              ray_state[r] = RAY_DONE;
              ray_done_at[r] = cycle;
              ray_free_at[r] = cycle + ray_free_delay[r];
            end
          end else if (ray_park[r] && !ray_flag[r]) begin
            back.action  = WB_PARK;
            ray_state[r] = RAY_PARKED;
            if (case_now == CASE_OVERFILL && starved_pass(r)) begin
              starved_passes++;
              ray_starved[r] = 1'b1;
            end
          end else begin
            back.action = ray_park[r] ? WB_PARK : WB_REPLAY;
            ray_state[r] = RAY_READY;
            ray_ready_at[r] = cycle;
          end
          ray_flag[r] = 1'b0;
          writeback_valid <= 1'b1;
          writeback <= back;
        end
      end

      // Per-ray wait watchdog
      for (int r = 0; r < RAYS; r++) begin
        if (ray_watched[r] && ray_state[r] inside {RAY_READY, RAY_FLIGHT, RAY_PARKED}) begin
          int waited;
          waited = cycle - ray_wait_from[r];
          if (waited > longest_wait) begin
            longest_wait = waited;
            longest_ray  = r;
          end
          if (waited == wait_bound + 1) begin
            fail($sformatf("ray %0d waited more than W = %0d cycles for its step", r, wait_bound));
          end
        end
      end

      // Slot frees, one per cycle
      slot_free_valid <= 1'b0;
      for (int r = 0; r < RAYS; r++) begin
        if (ray_state[r] == RAY_DONE && ray_free_at[r] <= cycle) begin
          ray_state[r] = RAY_FREE;
          ray_closed_at[r] = cycle;
          known_starved[r] = 1'b0;
          if (turn_held && turn_holder == r) turn_due = cycle + TURN_END_DELAY;
          slot_free_valid <= 1'b1;
          slot_free <= slot_t'(r);
          break;
        end
      end

      // Memory, each burst in order and bursts in order of readiness
      for (int p = 0; p < 2; p++) begin
        if (rd_req_valid[p] && rd_req_ready[p]) accept_request(p, rd_req[p]);
        if (rd_beat_valid[p] && rd_beat_ready[p]) begin
          responses[p][current[p]].next++;
          if (responses[p][current[p]].next == responses[p][current[p]].beats) begin
            responses[p].delete(current[p]);
            current[p] = -1;
          end
        end
        if (current[p] < 0) begin
          for (int i = 0; i < responses[p].size(); i++) begin
            if (responses[p][i].ready <= cycle && !response_held(p, i)) begin
              current[p] = i;
              break;
            end
          end
        end
        rd_beat_valid[p] <= 1'b0;
        if (current[p] >= 0) begin
          mem_rd_beat_t beat;
          response_t    response;
          response   = responses[p][current[p]];
          beat.tag   = 8'(response.tag);
          beat.beat  = 5'(response.next);
          beat.last  = response.next == response.beats - 1;
          beat.error = p == 0 && slot_error.exists(response.key) && slot_error[response.key];
          if (p == 0) beat.data = {DATA_W / 8{brick_byte(response.key)}};
          else beat.data = line_image(response.addr);
          rd_beat[p] <= beat;
          rd_beat_valid[p] <= 1'b1;
        end
      end

      // Issue, one pass per cycle, round-robin over ready rays
      grid_valid <= 1'b0;
      for (int k = 0; k < RAYS; k++) begin
        int r;
        r = (pointer + k) % RAYS;
        if (ray_state[r] == RAY_READY && !ray_gate[r] && ray_ready_at[r] <= cycle) begin
          grid_pass_t pass;
          pass = build_pass(r);
          grid <= pass;
          grid_valid <= 1'b1;
          for (int l = 0; l < LANES; l++) issued_cand[r][l] = -1;
          for (int l = 0; l < LANES; l++) begin
            if (pass.lane[l].valid) issued_cand[r][l] = int'(pass.lane[l].cand);
          end
          ray_issued_at[r] = cycle;
          ray_first[r] = 1'b0;
          if (turn_held && turn_holder == r) begin
            ray_served[r] = -1;
            for (int c = LANES - 1; c >= 0; c--) if (ray_pending[r][c]) ray_served[r] = c;
          end
          ray_state[r] = RAY_FLIGHT;
          ray_park[r] = 1'b0;
          ray_error[r] = 1'b0;
          ray_return[r] = -1;
          pointer = (r + 1) % RAYS;
          break;
        end
      end
    end
  end

  // ==========================================================================
  // Case steps
  // ==========================================================================

  task automatic settle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Rays: holders from 0, then the first starved ray, a second, fillers, full-file
  // waiters and the background
  localparam int HOLDER = 0;
  localparam int FIRST = WAYS;
  localparam int SECOND = WAYS + 1;
  localparam int FILLER = WAYS + 2;
  localparam int FILLERS = MSHRS - WAYS;
  localparam int WAITER = FILLER + FILLERS;
  localparam int WAITERS = 3;
  localparam int MERGER = WAITER + WAITERS;
  localparam int EVICTOR = MERGER + 1;
  localparam int EVICTORS = WAYS + 1;
  localparam int BACK = EVICTOR + EVICTORS;
  localparam int BACK_COUNT = RAYS - BACK < BACKGROUND ? RAYS - BACK : BACKGROUND;

  // Entries of the scripted rays, made before any traffic so that a line
  // read once already holds every entry that a later ray uses
  int e_holder[WAYS];
  int e_filler[MSHRS];
  int e_waiter[WAITERS];
  int e_first;
  int e_second;
  int e_warm;

  task automatic plan_entries();
    for (int h = 0; h < WAYS; h++) e_holder[h] = fresh_entry(0, fresh_slot(HELD_SET));
    for (int w = 0; w < WAITERS; w++) begin
      e_waiter[w] = fresh_entry(0, fresh_slot((HELD_SET + 3 + 2 * w) % SETS));
    end
    e_first  = fresh_entry(1, fresh_slot(HELD_SET));
    e_second = fresh_entry(1, fresh_slot(HELD_SET));
    e_warm   = fresh_entry(1, fresh_slot(EVICT_SET));
    for (int f = 0; f < MSHRS; f++) begin
      int set;
      set = (HELD_SET + 1 + f) % SETS;
      if (set == HELD_SET) set = 0;
      e_filler[f] = fresh_entry(2 + f % 2, fresh_slot(set));
    end
  endtask

  // Holders take every way of the held set with their fills held
  task automatic hold_set(int first, int count);
    for (int h = 0; h < count; h++) begin
      slot_held[entry_slot[e_holder[h]]] = 1'b1;
      admit(first + h, e_holder[h], -1, -1, -1, 1'b0);
      settle(3);
    end
  endtask

  // Fillers take MSHRs on other sets with their fills held
  task automatic fill_file(int first, int count);
    for (int f = 0; f < count; f++) begin
      slot_held[entry_slot[e_filler[f]]] = 1'b1;
      admit(first + f, e_filler[f], -1, -1, -1, 1'b0);
      settle(3);
    end
  endtask

  task automatic wait_requests(int count, string what);
    int start;
    start = cycle;
    while (brick_requests < count && cycle - start < SETUP_LIMIT) @(negedge clk);
    if (brick_requests < count) begin
      fail($sformatf("setup: %0d brick fills for %s, expected %0d", brick_requests, what, count));
    end
    settle(200);
  endtask

  // A held fill returns, and the wait of its ray counts from here
  task automatic return_fill(int r);
    slot_held[entry_slot[ray_entry[r][0]]] = 1'b0;
    ray_watched[r] = 1'b1;
    ray_wait_from[r] = cycle;
  endtask

  task automatic watch(int ray);
    if (!(turn_held && turn_holder == ray)) begin
      fail($sformatf(
           "ray %0d, the first starved, does not hold the turn (held %0b by %0d)",
           ray,
           turn_held,
           turn_holder
           ));
    end
    watch_set    = HELD_SET;
    watch_ray  = ray;
    watch_active = 1'b1;
    watch_from   = cycle;
  endtask

  task automatic finish_case(int first, int count);
    int start;
    start = cycle;
    while (!all_done(first, count) && cycle - start < CASE_LIMIT) @(negedge clk);
    if (!all_done(first, count)) begin
      for (int r = first; r < first + count; r++) begin
        if (ray_admitted[r] && ray_done_at[r] < 0) begin
          fail($sformatf("ray %0d of the case did not finish", r));
        end
      end
    end
    background_on = 1'b0;
    foreach (slot_held[slot]) slot_held[slot] = 1'b0;
    foreach (line_held[line]) line_held[line] = 1'b0;
    start = cycle;
    while (!quiet() && cycle - start < CASE_LIMIT) @(negedge clk);
    if (!quiet()) fail("rays or fills still busy at the end of the case");
    if (watch_active) fail($sformatf("priority ray %0d never took a way of its set", watch_ray));
    if (watch_line >= 0 && line_refills > 1) begin
      fail($sformatf(
           "the priority ray's indirection line was read %0d times in its turn", line_refills));
    end
  endtask

  task automatic reset_unit();
    rst_n = 1'b0;
    settle(4);
    clear_rays();
    for (int p = 0; p < 2; p++) begin
      responses[p] = {};
      current[p]   = -1;
    end
    entry_slot.delete();
    slot_held.delete();
    slot_error.delete();
    slot_ray.delete();
    slot_latency.delete();
    slot_requested.delete();
    line_held.delete();
    line_used.delete();
    line_fetched.delete();
    for (int s = 0; s < SETS; s++) set_requests[s] = 0;
    brick_requests = 0;
    line_requests = 0;
    watch_active = 1'b0;
    watch_ray = -1;
    watch_line = -1;
    line_refills = 0;
    watch_slot = -1;
    slot_refills = 0;
    same_line_ray = -1;
    same_line_replays = 0;
    background_on = 1'b0;
    ind_evict = 1'b0;
    pointer = 0;
    turn_held = 1'b0;
    turn_landing = 1'b0;
    turn_holder = -1;
    turn_due = -1;
    for (int r = 0; r < RAYS; r++) begin
      ray_closed_at[r] = -100;
      ray_served[r]    = -1;
      known_starved[r] = 1'b0;
    end
    rst_n = 1'b1;
    settle(2);
  endtask

  // ==========================================================================
  // Cases
  // ==========================================================================

  // Cases 0 and 1: the first starved ray blocks on its full set, the file is filled,
  // a waiter on the held set joins the full-file mask, and then ways and
  // MSHRs are given back under background pressure
  task automatic full_file_case(bit trains);
    hold_set(HOLDER, WAYS);
    wait_requests(WAYS, "the holders");
    if (trains) ray_wake_delay[FIRST] = 31;
    admit(FIRST, e_first);
    settle(300);
    fill_file(FILLER, FILLERS);
    wait_requests(MSHRS, "the fillers");
    admit(SECOND, e_second);
    for (int w = 0; w < WAITERS; w++) admit(WAITER + w, e_waiter[w]);
    settle(300);
    mark_starved(SECOND);
    for (int w = 0; w < WAITERS; w++) mark_starved(WAITER + w);
    watch(FIRST);

    // The first filler frees an MSHR for a full-file waiter, then a way
    // of the held set is given back while the file is full
    background_on = 1'b1;
    start_background(BACK, BACK_COUNT);
    return_fill(FILLER);
    settle(8);
    return_fill(HOLDER);
    for (int h = 1; h < WAYS; h++) begin
      if (trains) begin
        // Two MSHRs free about 10 cycles apart while the first starved ray is in flight
        settle(40);
        if (FILLER + 2 * h < WAITER) return_fill(FILLER + 2 * h - 1);
        settle(10);
        if (FILLER + 2 * h < WAITER) return_fill(FILLER + 2 * h);
        settle(50);
      end else begin
        settle(400);
        if (FILLER + h < WAITER) return_fill(FILLER + h);
      end
      return_fill(HOLDER + h);
    end
    for (int f = FILLER; f < WAITER; f++) return_fill(f);
    finish_case(0, MERGER);
  endtask

  // Case 2, first round: the first starved ray's indirection line is evicted while it
  // waits for a way, and its refill is held, so its group waits in the
  // indirection cache
  task automatic ind_evict_case();
    int first_entry;
    hold_set(HOLDER, WAYS);
    wait_requests(WAYS, "the holders");
    first_entry = fresh_entry(FIRST_IND_SET, fresh_slot(HELD_SET), 1'b1);
    admit(FIRST, first_entry);
    settle(300);
    admit(SECOND, e_second);
    settle(300);
    mark_starved(SECOND);

    // Every way of the first starved ray's indirection set is taken by other lines
    for (int e = 0; e < IND_WAYS + 1; e++) begin
      int set;
      set = (EVICT_SET + e) % SETS == HELD_SET ? 0 : (EVICT_SET + e) % SETS;
      admit(EVICTOR + e, fresh_entry(FIRST_IND_SET, fresh_slot(set), 1'b1));
      settle(150);
    end
    settle(600);
    line_held[entry_line(first_entry)] = 1'b1;
    watch(FIRST);
    watch_line = entry_line(first_entry);
    return_fill(HOLDER);
    settle(300);
    line_held[entry_line(first_entry)] = 1'b0;
    for (int h = 1; h < WAYS; h++) begin
      settle(300);
      return_fill(HOLDER + h);
    end
    finish_case(0, EVICTOR + IND_WAYS + 1);
  endtask

  // The first starved ray blocks on the held set with its other lane behind a held
  // indirection line. In the first form (case 6) the line returns and a way
  // is given back before the first starved ray issues again, so its group allocates
  // for the other lane with the way free. In the second (case 2, second
  // round) the line returns while the set is still full.
  task automatic other_line_case(bit way_first);
    int other_entry;
    int line;
    hold_set(HOLDER, WAYS);
    wait_requests(WAYS, "the holders");
    admit(SECOND + 1, e_warm);
    settle(300);
    other_entry = fresh_entry(FIRST_IND_SET, fresh_slot(EVICT_SET), 1'b1);
    line = entry_line(other_entry);
    line_held[line] = 1'b1;
    admit(FIRST, other_entry, e_first);
    settle(400);
    admit(SECOND, e_second);
    settle(400);
    mark_starved(SECOND);
    if (!(turn_held && turn_holder == FIRST)) fail("the first starved ray does not hold the turn");
    if (way_first) begin
      ray_gate[FIRST] = 1'b1;
      line_held[line] = 1'b0;
      settle(50);
      return_fill(HOLDER);
      settle(400);
      ray_gate[FIRST] = 1'b0;
    end else begin
      line_held[line] = 1'b0;
      settle(400);
      return_fill(HOLDER);
    end
    for (int h = 1; h < WAYS; h++) begin
      settle(400);
      return_fill(HOLDER + h);
    end
    finish_case(0, SECOND + 2);
  endtask

  // Case 3: the first starved ray waits on a full file and merged on a held
  // indirection line. The line returns, and the first starved ray issues a few cycles
  // after a filler whose pin end frees an MSHR, so the MSHR is reserved for
  // it while its group is between issue and the brick stage.
  task automatic double_reservation_case(int offset);
    int line_entry;
    int merge_entry;
    int line;
    hold_set(HOLDER, WAYS);
    wait_requests(WAYS, "the holders");
    line_entry = fresh_entry(FIRST_IND_SET, fresh_slot(EVICT_SET), 1'b1);
    merge_entry = line_entry + 1;
    entry_slot[merge_entry] = fresh_slot(EVICT_SET);
    line = entry_line(line_entry);
    line_held[line] = 1'b1;
    admit(MERGER, line_entry);
    settle(20);
    admit(FIRST, e_first, merge_entry);
    settle(300);
    fill_file(FILLER, FILLERS - 1);
    wait_requests(MSHRS - 1, "the fillers");
    for (int w = 0; w < WAITERS; w++) begin
      slot_held[entry_slot[e_waiter[w]]] = 1'b1;
      admit(WAITER + w, e_waiter[w]);
    end
    settle(300);
    for (int w = 0; w < WAITERS; w++) mark_starved(WAITER + w);
    watch(FIRST);

    // A way is given back while the file is full, so the first starved ray waits for an MSHR
    return_fill(HOLDER);
    settle(400);

    // The line returns, and the first starved ray and two fillers issue by the bench's
    // timing
    return_fill(FILLER);
    return_fill(FILLER + 1);
    ray_gate[FILLER] = 1'b1;
    ray_gate[FILLER+1] = 1'b1;
    ray_gate[FIRST] = 1'b1;
    settle(300);
    line_held[line] = 1'b0;
    settle(100);
    ray_gate[FILLER] = 1'b0;
    settle(offset);
    ray_gate[FIRST] = 1'b0;
    settle(30);
    ray_gate[FILLER+1] = 1'b0;
    settle(200);
    for (int h = 1; h < WAYS; h++) return_fill(HOLDER + h);
    for (int f = FILLER + 2; f < FILLER + FILLERS - 1; f++) return_fill(f);
    for (int w = 0; w < WAITERS; w++) return_fill(WAITER + w);
    finish_case(0, MERGER + 1);
  endtask

  // Case 4: background rays take new lines of the first starved ray's indirection set
  // while the first starved ray waits on a full file
  task automatic ind_thrash_case();
    int first_entry;
    hold_set(HOLDER, WAYS);
    wait_requests(WAYS, "the holders");
    first_entry = fresh_entry(FIRST_IND_SET, fresh_slot(HELD_SET), 1'b1);
    ray_wake_delay[FIRST] = 31;
    admit(FIRST, first_entry);
    settle(300);
    fill_file(FILLER, FILLERS);
    wait_requests(MSHRS, "the fillers");
    settle(100);
    watch(FIRST);
    watch_line = entry_line(first_entry);
    ind_evict = 1'b1;
    background_on = 1'b1;
    start_background(BACK, BACK_COUNT);
    settle(200);
    return_fill(HOLDER);
    for (int f = FILLER; f < WAITER; f++) begin
      settle(150);
      return_fill(f);
    end
    for (int h = 1; h < WAYS; h++) begin
      settle(300);
      return_fill(HOLDER + h);
    end
    finish_case(0, WAITER);
  endtask

  // Case 5: the first starved ray waits on a full file and merged on a held
  // brick fill that returns with an error. Its result is then held, and the
  // starved ray behind it must take the way well before the first starved ray's slot is
  // freed.
  task automatic error_line_case();
    localparam int ERROR_RETURN_DELAY = 1500;
    int start;
    int error_slot;
    int error_entry;
    int error_at;
    hold_set(HOLDER, WAYS);
    wait_requests(WAYS, "the holders");
    error_slot = fresh_slot(EVICT_SET);
    slot_held[error_slot] = 1'b1;
    slot_error[error_slot] = 1'b1;
    error_entry = fresh_entry(2, error_slot);
    admit(MERGER, error_entry);
    settle(300);
    ray_free_delay[FIRST] = HELD_FREE_DELAY;
    ray_error_delay[FIRST] = ERROR_RETURN_DELAY;
    cover_error_full = 0;
    admit(FIRST, e_first, error_entry);
    settle(300);
    admit(SECOND, e_second);
    settle(300);
    fill_file(FILLER, FILLERS - 2);
    wait_requests(MSHRS - 1, "the fillers");
    for (int w = 0; w < WAITERS; w++) begin
      slot_held[entry_slot[e_waiter[w]]] = 1'b1;
      admit(WAITER + w, e_waiter[w]);
    end
    settle(300);
    mark_starved(SECOND);

    // The error line is installed first, and the other lane hits it
    slot_held[error_slot] = 1'b0;
    start = cycle;
    while (!ray_error[FIRST] && ray_done_at[FIRST] < 0 && cycle - start < CASE_LIMIT) begin
      @(negedge clk);
    end
    error_at = cycle;

    // The error pass's write-back is held back. The holder's hold ends one
    // cycle after that pass, so a way given back in the held set must reach
    // the second starved ray, blocked there, before the DONE write-back.
    // Three fillers return as well, so that the full-file waiters ahead of
    // that ray do not take every MSHR.
    return_fill(HOLDER);
    for (int f = FILLER; f < FILLER + 3; f++) begin
      settle(20);
      return_fill(f);
    end
    while (ray_done_at[FIRST] < 0 && cycle - start < CASE_LIMIT) @(negedge clk);
    if (!ray_error[FIRST]) fail("setup: the first starved ray did not finish on the error line");
    $display("%s: error pass at cycle %0d, DONE write-back at %0d", label(), error_at,
             ray_done_at[FIRST]);
    if (!slot_requested.exists(entry_slot[e_second])) begin
      fail($sformatf(
           "ray %0d took no way of the held set between the error pass of ray %0d and its DONE write-back",
           SECOND,
           FIRST
           ));
    end
    if (cover_error_full == 0) begin
      fail(
          "not covered: holder finished by an error line while its served lane waits on a full file");
    end
    settle(TURN_GRACE);
    if (!slot_requested.exists(entry_slot[e_second])) watch(SECOND);
    for (int f = FILLER; f < FILLER + FILLERS - 2; f++) begin
      settle(100);
      return_fill(f);
    end
    for (int h = 1; h < WAYS; h++) return_fill(HOLDER + h);
    for (int w = 0; w < WAITERS; w++) return_fill(WAITER + w);
    while (ray_done_at[SECOND] < 0 && ray_state[FIRST] != RAY_FREE) @(negedge clk);
    if (ray_done_at[SECOND] < 0)
      fail("the second starved ray did not finish before the first starved ray's slot was freed");
    finish_case(0, MERGER + 1);
  endtask

  // Case 8: the first starved ray merges on a held fill of another ray while
  // its lane 0 finds the file full, so it holds that record when its turn
  // lands. Its served lane then allocates a fast fill, and new lines of that
  // brick's set follow while the held fill stays out. The served lane's
  // record must replace the old one, so its line is pinned and read once.
  task automatic prior_record_case();
    localparam int OWNER = HOLDER;
    localparam int FILLS = MSHRS - 1;
    localparam int LAST_FILLER = FILLER + FILLS - 1;
    localparam int EVICTOR_FIRST = LAST_FILLER + 1;
    localparam int EVICTOR_COUNT = 3 * WAYS;
    localparam int SERVED_LATENCY = 40;
    localparam int EVICT_LATENCY = 40;
    int merged_slot;
    int served_slot;
    int e_owner;
    int e_served;
    int e_merged;
    int e_evictor[EVICTOR_COUNT];
    int start;

    // Entries first, so the starved ray's line is resident from the owner's read
    merged_slot = fresh_slot(HELD_SET);
    served_slot = fresh_slot(EVICT_SET);
    e_owner = fresh_entry(5, merged_slot);
    e_served = fresh_entry(5, served_slot);
    e_merged = fresh_entry(5, merged_slot);
    for (int e = 0; e < EVICTOR_COUNT; e++) begin
      e_evictor[e] = fresh_entry(6, fresh_slot(EVICT_SET));
      slot_latency[entry_slot[e_evictor[e]]] = EVICT_LATENCY;
    end
    slot_latency[served_slot] = SERVED_LATENCY;

    // The owner's fill and the fillers' stay out, so the file is full
    slot_held[merged_slot] = 1'b1;
    admit(OWNER, e_owner, -1, -1, -1, 1'b0);
    wait_requests(1, "the owner");
    fill_file(FILLER, FILLS);
    wait_requests(MSHRS, "the fillers");

    // Lane 0 meets the full file and lane 1 merges on the owner's fill
    admit(FIRST, e_served, e_merged);
    start = cycle;
    while (!(turn_held && turn_holder == FIRST) && cycle - start < SETUP_LIMIT) @(negedge clk);
    if (!(turn_held && turn_holder == FIRST)) begin
      fail("setup: the first starved ray did not take the turn");
    end
    watch_slot = served_slot;

    // One MSHR frees for the served lane, the rest for the new lines
    return_fill(FILLER);
    start = cycle;
    while (slot_refills == 0 && cycle - start < SETUP_LIMIT) @(negedge clk);
    if (slot_refills == 0) fail("setup: the served lane did not allocate its brick");
    for (int f = FILLER + 1; f <= LAST_FILLER; f++) return_fill(f);
    for (int e = 0; e < EVICTOR_COUNT; e++) begin
      admit(EVICTOR_FIRST + e, e_evictor[e], -1, -1, -1, 1'b0);
      settle(60);
    end
    settle(2000);
    return_fill(OWNER);
    finish_case(0, EVICTOR_FIRST + EVICTOR_COUNT);
    $display("%s: %0d reads of the served brick, %0d brick fills in its set", label(),
             slot_refills, set_requests[EVICT_SET]);
    if (slot_refills > 1) begin
      fail($sformatf(
           "the served lane's brick (slot %0d) was read %0d times in the turn of ray %0d",
           served_slot,
           slot_refills,
           FIRST
           ));
    end
  endtask

  // Case 9: the first starved ray blocks on the held set and takes the turn
  // with that pass in flight, and is kept from issuing. A way given back
  // there then goes to the second ray, which blocked after it, because a
  // block before the turn sets no hold. The first group of the turn blocks
  // again, and the next way given back in the set must be the holder's.
  task automatic hold_start_case();
    localparam int LATE = WAITER;
    int e_late;
    int second_slot;
    int start;

    e_late = fresh_entry(1, fresh_slot(HELD_SET));
    second_slot = entry_slot[e_second];
    hold_set(HOLDER, WAYS);
    wait_requests(WAYS, "the holders");

    // Block and turn before the first group of the turn
    admit(FIRST, e_first);
    start = cycle;
    while (!(turn_held && turn_holder == FIRST) && cycle - start < SETUP_LIMIT) @(negedge clk);
    if (!(turn_held && turn_holder == FIRST)) begin
      fail("setup: the first starved ray did not take the turn");
    end
    ray_gate[FIRST] = 1'b1;
    slot_held[second_slot] = 1'b1;
    admit(SECOND, e_second);
    settle(300);
    mark_starved(SECOND);
    if (slot_requested.exists(second_slot)) fail("setup: the second ray did not block");

    // A way given back with no hold in force
    return_fill(HOLDER);
    start = cycle;
    while (!slot_requested.exists(second_slot) && cycle - start < SETUP_LIMIT) @(negedge clk);
    if (!slot_requested.exists(second_slot)) begin
      fail($sformatf(
           "the way given back before the first group of ray %0d's turn did not reach ray %0d",
           FIRST,
           SECOND
           ));
    end else begin
      $display("%s: ray %0d allocated in set %0d at cycle %0d, before the holder's first group",
               label(), SECOND, HELD_SET, cycle);
    end
    if (!(turn_held && turn_holder == FIRST)) fail("setup: the turn moved before the first group");
    if (ray_state[FIRST] == RAY_PARKED) begin
      fail($sformatf("ray %0d was not woken when its turn landed", FIRST));
      ray_state[FIRST] = RAY_READY;
    end

    // The first group of the turn blocks, then a later ray blocks too
    ray_gate[FIRST] = 1'b0;
    settle(300);
    admit(LATE, e_late);
    settle(300);
    if (slot_requested.exists(entry_slot[e_late])) fail("setup: the late ray did not block");
    watch(FIRST);
    return_fill(HOLDER + 1);
    for (int h = 2; h < WAYS; h++) begin
      settle(400);
      return_fill(HOLDER + h);
    end
    settle(400);
    return_fill(SECOND);
    finish_case(0, LATE + 1);
  endtask

  // Case 10: the first starved ray's lanes 0 and 2 are on one brick of the
  // held set, at cells four rows apart, and lane 1 is on a brick of the set
  // four above. Both bricks take way 0 of their sets, so with four ways or
  // fewer all three lanes fall on one sub-bank of every bank, and lane 2
  // needs a third entry. Lane 1's fill is held until the served lane has
  // allocated, so that lane is still pending in the pass that decides lane
  // 0. Later rays block on the held set, so a line that loses its pin at
  // lane 0's decision is evicted before lane 2 replays.
  task automatic same_line_case();
    localparam int PRELOAD = SECOND;
    localparam int LINE_LATENCY = 300;
    localparam int CELL_FAR = 4;
    localparam int LATE_COUNT = 3;
    int line_slot;
    int other_slot;
    int e_line;
    int e_other;
    int e_late[LATE_COUNT];
    int start;

    if (4 % WAYS != 0) begin
      $display("%s: not run, because with %0d ways rows of one brick four apart", label(), WAYS);
      $display("%s: fall on two sub-banks, so lane 2 never needs a third entry", label());
      return;
    end
    line_slot = fresh_slot(HELD_SET);
    other_slot = fresh_slot((HELD_SET + 4) % SETS);
    e_line = fresh_entry(1, line_slot);
    e_other = fresh_entry(1, other_slot);
    for (int e = 0; e < LATE_COUNT; e++) e_late[e] = fresh_entry(2, fresh_slot(HELD_SET));
    slot_latency[line_slot] = LINE_LATENCY;
    same_line_ray = FIRST;
    same_line_replays = 0;

    hold_set(HOLDER, WAYS);
    wait_requests(WAYS, "the holders");
    slot_held[other_slot] = 1'b1;
    admit(PRELOAD, e_other, -1, -1, -1, 1'b0);
    wait_requests(WAYS + 1, "lane 1's brick");

    // Lanes 0 and 2 on one brick, the served lane blocked on the held set
    admit(FIRST, e_line, e_other, e_line);
    ray_cell_z[FIRST][2] = CELL_FAR;
    start = cycle;
    while (!(turn_held && turn_holder == FIRST) && cycle - start < SETUP_LIMIT) @(negedge clk);
    if (!(turn_held && turn_holder == FIRST))
      fail("setup: the first starved ray did not take the turn");
    watch_slot = line_slot;

    // Way 0 is given back to the served lane, then the set fills with waiters
    return_fill(HOLDER);
    start = cycle;
    while (slot_refills == 0 && cycle - start < SETUP_LIMIT) @(negedge clk);
    if (slot_refills == 0) fail("setup: the served lane did not allocate its brick");
    slot_held[other_slot] = 1'b0;
    for (int e = 0; e < LATE_COUNT; e++) begin
      admit(EVICTOR + e, e_late[e]);
      settle(5);
    end
    start = cycle;
    while (ray_done_at[FIRST] < 0 && cycle - start < CASE_LIMIT) @(negedge clk);
    for (int h = 1; h < WAYS; h++) return_fill(HOLDER + h);
    finish_case(0, EVICTOR + LATE_COUNT);
    $display("%s: %0d passes with lane 2 replayed behind lane 0, %0d reads of the brick", label(),
             same_line_replays, slot_refills);
    if (same_line_replays == 0) fail("setup: lane 2 never replayed for a third sub-bank entry");
    if (slot_refills > 1) begin
      fail($sformatf(
           "the brick of lanes 0 and 2 (slot %0d) was read %0d times in the turn of ray %0d",
           line_slot,
           slot_refills,
           FIRST
           ));
    end
  endtask

  // Case 11: the first starved ray holds the turn on the held set. Before
  // each of its passes six other rays miss on new indirection lines, whose
  // fills then arrive one a cycle around the holder's indirection lookup.
  // The holder's issue moves by one cycle against the first fill from pass
  // to pass, because the ports do not show the cycle of the lookup.
  task automatic ind_write_case();
    localparam int FEEDERS = 6;
    localparam int FEED_BASE = SECOND + 1;
    localparam int SERVED_LATENCY = 40;
    localparam int CASE_LATENCY = 100;
    localparam int OFFSETS = 3;
    int served_slot;
    int feed_slot;
    int e_served;
    int feed_ray[FEEDERS];
    int feed_line[FEEDERS];
    int next_feeder;
    int passes;
    int pending_passes;
    int requests;
    int start;
    bit over;

    set_bounds(CASE_LATENCY);
    served_slot = fresh_slot(HELD_SET);
    feed_slot = fresh_slot(EVICT_SET);
    e_served = fresh_entry(1, served_slot);
    slot_latency[served_slot] = SERVED_LATENCY;
    slot_latency[feed_slot] = SERVED_LATENCY;

    // Turn on the held set, and a second ray starved behind it
    hold_set(HOLDER, WAYS);
    wait_requests(WAYS, "the holders");
    admit(FIRST, e_served);
    start = cycle;
    while (!(turn_held && turn_holder == FIRST) && cycle - start < SETUP_LIMIT) @(negedge clk);
    if (!(turn_held && turn_holder == FIRST))
      fail("setup: the first starved ray did not take the turn");
    admit(SECOND, e_second);
    settle(300);
    mark_starved(SECOND);

    // The way comes back while the holder is kept from issuing
    ray_gate[FIRST] = 1'b1;
    watch(FIRST);
    return_fill(HOLDER);

    passes = 0;
    pending_passes = 0;
    next_feeder = 0;
    over = 1'b0;
    while (ray_done_at[FIRST] < 0 && !over) begin
      while (ray_state[FIRST] != RAY_READY && ray_done_at[FIRST] < 0 && !over) begin
        @(negedge clk);
        over = cycle - turn_started > turn_bound + 1;
      end
      if (ray_state[FIRST] != RAY_READY || over) break;
      if (passes > 0 && ray_pending[FIRST][0]) pending_passes++;

      // Feeders miss on new lines, whose fills are held
      requests = line_requests;
      for (int f = 0; f < FEEDERS; f++) begin
        int entry;
        int r;
        r = -1;
        while (r < 0) begin
          for (int k = 0; k < RAYS - FEED_BASE && r < 0; k++) begin
            int slot;
            slot = FEED_BASE + (next_feeder + k) % (RAYS - FEED_BASE);
            if (ray_state[slot] == RAY_FREE) r = slot;
          end
          if (r < 0) @(negedge clk);
        end
        next_feeder = (r - FEED_BASE + 1) % (RAYS - FEED_BASE);
        entry = fresh_entry((passes * FEEDERS + f) % IND_SETS, feed_slot, 1'b1);
        feed_line[f] = entry_line(entry);
        feed_ray[f] = r;
        line_held[feed_line[f]] = 1'b1;
        admit(r, entry, -1, -1, -1, 1'b0);
      end
      start = cycle;
      while (line_requests < requests + FEEDERS && cycle - start < SETUP_LIMIT) @(negedge clk);
      if (line_requests < requests + FEEDERS) begin
        fail($sformatf("setup: %0d of %0d feeder lines requested", line_requests - requests, FEEDERS
             ));
      end
      settle(IND_LATENCY);

      // Fills one a cycle, and the holder's issue up to two cycles after the first
      for (int f = 0; f < FEEDERS; f++) ray_gate[feed_ray[f]] = 1'b1;
      for (int f = 0; f < FEEDERS; f++) line_held[feed_line[f]] = 1'b0;
      settle(passes % OFFSETS);
      ray_gate[FIRST] = 1'b0;
      while (ray_state[FIRST] == RAY_READY) @(negedge clk);
      ray_gate[FIRST] = 1'b1;
      settle(FEEDERS + 4);
      for (int f = 0; f < FEEDERS; f++) ray_gate[feed_ray[f]] = 1'b0;
      passes++;
    end
    ray_gate[FIRST] = 1'b0;
    $display("%s: %0d passes of the holder met fills, %0d left its served lane pending", label(),
             passes, pending_passes);
    if (ray_done_at[FIRST] < 0) begin
      fail($sformatf(
           "the served lane of ray %0d was not decided within T = %0d cycles of its turn",
           FIRST,
           turn_bound
           ));
    end
    for (int h = 1; h < WAYS; h++) return_fill(HOLDER + h);
    finish_case(0, RAYS);
  endtask

  // Case 12: the first starved ray holds the turn on the held set. A way
  // and MSHRs are given back together while waiters fill the full-file
  // mask, and the holder is kept from issuing until every MSHR that freed
  // is reserved for a waiter. Its served lane then misses and meets the
  // full file. The waiters issue at most R after their wake-ups.
  task automatic all_reserved_case();
    localparam int RELEASED = FILLERS < 6 ? FILLERS : 6;
    localparam int WAITER_BASE = FILLER + FILLERS;
    localparam int RESERVED = RELEASED + 1;
    localparam int WAITER_LATENCY = 200;
    localparam int QUIET = 3 * BRICK_BEATS;
    chf_turn_bound_pkg::turn_terms_t terms;
    int e_reserved[RESERVED];
    int woken;
    int waiting;
    int served_slot;
    int miss_at;
    int last_wake;
    int start;
    bit woken_seen[RESERVED];

    terms = chf_turn_bound_pkg::turn_terms(RAYS, STEP_LOOP, BRICK_LATENCY_MAX);
    served_slot = entry_slot[e_first];

    // The waiters' entries go on the holder's indirection line, which its
    // first pass reads, because an indirection miss with the file full
    // would take the reserved MSHR before the brick miss does
    for (int w = 0; w < RESERVED; w++) begin
      int set;
      set = (HELD_SET + 1 + w) % SETS;
      if (set == HELD_SET) set = (set + 1) % SETS;
      e_reserved[w] = fresh_entry(1, fresh_slot(set));
      slot_latency[entry_slot[e_reserved[w]]] = WAITER_LATENCY;
    end

    // Turn on the held set, then a full file and its waiters
    hold_set(HOLDER, WAYS);
    wait_requests(WAYS, "the holders");
    admit(FIRST, e_first);
    start = cycle;
    while (!(turn_held && turn_holder == FIRST) && cycle - start < SETUP_LIMIT) @(negedge clk);
    if (!(turn_held && turn_holder == FIRST))
      fail("setup: the first starved ray did not take the turn");

    // The holder's first group of the turn blocks and sets the hold. It is
    // then kept from issuing, because a pass with the file full would set
    // its request and take the first MSHR given back.
    while (ray_issued_at[FIRST] <= turn_started && cycle - start < SETUP_LIMIT) @(negedge clk);
    while (ray_state[FIRST] == RAY_FLIGHT && cycle - start < SETUP_LIMIT) @(negedge clk);
    ray_gate[FIRST] = 1'b1;
    fill_file(FILLER, FILLERS);
    wait_requests(MSHRS, "the fillers");
    for (int w = 0; w < RESERVED; w++) begin
      ray_wake_delay[WAITER_BASE+w] = int'(terms.ready_wait);
      admit(WAITER_BASE + w, e_reserved[w]);
      settle(3);
    end
    settle(300);
    if (brick_requests != MSHRS) fail("setup: a waiter allocated with the file full");
    for (int w = 0; w < RESERVED; w++) mark_starved(WAITER_BASE + w);

    // A way and the released MSHRs come back while the holder is kept back
    watch(FIRST);
    return_fill(HOLDER);
    for (int f = FILLER; f < FILLER + RELEASED; f++) return_fill(f);
    for (int w = 0; w < RESERVED; w++) woken_seen[w] = 1'b0;
    woken = 0;
    last_wake = -1;
    start = cycle;
    while (woken < RESERVED && cycle - start < SETUP_LIMIT) begin
      @(negedge clk);
      for (int w = 0; w < RESERVED; w++) begin
        if (!woken_seen[w] && ray_state[WAITER_BASE+w] != RAY_PARKED) begin
          woken_seen[w] = 1'b1;
          woken++;
          last_wake = cycle;
        end
      end
      if (last_wake >= 0 && cycle - last_wake > QUIET) break;
    end

    // The way given back freed the holder's MSHR, which must reach the last waiter
    if (woken < RESERVED) begin
      fail($sformatf(
           "%0d of %0d waiters stay in the full-file mask %0d cycles after the last wake-up, with a way and %0d MSHRs given back",
           RESERVED - woken,
           RESERVED,
           cycle - last_wake,
           RELEASED
           ));
    end

    // Reservations not yet carried by a pass
    waiting = 0;
    for (int w = 0; w < RESERVED; w++) begin
      if (ray_state[WAITER_BASE+w] == RAY_READY) waiting++;
    end
    $display("%s: holder issues at cycle %0d with %0d of %0d waiters woken, %0d not yet issued",
             label(), cycle, woken, RESERVED, waiting);
    if (waiting < woken) fail("setup: a waiter carried its reservation before the holder's miss");
    miss_at = cycle;
    ray_gate[FIRST] = 1'b0;

    // The served lane waits for an MSHR, at most Ra
    start = cycle;
    while (!slot_requested.exists(served_slot) && cycle - start < CASE_LIMIT) @(negedge clk);
    if (!slot_requested.exists(served_slot)) begin
      fail("the served lane never allocated");
    end else begin
      $display("%s: served lane allocated %0d cycles after its miss, Ra = %0d", label(),
               cycle - miss_at, terms.mshr_wait);
      if (cycle - miss_at > terms.mshr_wait) begin
        fail($sformatf(
             "the served lane waited %0d cycles for an MSHR, more than Ra = %0d",
             cycle - miss_at,
             terms.mshr_wait
             ));
      end
    end
    for (int h = 1; h < WAYS; h++) return_fill(HOLDER + h);
    for (int f = FILLER + RELEASED; f < FILLER + FILLERS; f++) return_fill(f);
    finish_case(0, WAITER_BASE + RESERVED);
  endtask

  // Case 13: the first starved ray's served lane waits on a full file with
  // its request set, and its other lane hits an error line in its first
  // group of the turn. One MSHR is freed after that error pass, and a
  // waiter of the full-file mask must allocate it before the holder's DONE
  // write-back, because the request ends one cycle after the error pass.
  task automatic error_request_case();
    localparam int ERROR_RETURN_DELAY = 1500;
    localparam int OWNER = 0;
    localparam int HOLDER_RAY = 1;
    localparam int CLAIMER = 2;
    localparam int FILL_BASE = 3;
    int error_slot;
    int error_entry;
    int e_served;
    int e_claimer;
    int claimer_slot;
    int error_at;
    int claimed_at;
    int start;

    error_slot = fresh_slot(EVICT_SET);
    slot_held[error_slot] = 1'b1;
    slot_error[error_slot] = 1'b1;
    error_entry = fresh_entry(2, error_slot);
    e_served = fresh_entry(2, fresh_slot(HELD_SET));
    // On the owner's indirection line, so the claimer misses in the brick cache only
    e_claimer = fresh_entry(2, fresh_slot((HELD_SET + 3) % SETS));
    claimer_slot = entry_slot[e_claimer];

    // The owner finishes on the error line and pins it until its slot is freed
    ray_free_delay[OWNER] = HELD_FREE_DELAY;
    admit(OWNER, error_entry, -1, -1, -1, 1'b0);
    wait_requests(1, "the error line");
    fill_file(FILL_BASE, MSHRS - 1);
    wait_requests(MSHRS, "the fillers");

    // Lane 0 meets the full file, lane 1 merges on the error fill
    ray_error_delay[HOLDER_RAY] = ERROR_RETURN_DELAY;
    cover_error_full = 0;
    admit(HOLDER_RAY, e_served, error_entry);
    start = cycle;
    while (ray_state[HOLDER_RAY] == RAY_READY && cycle - start < SETUP_LIMIT) @(negedge clk);
    settle(10);
    slot_held[error_slot] = 1'b0;
    while (!(turn_held && turn_holder == HOLDER_RAY) && cycle - start < SETUP_LIMIT) @(negedge clk);
    if (!(turn_held && turn_holder == HOLDER_RAY)) fail("setup: the holder did not take the turn");
    slot_held[claimer_slot] = 1'b1;
    admit(CLAIMER, e_claimer);

    // The error pass, then an MSHR frees for the claimer
    while (!ray_error[HOLDER_RAY] && ray_done_at[HOLDER_RAY] < 0 && cycle - start < CASE_LIMIT) begin
      @(negedge clk);
    end
    error_at = cycle;
    if (!ray_error[HOLDER_RAY]) fail("setup: the holder did not finish on the error line");
    if (cover_error_full == 0) begin
      fail(
          "not covered: holder finished by an error line while its served lane waits on a full file");
    end
    if (slot_requested.exists(claimer_slot))
      fail("setup: the claimer allocated with the file full");
    mark_starved(CLAIMER);
    settle(TURN_GRACE);
    return_fill(FILL_BASE);
    while (!slot_requested.exists(claimer_slot) && ray_done_at[HOLDER_RAY] < 0) @(negedge clk);
    claimed_at = slot_requested.exists(claimer_slot) ? cycle : -1;
    if (!slot_requested.exists(claimer_slot)) begin
      fail($sformatf(
           "ray %0d took no MSHR between the error pass of ray %0d and its DONE write-back",
           CLAIMER,
           HOLDER_RAY
           ));
    end
    for (int f = FILL_BASE + 1; f < FILL_BASE + MSHRS - 1; f++) return_fill(f);
    return_fill(CLAIMER);
    finish_case(0, FILL_BASE + MSHRS - 1);
    $display("%s: error pass at cycle %0d, claimer fill at %0d, DONE write-back at %0d", label(),
             error_at, claimed_at, ray_done_at[HOLDER_RAY]);
  endtask

  // Case 7: every ray slot steps on random candidates, most of them on
  // four sets with three lines for every way, under random memory latency
  task automatic overfill_case();
    int start;
    build_overfill();
    background_on = 1'b1;
    for (int r = 0; r < OVERFILL_RAYS; r++) begin
      ray_role[r] = ROLE_BACKGROUND;
      ray_state[r] = RAY_READY;
      ray_ready_at[r] = cycle + $urandom_range(0, 400);
      ray_steps[r] = $urandom_range(1, 6);
      ray_watched[r] = 1'b1;
      ray_admitted[r] = 1'b1;
      ray_done_at[r] = -1;
      overfill_step(r);
    end
    start = cycle;
    while (cycle - start < OVERFILL_CYCLES) begin
      @(negedge clk);

      // A freed slot takes a new ray at once
      for (int r = 0; r < OVERFILL_RAYS; r++) begin
        if (ray_state[r] == RAY_FREE) begin
          ray_role[r] = ROLE_BACKGROUND;
          ray_state[r] = RAY_READY;
          ray_ready_at[r] = cycle + 2;
          ray_steps[r] = $urandom_range(1, 6);
          ray_done_at[r] = -1;
          overfill_step(r);
        end
      end
    end
    background_on = 1'b0;
    finish_case(0, OVERFILL_RAYS);
    $display("%s: %0d steps, %0d starved passes in %0d steps, %0d brick fills", label(),
             overfill_steps, starved_passes, starved_steps, brick_requests);
    $display("%s: %0d turns, longest %0d cycles", label(), turns, longest_turn);
    if (turns < OVERFILL_MIN_TURNS) begin
      fail($sformatf("%0d turns taken, the phase needs at least %0d", turns, OVERFILL_MIN_TURNS));
    end
  endtask

  `include "bcache_fairness.svh"

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    done_o = 1'b0;
    errors_o = 0;
    errors = 0;
    trace = $test$plusargs("trace_set");
    cycle = 0;
    longest_wait = 0;
    longest_ray = -1;
    starved_passes = 0;
    starved_steps = 0;
    overfill_steps = 0;
    for (int s = 0; s < SETS; s++) next_slot[s] = 0;
    for (int s = 0; s < IND_SETS; s++) next_line[s] = 0;
    for (int e = 0; e < MAX_EPOCHS; e++) begin
      params[e] = '0;
      params[e].ind_base = TABLE_BASE[31:1];
    end
    grid_valid = 1'b0;
    grid = '0;
    slot_free_valid = 1'b0;
    slot_free = '0;
    rd_req_ready = 2'b11;
    rd_beat_valid = '0;
    rd_beat = '0;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);

    // Every case on a fresh cache, or only the one that a plusarg names
    for (case_now = 0; case_now < CASES; case_now++) begin
      int only;
      int errors_before;
      if ($value$plusargs("progress=%d", only) && only != case_now) continue;
      errors_before = errors;
      turns = 0;
      longest_turn = 0;
      longest_wait = 0;
      longest_ray = -1;
      reset_unit();
      build_pool();
      set_bounds(case_now == CASE_OVERFILL ? OVERFILL_LATENCY_MAX : BRICK_LATENCY_MAX);
      if (case_now == 0 || case_now == CASE_OVERFILL) begin
        $display("%s: T = %0d, W = %0d", label(), turn_bound, wait_bound);
      end
      unique case (case_now)
        CASE_C4: full_file_case(1'b0);
        CASE_G1: full_file_case(1'b1);
        CASE_G2: begin
          ind_evict_case();
          $display("%s: first round done by cycle %0d, the second has the line first", label(),
                   cycle);
          reset_unit();
          build_pool();
          other_line_case(1'b0);
        end
        CASE_O1: begin
          for (int trial = 0; trial < O1_TRIALS; trial++) begin
            if (trial > 0) begin
              reset_unit();
              build_pool();
            end
            double_reservation_case(trial);
          end
        end
        CASE_O2: ind_thrash_case();
        CASE_O3: error_line_case();
        CASE_O7: other_line_case(1'b1);
        CASE_OVERFILL: overfill_case();
        CASE_R1: prior_record_case();
        CASE_D5: hold_start_case();
        CASE_R3: same_line_case();
        CASE_V6: ind_write_case();
        CASE_V1: all_reserved_case();
        CASE_R2: error_request_case();
        CASE_O6: every_slot_case();
        CASE_F4: reorder_case();
        CASE_F5: dropped_pick_case();
        default: ;
      endcase
      $display("%s: done by cycle %0d with %0d errors, %0d turns, longest turn %0d cycles,",
               label(), cycle, errors - errors_before, turns, longest_turn);
      $display("%s: longest wait %0d cycles (ray %0d)", label(), longest_wait, longest_ray);
    end
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
