// ============================================================================
// bcache_scenario.sv : directed chf_bcache cases with their own cache
// ============================================================================

module bcache_scenario
  import chf_pkg::*;
#(
    parameter chf_cfg_t CFG      = CHF_CFG,
    parameter int       SCENARIO = 0
) (
    output bit done_o,
    output int errors_o
);

  // ==========================================================================
  // Cases
  // ==========================================================================

  // 0: forty rays on forty bricks of one brick set
  // 1: forty rays on forty indirection lines of one indirection set
  // 2: reservations for rays of an aborted job that stay done
  // 3: a lane on a pinned line replays for a third sub-bank entry
  // 4: a ray waiting for a way against later misses on its set
  // 5: claimers on the held set around the turn end of a leaving holder
  // 6: a ray with a live brick record whose next group waits on another brick
  // 7: the same rays on cached bricks before and after an atlas base move
  localparam int SET_THRASH = 0;
  localparam int LINE_THRASH = 1;
  localparam int DONE_RESERVATION = 2;
  localparam int PIN_REPLAY = 3;
  localparam int WAY_OWNER = 4;
  localparam int HOLDER_LEAVES = 5;
  localparam int REISSUE = 6;
  localparam int ATLAS_MOVE = 7;

  localparam int RAYS = int'(ray_slots(CFG));
  localparam int MSHRS = CFG.mshrs;
  localparam int THRASH_RAYS = 40;
  localparam int FINISH_LIMIT = 40000;

  // Memory and ray loop timing under load, which plusargs can change
  localparam int IND_LATENCY = 30;
  localparam int FREE_DELAY = 10;

  int brick_min;
  int brick_max;
  int return_min;
  int return_max;

  // Scene
  localparam logic [31:0] TABLE_BASE = 32'h0010_0000;
  localparam logic [31:0] ATLAS_BASE = 32'h0400_0000;

  // Done-reservation case: 16 held fills, a large aborted job and one ray of
  // a second job, then a few new rays once that ray has finished
  localparam int HOLDERS = MSHRS;
  localparam int LATE_RAYS = 4;
  localparam int ABORT_RAYS = RAYS - HOLDERS - 1 - LATE_RAYS - 3 < 100 ?
      RAYS - HOLDERS - 1 - LATE_RAYS - 3 : 100;
  localparam int LONE_RAY = HOLDERS + ABORT_RAYS;
  localparam int PARK_AT = 1500;
  localparam int ABORT_AT = 2500;
  localparam int RELEASE_AT = 3500;
  localparam int ABORT_FREE_AT = 30000;

  // Pin and way-owner cases: holders take every way of brick set 0 but one
  // (case 3) or all of them (case 4) with fills held in memory
  localparam int WAYS = CFG.cache_ways;
  localparam int PIN_HOLDERS = WAYS - 1;
  localparam int PIN_PRELOAD = PIN_HOLDERS;
  localparam int PIN_RAY = PIN_HOLDERS + 2;
  localparam int PIN_BLOCKED = PIN_RAY + 1;
  localparam int PIN_RAYS = PIN_BLOCKED + 1;
  localparam int PIN_RELEASE_LIMIT = 20000;
  localparam int LINE_INDEX = 8;
  localparam int BLOCKED_INDEX = 9;
  localparam int FIRST_INDEX = 10;
  localparam int SECOND_INDEX = 11;
  localparam int OWNER_HOLDERS = WAYS;
  localparam int OWNER_LATE = 12;
  localparam int OWNER_RAY = OWNER_HOLDERS + OWNER_LATE;
  localparam int OWNER_RAYS = OWNER_RAY + 1;
  localparam int OWNER_BLOCK_AT = 1500;
  localparam int OWNER_BLOCK_LIMIT = 4000;
  localparam int OWNER_RELEASE_DELAY = 1000;
  localparam int OWNER_RELEASE_GAP = 600;

  // Leaving-holder case: fills held for every way of indirection set 0. The
  // priority ray blocks there before its turn, blocks again in its first
  // group of the turn and is aborted once the ways are back, and one claimer
  // a cycle looks up the held set around its FINISH pass.
  localparam int LEAVE_HOLDERS = CFG.ind_ways;
  localparam int LEAVE_OWNER = LEAVE_HOLDERS + 1;
  localparam int LEAVE_CLAIMER = LEAVE_OWNER + 1;
  localparam int LEAVE_EARLY = 4;
  localparam int LEAVE_LATE = 5;
  localparam int LEAVE_CLAIMERS = LEAVE_EARLY + LEAVE_LATE;
  localparam int LEAVE_RAYS = LEAVE_CLAIMER + LEAVE_CLAIMERS;
  localparam int LEAVE_FIRST_RETURN = 100;
  localparam int LEAVE_RETURN_AT = RELEASE_AT + 500;
  localparam int LEAVE_FINISH_AT = LEAVE_RETURN_AT + 20;

  // A pass reaches the line allocation stage in the cycle that the bench
  // sees three cycles after its issue, and the turn ends there for a FINISH
  localparam int LEAVE_LOOKUP = 3;
  localparam int LEAVE_WAKE_SLACK = 2;

  // Reissue case: one ray whose groups after the first are two passes, the
  // first on entry 16 and the second on entry 0, each on its own indirection
  // line and brick, with both brick fills held until the release
  localparam int REISSUE_RAY = 0;
  localparam int REISSUE_FIRST = 0;
  localparam int REISSUE_SECOND = 16;
  localparam int REISSUE_RELEASE_AT = 3000;
  localparam int REISSUE_GROUPS = 3;

  // Atlas-move case: eight rays on eight bricks of distinct sets, in three
  // rounds, each started with the cache idle. The second round moves the
  // base, and the third keeps it.
  localparam logic [31:0] MOVED_BASE = 32'h0800_0000;
  localparam int MOVE_RAYS = 8;
  localparam int MOVE_ROUNDS = 3;
  localparam int MOVE_SETTLE = 4;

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
  logic          [          31:0] atlas_base;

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
      .atlas_base_i      (atlas_base),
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

  // Fills held in memory, and the way-owner case's holders released so far
  bit hold_bricks;
  int released;

  function automatic string label();
    return $sformatf("scenario %0d", SCENARIO);
  endfunction

  task automatic fail(string message);
    errors++;
    $display("ERROR at cycle %0d (%s): %s", cycle, label(), message);
  endtask

  // Entry index and brick slot of each ray
  function automatic int ray_index(int r);
    unique case (SCENARIO)
      SET_THRASH: return r;
      LINE_THRASH: return 256 * r;
      PIN_REPLAY: begin
        if (r < PIN_HOLDERS) return r;
        if (r == PIN_PRELOAD) return FIRST_INDEX;
        if (r == PIN_PRELOAD + 1) return SECOND_INDEX;
        if (r == PIN_RAY) return LINE_INDEX;
        return BLOCKED_INDEX;
      end
      WAY_OWNER, ATLAS_MOVE: return r;
      HOLDER_LEAVES: return 256 * r;
      default: return r < HOLDERS ? 8 * r : 8 * ((r - HOLDERS) / 7) + 1 + (r - HOLDERS) % 7;
    endcase
  endfunction

  // Slots of one brick set are 16 apart, as a grid face stored in order
  function automatic int entry_slot(int index);
    unique case (SCENARIO)
      SET_THRASH: return CFG.cache_sets * (index + 1);
      LINE_THRASH, HOLDER_LEAVES: return index / 256 + 1;
      REISSUE: return index / 16 + 1;
      PIN_REPLAY: begin
        // Sets WAYS-1 and 2*WAYS-1 put the first way of each on the sub-bank
        // of the last way of set 0
        if (index == FIRST_INDEX) return CFG.cache_sets * 2 + WAYS - 1;
        if (index == SECOND_INDEX) return CFG.cache_sets * 3 + 2 * WAYS - 1;
        return CFG.cache_sets * (index + 1);
      end
      WAY_OWNER: return CFG.cache_sets * (index + 1);
      ATLAS_MOVE: return 300 + 7 * index;
      default: return index % 8 == 0 ? index / 8 + 1 : 300 + index;
    endcase
  endfunction

  // Fills held in memory until the case releases them
  function automatic bit held_slot(int slot);
    unique case (SCENARIO)
      DONE_RESERVATION, REISSUE: return hold_bricks;
      PIN_REPLAY: begin
        return hold_bricks && slot % CFG.cache_sets == 0 && slot / CFG.cache_sets <= PIN_HOLDERS;
      end
      WAY_OWNER: begin
        for (int h = released; h < OWNER_HOLDERS; h++) begin
          if (slot == entry_slot(h)) return 1'b1;
        end
        return 1'b0;
      end
      default: return 1'b0;
    endcase
  endfunction

  // A brick at the moved base differs from the brick of its slot at the first
  function automatic logic [7:0] brick_byte(int slot, logic [31:0] base);
    return 8'(slot * 37 + 11) ^ base[31:24] ^ ATLAS_BASE[31:24];
  endfunction

  function automatic logic [31:0] brick_base(logic [31:0] address);
    return address >= MOVED_BASE ? MOVED_BASE : ATLAS_BASE;
  endfunction

  function automatic logic [DATA_W-1:0] line_image(logic [31:0] address);
    logic [DATA_W-1:0] line;
    for (int e = 0; e < 16; e++) begin
      int index;
      index = int'(({address[31:5], 5'd0} - TABLE_BASE) >> 1) + e;
      line[16*e+:16] = {1'b1, 15'(entry_slot(index))};
    end
    return line;
  endfunction

  // ==========================================================================
  // Memory model
  // ==========================================================================

  typedef struct {
    int tag;
    int ready;
    int beats;
    int next;
    int slot;
    logic [31:0] addr;
  } response_t;

  response_t responses      [2] [$];
  int        current        [2];
  int        brick_requests;
  bit        hold_lines;
  int        line_requests;
  int        late_at;
  int        request_order  [$];

  // Atlas-move case: the round, the cycle of the move, and the brick reads
  // at the moved base and at the first base after the move
  int        move_round;
  int        move_at;
  int        round_requests;
  int        moved_requests;
  int        stale_requests;

  task automatic accept_request(int port, mem_rd_req_t request);
    response_t response;
    response.tag  = int'(request.tag);
    response.next = 0;
    response.addr = request.addr;
    if (port == 0) begin
      response.beats = BRICK_BEATS;
      response.slot  = int'((request.addr - brick_base(request.addr)) >> 9);
      response.ready = cycle + $urandom_range(brick_min, brick_max);
      brick_requests++;
      request_order.push_back(response.slot);
      if (brick_base(request.addr) == MOVED_BASE) moved_requests++;
      else if (move_round > 0) stale_requests++;
    end else begin
      response.beats = 1;
      response.slot  = 0;
      line_requests++;
      if (SCENARIO == HOLDER_LEAVES) begin
        int k;
        k = int'((request.addr - TABLE_BASE) >> 9) - LEAVE_CLAIMER;
        if (k >= 0 && k < LEAVE_CLAIMERS && claimer_read[k] < 0) claimer_read[k] = cycle;
      end
      response.ready = cycle + IND_LATENCY;
    end
    responses[port].push_back(response);
  endtask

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

  ray_state_e ray_state      [          RAYS];
  bit         ray_flag       [          RAYS];
  bit         ray_served     [          RAYS];
  bit         ray_park       [          RAYS];
  bit         ray_abort      [          RAYS];
  bit         ray_used       [          RAYS];
  int         ray_return     [          RAYS];
  int         ray_free       [          RAYS];
  int         ray_done       [          RAYS];
  int         ray_issue_at   [          RAYS];
  int         pointer;

  // Write-backs of the leaving-holder case, one a cycle
  writeback_t back_queue     [             $];

  // Pin case: the ray's pass after its wake-up carries the two lines that
  // take both entries of the sub-bank ahead of the pinned line
  int         pin_step;
  bit         pin_woken;
  bit         pin_checked;
  bit         pin_admitted;
  int         issued_index   [          RAYS] [LANES];

  // Two-pass groups: lanes of the second pass, the outcome of the first and
  // the ray whose second pass issues in the next cycle
  int         issued_second  [          RAYS] [LANES];
  bit         first_served   [          RAYS];
  bit         first_park     [          RAYS];
  int         second_ray;

  // Reissue case: groups issued by the ray and those issued while its brick
  // fills were held
  int         reissue_step;
  int         reissue_groups;

  // Leaving-holder case: the turn seen at the probe, the holder's finish
  // issue, and each claimer's issues, wake-up and line read
  bit         turn_held;
  int         turn_slot;
  int         owner_groups;
  int         turn_group_at;
  int         turn_end_at;
  int         finish_at;
  int         claimer_issue  [LEAVE_CLAIMERS];
  int         claimer_again  [LEAVE_CLAIMERS];
  int         claimer_woken  [LEAVE_CLAIMERS];
  int         claimer_read   [LEAVE_CLAIMERS];

  function automatic int return_delay(int r);
    if (SCENARIO == PIN_REPLAY && r == PIN_RAY && pin_step == 1) return 300;
    if (SCENARIO == PIN_REPLAY && r == PIN_BLOCKED) return 20;
    if (SCENARIO == HOLDER_LEAVES && r == LEAVE_OWNER && !ray_abort[r]) begin
      return owner_groups == 1 ? LEAVE_FIRST_RETURN : LEAVE_RETURN_AT - cycle;
    end
    return $urandom_range(return_min, return_max);
  endfunction

  // The pass after the wake-up must replay its pinned lane for the third
  // entry, and the next pass must still hit the line
  task automatic check_pin_pass(sample_pass_t pass);
    if (pin_step == 1) begin
      if (pass.lane[0].outcome != LANE_SAMPLE || pass.lane[1].outcome != LANE_SAMPLE ||
          pass.lane[2].outcome != LANE_PENDING) begin
        fail("setup: the pinned lane did not replay behind two entries of its sub-bank");
      end
    end else if (pin_step == 2 && !pin_checked) begin
      pin_checked = 1'b1;
      hold_bricks = 1'b0;
      if (pass.lane[0].outcome != LANE_SAMPLE) begin
        fail("the pinned line was lost while its lane replayed");
      end
    end
  endtask

  function automatic int lane_index(int r, int l, bit second = 1'b0);
    if (SCENARIO == REISSUE) begin
      if (l != 0) return -1;
      return reissue_step > 0 && !second ? REISSUE_SECOND : REISSUE_FIRST;
    end
    if (SCENARIO == PIN_REPLAY && r == PIN_RAY && pin_step == 1) begin
      if (l == 0) return FIRST_INDEX;
      if (l == 1) return SECOND_INDEX;
      if (l == 2) return LINE_INDEX;
      return -1;
    end
    return l == 0 ? ray_index(r) : -1;
  endfunction

  function automatic bit two_passes(int r);
    return SCENARIO == REISSUE && reissue_step > 0 && !ray_abort[r];
  endfunction

  function automatic grid_pass_t build_pass(int r, bit second = 1'b0);
    grid_pass_t pass;
    pass = '0;
    pass.side.kind = ray_abort[r] ? PASS_FINISH : ray_used[r] ? PASS_REPLAY : PASS_STEP;
    pass.side.slot = slot_t'(r);
    pass.side.group_first = !second;
    pass.side.group_last = second || !two_passes(r);
    pass.side.group_mask = two_passes(r) ? 8'h11 : 8'h1;
    pass.floor = fix_t'(32'h7fff_ffff);
    if (!ray_abort[r]) begin
      for (int l = 0; l < LANES; l++) begin
        if (lane_index(r, l, second) >= 0) begin
          pass.lane[l].valid = 1'b1;
          pass.lane[l].ind_index = 24'(lane_index(r, l, second));
          pass.lane[l].margin = fix_t'(32'h0001_0000);
          pass.lane[l].dist_scale = dscale_t'(16'h1000);
        end
      end
    end
    return pass;
  endfunction

  task automatic admit(int first, int count);
    for (int r = first; r < first + count; r++) begin
      ray_state[r] = RAY_READY;
      ray_used[r] = 1'b0;
      ray_abort[r] = 1'b0;
      ray_flag[r] = 1'b0;
      ray_done[r] = -1;
      ray_issue_at[r] = 0;
    end
  endtask

  function automatic bit all_done(int first, int count);
    for (int r = first; r < first + count; r++) begin
      if (ray_done[r] < 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit all_free(int first, int count);
    for (int r = first; r < first + count; r++) begin
      if (ray_done[r] < 0 || ray_state[r] != RAY_FREE) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Atlas-move case: a round ends with its rays freed and the cache idle.
  // Every ray of the first round misses. After the move every brick must be
  // read again at the moved base and none at the first, and with the base
  // kept no brick is read. The indirection line is read once in all rounds.
  task automatic end_move_round();
    unique case (move_round)
      0: begin
        if (brick_requests != MOVE_RAYS) fail($sformatf("setup: %0d bricks read", brick_requests));
        if (dut.brick_tag_valid == '0) fail("setup: no brick line cached before the move");
      end
      1: begin
        if (moved_requests != MOVE_RAYS) begin
          fail($sformatf(
               "%0d bricks read at the moved base, expected %0d", moved_requests, MOVE_RAYS));
        end
        if (stale_requests != 0) begin
          fail($sformatf("%0d bricks read at the first base after the move", stale_requests));
        end
      end
      default: begin
        if (brick_requests != round_requests) begin
          fail($sformatf("%0d bricks read again with the base kept", brick_requests - round_requests
               ));
        end
        if (line_requests != 1) fail($sformatf("%0d indirection line reads", line_requests));
      end
    endcase
    round_requests = brick_requests;
  endtask

  // The first fill read after the held ones is for the ray that blocked
  // first, although the later rays are issued ahead of it at every wake-up
  task automatic check_owner_order();
    int expected;
    expected = entry_slot(OWNER_RAY);
    if (request_order.size() <= OWNER_HOLDERS) begin
      fail("no fill read after the held ones");
    end else if (request_order[OWNER_HOLDERS] != expected) begin
      fail($sformatf(
           "slot %0d was read before slot %0d of the first ray waiting for a way",
           request_order[OWNER_HOLDERS],
           expected
           ));
    end
  endtask

  // The holder's block in its first group of the turn sets the hold, and the
  // turn ends when its FINISH pass reaches the line allocation stage. A
  // claimer that looks up the set before then must not take a way there, and
  // one that blocked must be woken by the end of the hold.
  task automatic check_leave();
    bit early;
    bit late;
    early = 1'b0;
    late  = 1'b0;
    if (finish_at < 0) begin
      fail("setup: the priority ray never finished");
      return;
    end
    if (turn_end_at != finish_at + LEAVE_LOOKUP) begin
      fail($sformatf(
           "the turn of slot %0d ended in cycle %0d, its FINISH pass allocated in %0d",
           LEAVE_OWNER,
           turn_end_at,
           finish_at + LEAVE_LOOKUP
           ));
      return;
    end
    for (int k = 0; k < LEAVE_CLAIMERS; k++) begin
      int lookup;
      bit allocated;
      lookup = claimer_issue[k] + LEAVE_LOOKUP;
      allocated = claimer_read[k] >= 0 &&
          (claimer_again[k] < 0 || claimer_read[k] < claimer_again[k]);
      if (lookup == turn_end_at - 1) early = 1'b1;
      if (lookup == turn_end_at + 1) late = 1'b1;
      if (lookup < turn_end_at && allocated) begin
        fail($sformatf(
             "claimer %0d allocated in the held set in cycle %0d, before the turn ended in %0d",
             LEAVE_CLAIMER + k,
             lookup,
             turn_end_at
             ));
      end
      if (lookup < turn_end_at && !allocated &&
          (claimer_woken[k] < 0 || claimer_woken[k] > turn_end_at + LEAVE_WAKE_SLACK)) begin
        fail($sformatf(
             "claimer %0d blocked in cycle %0d and was woken in %0d, the turn ended in %0d",
             LEAVE_CLAIMER + k,
             lookup,
             claimer_woken[k],
             turn_end_at
             ));
      end
    end
    if (!early || !late) begin
      fail($sformatf("setup: no claimer allocated next to cycle %0d of the turn end", turn_end_at));
    end
  endtask

  // ==========================================================================
  // Cycle model
  // ==========================================================================

  initial begin
    errors = 0;
    cycle = 0;
    pointer = 0;
    brick_requests = 0;
    current = '{-1, -1};
    hold_bricks = SCENARIO == DONE_RESERVATION || SCENARIO == PIN_REPLAY || SCENARIO == REISSUE;
    released = 0;
    late_at = -1;
    pin_step = 0;
    pin_woken = 1'b0;
    pin_checked = 1'b0;
    pin_admitted = 1'b0;
    hold_lines = SCENARIO == HOLDER_LEAVES;
    line_requests = 0;
    turn_held = 1'b0;
    turn_slot = -1;
    owner_groups = 0;
    turn_group_at = -1;
    turn_end_at = -1;
    finish_at = -1;
    for (int k = 0; k < LEAVE_CLAIMERS; k++) begin
      claimer_issue[k] = -1;
      claimer_again[k] = -1;
      claimer_woken[k] = -1;
      claimer_read[k]  = -1;
    end
    second_ray = -1;
    reissue_step = 0;
    reissue_groups = 0;
    atlas_base = ATLAS_BASE;
    move_round = 0;
    move_at = -1;
    round_requests = 0;
    moved_requests = 0;
    stale_requests = 0;
    if (!$value$plusargs("brick_min=%d", brick_min)) brick_min = 100;
    if (!$value$plusargs("brick_max=%d", brick_max)) brick_max = 300;
    if (!$value$plusargs("return_min=%d", return_min)) return_min = 40;
    if (!$value$plusargs("return_max=%d", return_max)) return_max = 400;
    for (int r = 0; r < RAYS; r++) begin
      ray_state[r] = RAY_FREE;
      ray_done[r]  = -1;
      ray_free[r]  = 0;
    end
    for (int e = 0; e < MAX_EPOCHS; e++) begin
      params[e] = '0;
      params[e].ind_base = TABLE_BASE[31:1];
    end
    grid_valid = 1'b0;
    grid = '0;
    slot_free_valid = 1'b0;
    slot_free = '0;
    writeback_valid = 1'b0;
    writeback = '0;
    rd_req_ready = 2'b11;
    rd_beat_valid = '0;
    rd_beat = '0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

  initial begin
    done_o   = 1'b0;
    errors_o = 0;
    wait (rst_n);
    unique case (SCENARIO)
      DONE_RESERVATION: admit(0, HOLDERS);
      PIN_REPLAY: admit(0, PIN_RAY);
      WAY_OWNER: admit(0, OWNER_HOLDERS);
      HOLDER_LEAVES: admit(1, LEAVE_HOLDERS);
      REISSUE: admit(REISSUE_RAY, 1);
      ATLAS_MOVE: admit(0, MOVE_RAYS);
      default: admit(0, THRASH_RAYS);
    endcase
    forever begin
      @(posedge clk);
      cycle++;

      // Turn probe, with the holder's slot taken in the cycle before the end
      if (SCENARIO == HOLDER_LEAVES) begin
        if (stat.turn_end && turn_held && turn_slot == LEAVE_OWNER && turn_end_at < 0) begin
          turn_end_at = cycle;
        end
        if (stat.turn_end) turn_held = 1'b0;
        if (stat.turn_start) turn_held = 1'b1;
        turn_slot = turn_held ? int'(stat.turn_slot) : -1;
      end

      // Pass outcomes
      if (sample_valid && sample.side.kind != PASS_TOKEN) begin
        int r;
        bit served;
        r = int'(sample.side.slot);
        if (ray_state[r] != RAY_FLIGHT) fail($sformatf("ray %0d returned while not in flight", r));
        served = 1'b1;
        if (sample.side.kind != PASS_FINISH) begin
          for (int l = 0; l < LANES; l++) begin
            int index;
            index = sample.side.group_first ? issued_index[r][l] : issued_second[r][l];
            if (index < 0) continue;
            unique case (sample.lane[l].outcome)
              LANE_SAMPLE: begin
                for (int b = 0; b < 8; b++) begin
                  if (sample.lane[l].sample[b] != brick_byte(entry_slot(index), atlas_base)) begin
                    fail($sformatf("ray %0d lane %0d read another brick", r, l));
                    break;
                  end
                end
              end
              LANE_PENDING: served = 1'b0;
              default: begin
                fail($sformatf("ray %0d lane %0d outcome %s", r, l, sample.lane[l].outcome.name()));
              end
            endcase
          end
          if (SCENARIO == PIN_REPLAY && r == PIN_RAY) check_pin_pass(sample);
        end
        if (!sample.side.group_last) begin
          first_served[r] = served;
          first_park[r]   = sample.park;
        end else begin
          ray_served[r] = served && (sample.side.group_first || first_served[r]);
          ray_park[r]   = sample.park || (!sample.side.group_first && first_park[r]);
          ray_return[r] = cycle + return_delay(r);
        end
      end

      // Wake-ups, then returns, so a wake in the return cycle is kept
      if (wake_valid && wake_mask[PIN_RAY] && SCENARIO == PIN_REPLAY && pin_admitted) begin
        pin_woken = 1'b1;
      end
      if (wake_valid && SCENARIO == HOLDER_LEAVES) begin
        for (int k = 0; k < LEAVE_CLAIMERS; k++) begin
          if (wake_mask[LEAVE_CLAIMER+k] && claimer_issue[k] >= 0 && claimer_again[k] < 0 &&
              claimer_woken[k] < 0) begin
            claimer_woken[k] = cycle;
          end
        end
      end
      if (wake_valid) begin
        for (int r = 0; r < RAYS; r++) begin
          if (wake_mask[r] && ray_state[r] == RAY_PARKED) ray_state[r] = RAY_READY;
          else if (wake_mask[r] && ray_state[r] == RAY_FLIGHT) ray_flag[r] = 1'b1;
        end
      end

      for (int r = 0; r < RAYS; r++) begin
        if (ray_state[r] == RAY_FLIGHT && ray_return[r] == cycle) begin
          writeback_t back;
          back = '0;
          back.slot = slot_t'(r);
          if (ray_served[r] || ray_abort[r]) begin
            ray_state[r] = RAY_DONE;
            ray_done[r]  = cycle;
            ray_free[r]  = cycle + FREE_DELAY;
            if (SCENARIO == DONE_RESERVATION && r >= HOLDERS && r < LONE_RAY) begin
              ray_free[r] = ABORT_FREE_AT;
            end
            back.action = WB_DONE;
            back.step_done = !ray_abort[r];
          end else if (ray_park[r] && !ray_flag[r]) begin
            ray_state[r] = RAY_PARKED;
            back.action  = WB_PARK;
            back.pending = 8'h1;
          end else begin
            ray_state[r] = RAY_READY;
            back.action  = ray_park[r] ? WB_PARK : WB_REPLAY;
            back.pending = 8'h1;
          end
          ray_flag[r] = 1'b0;
          if (SCENARIO == HOLDER_LEAVES) back_queue.push_back(back);
        end
      end

      writeback_valid <= 1'b0;
      if (back_queue.size() > 0) begin
        writeback <= back_queue.pop_front();
        writeback_valid <= 1'b1;
      end

      // Slot frees, one per cycle
      slot_free_valid <= 1'b0;
      for (int r = 0; r < RAYS; r++) begin
        if (ray_state[r] == RAY_DONE && ray_free[r] <= cycle) begin
          ray_state[r] = RAY_FREE;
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
            bit held;
            held = p == 0 ? held_slot(responses[p][i].slot) : hold_lines;
            if (responses[p][i].ready <= cycle && !held) begin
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
          beat.error = 1'b0;
          if (p == 0)
            beat.data = {DATA_W / 8{brick_byte(response.slot, brick_base(response.addr))}};
          else beat.data = line_image(response.addr);
          rd_beat[p] <= beat;
          rd_beat_valid[p] <= 1'b1;
        end
      end

      // Done-reservation case: park the large job and the lone ray behind
      // the held fills, abort the large job, then release the fills
      if (SCENARIO == DONE_RESERVATION) begin
        if (cycle == PARK_AT) begin
          if (brick_requests != HOLDERS) fail($sformatf("%0d fills held", brick_requests));
          admit(HOLDERS, ABORT_RAYS + 1);
        end
        if (cycle == ABORT_AT) begin
          for (int r = HOLDERS; r < LONE_RAY; r++) begin
            if (ray_state[r] != RAY_PARKED) fail($sformatf("ray %0d not parked at the abort", r));
            ray_abort[r] = 1'b1;
            if (ray_state[r] == RAY_PARKED) ray_state[r] = RAY_READY;
          end
          if (ray_state[LONE_RAY] != RAY_PARKED) fail("lone ray not parked at the abort");
        end
        if (cycle == RELEASE_AT) hold_bricks = 1'b0;
        if (ray_done[LONE_RAY] >= 0 && ray_done[LONE_RAY] == cycle - 1) begin
          admit(LONE_RAY + 1, LATE_RAYS);
        end
      end

      // Pin case: the pin ray misses the last way of set 0 once the other
      // ways are held, and a ray blocked on the set waits for that way
      if (SCENARIO == PIN_REPLAY) begin
        if (cycle == PARK_AT) begin
          if (brick_requests != PIN_HOLDERS + 2) fail($sformatf("%0d fills", brick_requests));
          if (!all_done(PIN_PRELOAD, 2)) fail("preloaded lines not read");
          admit(PIN_RAY, 1);
          pin_admitted = 1'b1;
        end
        if (pin_admitted && brick_requests == PIN_HOLDERS + 3 &&
            ray_state[PIN_BLOCKED] == RAY_FREE && ray_done[PIN_BLOCKED] < 0) begin
          admit(PIN_BLOCKED, 1);
        end
      end

      // Way-owner case: every way of set 0 held, the ray under test blocks
      // first, later rays block behind it, then the fills are released
      if (SCENARIO == WAY_OWNER) begin
        if (cycle == OWNER_BLOCK_AT) begin
          if (brick_requests != OWNER_HOLDERS) fail($sformatf("%0d fills held", brick_requests));
          admit(OWNER_RAY, 1);
        end
        // The later rays start once the ray under test waits for a way
        if (late_at < 0 && cycle > OWNER_BLOCK_AT && dut.u_waiters.way_q[OWNER_RAY]) begin
          late_at = cycle;
          admit(OWNER_HOLDERS, OWNER_LATE);
        end
        if (late_at < 0 && cycle == OWNER_BLOCK_LIMIT) begin
          fail("setup: the ray under test never waited for a way");
          late_at = cycle;
        end
        if (late_at >= 0 && cycle >= late_at + OWNER_RELEASE_DELAY &&
            (cycle - late_at - OWNER_RELEASE_DELAY) % OWNER_RELEASE_GAP == 0 &&
            released < OWNER_HOLDERS) begin
          released++;
        end
      end

      // Leaving-holder case: the priority ray blocks on the held set, the
      // holders finish, the fills return while it is in flight, and it is
      // aborted at its next return
      if (SCENARIO == HOLDER_LEAVES) begin
        if (cycle == PARK_AT) begin
          if (line_requests != LEAVE_HOLDERS) fail($sformatf("%0d line fills held", line_requests));
          admit(LEAVE_OWNER, 1);
        end
        if (cycle == ABORT_AT) begin
          if (!turn_held || turn_slot != LEAVE_OWNER || ray_served[LEAVE_OWNER] ||
              !ray_park[LEAVE_OWNER] || turn_group_at < 0) begin
            fail($sformatf(
                 "setup: the blocked ray does not hold the turn (held %0b by %0d, %0d groups)",
                 turn_held,
                 turn_slot,
                 owner_groups
                 ));
          end
          for (int r = 1; r <= LEAVE_HOLDERS; r++) begin
            if (ray_state[r] != RAY_PARKED) fail($sformatf("ray %0d not parked at the abort", r));
            ray_abort[r] = 1'b1;
            if (ray_state[r] == RAY_PARKED) ray_state[r] = RAY_READY;
          end
        end
        if (cycle == RELEASE_AT) hold_lines = 1'b0;
        if (ray_state[LEAVE_OWNER] == RAY_READY && turn_group_at >= 0) begin
          ray_abort[LEAVE_OWNER] = 1'b1;
        end

        // The claimers' first issues straddle the holder's FINISH issue
        if (cycle == LEAVE_RETURN_AT) begin
          admit(LEAVE_CLAIMER, LEAVE_CLAIMERS);
          ray_issue_at[LEAVE_OWNER] = LEAVE_FINISH_AT;
          for (int k = 0; k < LEAVE_CLAIMERS; k++) begin
            ray_issue_at[LEAVE_CLAIMER+k] = LEAVE_FINISH_AT - LEAVE_EARLY + k;
            if (k >= LEAVE_EARLY) ray_issue_at[LEAVE_CLAIMER+k]++;
          end
        end
      end

      // Reissue case: the ray takes a brick record on entry 0 and is woken by
      // the fill of entry 16's line, then waits on entry 16's brick as well.
      // Until the release it issues only its first three groups.
      if (SCENARIO == REISSUE && cycle == REISSUE_RELEASE_AT) begin
        if (brick_requests != 2) fail($sformatf("setup: %0d brick fills held", brick_requests));
        if (!dut.u_waiters.u_records.held_q[0][REISSUE_RAY])
          fail("setup: the ray holds no brick record");
        if (reissue_groups != REISSUE_GROUPS) begin
          fail($sformatf(
               "the ray issued %0d groups while its brick fills were held, expected %0d",
               reissue_groups,
               REISSUE_GROUPS
               ));
        end
        hold_bricks = 1'b0;
      end

      // Issue, one pass per cycle, round-robin over ready rays. The way-owner
      // case issues the lowest ready slot first, so the ray under test, in
      // the highest slot, is the last of every group that is woken together.
      grid_valid <= 1'b0;
      if (second_ray >= 0) begin
        grid <= build_pass(second_ray, 1'b1);
        for (int l = 0; l < LANES; l++)
        issued_second[second_ray][l] = lane_index(second_ray, l, 1'b1);
        grid_valid <= 1'b1;
        second_ray = -1;
      end else
        for (int k = 0; k < RAYS; k++) begin
          int r;
          r = SCENARIO == WAY_OWNER || SCENARIO == HOLDER_LEAVES ? k : (pointer + k) % RAYS;
          if (ray_state[r] == RAY_READY && ray_issue_at[r] <= cycle) begin
            if (SCENARIO == PIN_REPLAY && r == PIN_RAY) begin
              pin_step = pin_step == 0 && !pin_woken ? 0 : pin_step + 1;
              if (pin_step > 2) pin_step = 2;
            end
            if (SCENARIO == HOLDER_LEAVES && r == LEAVE_OWNER && ray_abort[r]) finish_at = cycle;
            if (SCENARIO == HOLDER_LEAVES && r == LEAVE_OWNER && !ray_abort[r]) begin
              owner_groups++;
              if (owner_groups == 2) begin
                if (!turn_held || turn_slot != LEAVE_OWNER) begin
                  fail("setup: the blocked ray issued its second group without the turn");
                end else begin
                  turn_group_at = cycle;
                end
              end
            end
            if (SCENARIO == HOLDER_LEAVES && r >= LEAVE_CLAIMER) begin
              if (claimer_issue[r-LEAVE_CLAIMER] < 0) claimer_issue[r-LEAVE_CLAIMER] = cycle;
              else if (claimer_again[r-LEAVE_CLAIMER] < 0) claimer_again[r-LEAVE_CLAIMER] = cycle;
            end
            grid <= build_pass(r);
            for (int l = 0; l < LANES; l++) issued_index[r][l] = lane_index(r, l);
            grid_valid <= 1'b1;
            if (two_passes(r)) second_ray = r;
            if (SCENARIO == REISSUE && r == REISSUE_RAY) begin
              if (cycle < REISSUE_RELEASE_AT) reissue_groups++;
              reissue_step++;
            end
            ray_state[r] = RAY_FLIGHT;
            ray_served[r] = 1'b0;
            ray_park[r] = 1'b0;
            ray_return[r] = -1;
            ray_used[r] = 1'b1;
            pointer = (r + 1) % RAYS;
            break;
          end
        end

      // End of the case
      if (SCENARIO == DONE_RESERVATION) begin
        if (all_done(0, LONE_RAY + 1 + LATE_RAYS) && ray_done[LONE_RAY+1] >= 0) begin
          $display("%s: lone ray done at cycle %0d, late rays by cycle %0d", label(),
                   ray_done[LONE_RAY], cycle);
          break;
        end
        if (cycle == ABORT_FREE_AT) begin
          fail("rays of the second job did not finish while the aborted rays stayed done");
          break;
        end
      end else if (SCENARIO == HOLDER_LEAVES) begin
        if (all_done(1, LEAVE_RAYS - 1) || cycle == FINISH_LIMIT) begin
          check_leave();
          if (cycle == FINISH_LIMIT) fail("rays of the case did not finish");
          else
            $display(
                "%s: done by cycle %0d, turn group at %0d, FINISH at %0d, turn end at %0d",
                label(),
                cycle,
                turn_group_at,
                finish_at,
                turn_end_at
            );
          break;
        end
      end else if (SCENARIO == PIN_REPLAY || SCENARIO == WAY_OWNER || SCENARIO == REISSUE) begin
        if (all_done(
                0, SCENARIO == PIN_REPLAY ? PIN_RAYS : SCENARIO == REISSUE ? 1 : OWNER_RAYS
            )) begin
          if (SCENARIO == PIN_REPLAY && !pin_checked) fail("pinned lane never replayed");
          if (SCENARIO == WAY_OWNER) check_owner_order();
          $display("%s: done by cycle %0d", label(), cycle);
          break;
        end
        if (cycle == FINISH_LIMIT) begin
          fail("rays of the case did not finish");
          break;
        end
      end else if (SCENARIO == ATLAS_MOVE) begin
        if (move_at >= 0 && cycle == move_at + MOVE_SETTLE && dut.brick_tag_valid != '0) begin
          fail($sformatf("brick lines still valid %0d cycles after the move", MOVE_SETTLE));
        end
        if (all_free(0, MOVE_RAYS) && idle) begin
          end_move_round();
          move_round++;
          if (move_round == MOVE_ROUNDS) begin
            $display("%s: done by cycle %0d, %0d bricks read", label(), cycle, brick_requests);
            break;
          end
          if (move_round == 1) move_at = cycle;
          atlas_base <= MOVED_BASE;
          admit(0, MOVE_RAYS);
        end
        if (cycle == FINISH_LIMIT) begin
          fail($sformatf("round %0d of the case did not finish", move_round));
          break;
        end
      end else begin
        if (all_done(0, THRASH_RAYS)) begin
          $display("%s: %0d rays on one set done by cycle %0d", label(), THRASH_RAYS, cycle);
          break;
        end
        if (cycle == FINISH_LIMIT) begin
          int count;
          count = 0;
          for (int r = 0; r < THRASH_RAYS; r++) if (ray_done[r] >= 0) count++;
          fail($sformatf(
               "%0d of %0d rays on one set done after %0d cycles", count, THRASH_RAYS, cycle));
          break;
        end
      end
    end
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
