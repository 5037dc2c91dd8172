// ============================================================================
// tb_bcache.sv : chf_bcache unit testbench with a ray and memory model
// ============================================================================

module tb_bcache;
  import chf_pkg::*;

  // ==========================================================================
  // Test sizes
  // ==========================================================================

  localparam chf_cfg_t CFG = CHF_CFG;
  localparam int RAYS = int'(ray_slots(CFG));
  localparam int MSHRS = CFG.mshrs;
  localparam int RAY_W = $clog2(RAYS);

  localparam int TRAFFIC_CYCLES = 90000;
  localparam int DRAIN_LIMIT = 20000;
  localparam int PARK_LIMIT = 6000;
  localparam int PHASE_CYCLES = 7000;

  // Scene: two double-buffered indirection tables and an atlas of bricks
  localparam int TABLE_ENTRIES = 1024;
  localparam logic [31:0] TABLE_BASE[2] = '{32'h0010_0000, 32'h0010_8000};
  localparam logic [31:0] ATLAS_BASE = 32'h0400_0000;
  localparam int SHARED_SLOTS = 96;
  localparam int OWN_SLOTS = 96;
  localparam int ATLAS_SLOTS = SHARED_SLOTS + 2 * OWN_SLOTS;
  localparam int HOT_SLOTS = 20;

  // Stage of the brick lookup after the pass enters, from the cache design
  localparam int AT_BRICK_LOOKUP = 5;
  // Cycles from a brick beat at the port to the fill head register
  localparam int FILL_HEAD_DELAY = 2;
  localparam int HOT_ENTRIES = 192;

  // Directed start: one ray on four cold bricks, then a burst on one set
  localparam int BURST_START = 400;
  localparam int BURST_END = 900;
  localparam int BURST_RAYS = 12;

  // Directed end: one brick of epoch 0 whose fill is held across a commit
  // that invalidates it, so the next miss needs a second MSHR beside it
  localparam int POISON_SLOT = SHARED_SLOTS + OWN_SLOTS - 1;
  localparam int POISON_ENTRY = TABLE_ENTRIES - 1;
  localparam int POISON_HOLD = 3000;
  localparam int POISON_LATENCY = 20;
  localparam int POISON_LIMIT = 12000;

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
  inval_entry_t                   token_inval;
  logic                           token_done_valid;
  token_done_t                    token_done;
  logic                           wake_valid;
  logic          [      RAYS-1:0] wake_mask;
  logic                           slot_free_valid;
  slot_t                          slot_free;
  logic          [           1:0] rd_req_valid;
  logic          [           1:0] rd_req_ready;
  mem_rd_req_t   [           1:0] rd_req;
  logic          [           1:0] rd_beat_valid;
  logic          [           1:0] rd_beat_ready;
  mem_rd_beat_t  [           1:0] rd_beat;
  bcache_stat_t                   stat;
  logic                           idle;
  inval_entry_t  [    INVALS-1:0] inval_list;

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
      .token_inval_i     (token_inval),
      .token_done_valid_o(token_done_valid),
      .token_done_o      (token_done),
      .wake_valid_o      (wake_valid),
      .wake_mask_o       (wake_mask),
      .slot_free_valid_i (slot_free_valid),
      .slot_free_i       (slot_free),
      .writeback_valid_i (1'b0),
      .writeback_i       ('0),
      .rd_req_valid_o    (rd_req_valid),
      .rd_req_ready_i    (rd_req_ready),
      .rd_req_o          (rd_req),
      .rd_beat_valid_i   (rd_beat_valid),
      .rd_beat_ready_o   (rd_beat_ready),
      .rd_beat_i         (rd_beat),
      .stat_o            (stat),
      .idle_o            (idle)
  );

  // Directed cases, each on a cache of its own
  bit ind_beat_held;
  bit set_thrash_done;
  bit line_thrash_done;
  bit done_reservation_done;
  bit pin_replay_done;
  bit way_owner_done;
  bit holder_leaves_done;
  bit reissue_done;
  bit atlas_move_done;
  int set_thrash_errors;
  int line_thrash_errors;
  int done_reservation_errors;
  int pin_replay_errors;
  int way_owner_errors;
  int holder_leaves_errors;
  int reissue_errors;
  int atlas_move_errors;

  bcache_scenario #(
      .CFG     (CFG),
      .SCENARIO(0)
  ) u_set_thrash (
      .done_o  (set_thrash_done),
      .errors_o(set_thrash_errors)
  );

  bcache_scenario #(
      .CFG     (CFG),
      .SCENARIO(1)
  ) u_line_thrash (
      .done_o  (line_thrash_done),
      .errors_o(line_thrash_errors)
  );

  bcache_scenario #(
      .CFG     (CFG),
      .SCENARIO(2)
  ) u_done_reservation (
      .done_o  (done_reservation_done),
      .errors_o(done_reservation_errors)
  );

  bcache_scenario #(
      .CFG     (CFG),
      .SCENARIO(3)
  ) u_pin_replay (
      .done_o  (pin_replay_done),
      .errors_o(pin_replay_errors)
  );

  bcache_scenario #(
      .CFG     (CFG),
      .SCENARIO(4)
  ) u_way_owner (
      .done_o  (way_owner_done),
      .errors_o(way_owner_errors)
  );

  bcache_scenario #(
      .CFG     (CFG),
      .SCENARIO(5)
  ) u_holder_leaves (
      .done_o  (holder_leaves_done),
      .errors_o(holder_leaves_errors)
  );

  bcache_scenario #(
      .CFG     (CFG),
      .SCENARIO(6)
  ) u_reissue (
      .done_o  (reissue_done),
      .errors_o(reissue_errors)
  );

  bcache_scenario #(
      .CFG     (CFG),
      .SCENARIO(7)
  ) u_atlas_move (
      .done_o  (atlas_move_done),
      .errors_o(atlas_move_errors)
  );

  // The staging bank answers the token index in the same cycle
  assign token_inval = inval_list[token_index];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // Reference scene
  // ==========================================================================

  int unsigned        errors;
  int                 cycle;
  logic        [15:0] table_entry  [          2] [   TABLE_ENTRIES];
  int                 slot_version [ATLAS_SLOTS];
  int                 slot_gen     [ATLAS_SLOTS];
  bit                 slot_error_ok[ATLAS_SLOTS];
  int                 line_gen     [          2] [TABLE_ENTRIES/16];
  bit                 line_error_ok[          2] [TABLE_ENTRIES/16];

  task automatic fail(string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
    if (errors > 20) begin
      $display("TEST FAILED");
      $fatal(1, "too many errors");
    end
  endtask

  function automatic logic [7:0] atlas_sample(int slot, int version, int x, int y, int z);
    int unsigned h;
    h = 32'(slot) * 32'd2654435761 ^ 32'(version) * 32'd40503 ^
        32'(x * 64 + y * 8 + z) * 32'd2246822519;
    h = h ^ (h >> 13);
    h = h * 32'd3266489917;
    h = h ^ (h >> 16);
    return h[7:0];
  endfunction

  // Brick bytes in bank order, from the byte offset formula of the brick format
  function automatic logic [BRICK_BYTES*8-1:0] brick_image(int slot, int version);
    logic [BRICK_BYTES*8-1:0] image;
    image = '0;
    for (int x = 0; x < 8; x++) begin
      for (int y = 0; y < 8; y++) begin
        for (int z = 0; z < 8; z++) begin
          int r;
          int i;
          int offset;
          r = 2 * (z >> 1) + ((y >> 1) >> 1);
          i = 4 * ((y >> 1) & 1) + (x >> 1);
          offset = 32 * (8 * (z & 1) + r) + 8 * ((x & 1) + 2 * (y & 1)) + i;
          image[8*offset+:8] = atlas_sample(slot, version, x, y, z);
        end
      end
    end
    return image;
  endfunction

  function automatic logic [DATA_W-1:0] line_image(logic [31:0] address);
    logic [DATA_W-1:0] line;
    line = '0;
    for (int e = 0; e < 16; e++) begin
      logic [31:0] entry_address;
      entry_address = {address[31:5], 5'd0} + 32'(2 * e);
      for (int t = 0; t < 2; t++) begin
        if (entry_address >= TABLE_BASE[t] && entry_address < TABLE_BASE[t] + 2 * TABLE_ENTRIES) begin
          line[16*e+:16] = table_entry[t][(entry_address-TABLE_BASE[t])>>1];
        end
      end
    end
    return line;
  endfunction

  // Most entries point at a small hot set, so lines stay cached long enough
  // for a stale copy to be seen if an invalidate were lost
  function automatic logic [15:0] random_entry(int t);
    int slot;
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 12) return 16'(($urandom_range(0, 32767)));
    if (pick < 82) begin
      if ($urandom_range(0, 1) == 0) slot = $urandom_range(0, HOT_SLOTS - 1);
      else slot = SHARED_SLOTS + t * OWN_SLOTS + $urandom_range(0, HOT_SLOTS - 1);
    end else if ($urandom_range(0, 1) == 0) begin
      slot = $urandom_range(0, SHARED_SLOTS - 1);
    end else begin
      slot = SHARED_SLOTS + t * OWN_SLOTS + $urandom_range(0, OWN_SLOTS - 1);
    end
    return {1'b1, 15'(slot)};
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

  typedef struct {
    bit         outside;
    int         ind_index;
    logic [2:0] cell_x;
    logic [2:0] cell_y;
    logic [2:0] cell_z;
    logic [7:0] weight_x;
    logic [7:0] weight_y;
    logic [7:0] weight_z;
    fix_t       margin;
    dscale_t    dist_scale;
  } cand_model_t;

  ray_state_e        ray_state  [RAYS];
  bit                ray_flag   [RAYS];
  int                ray_epoch  [RAYS];
  int                ray_steps  [RAYS];
  int                ray_count  [RAYS];
  cand_model_t       ray_cand   [RAYS] [CANDS];
  logic        [7:0] ray_pending[RAYS];
  logic        [7:0] ray_served [RAYS];
  bit                ray_abort  [RAYS];
  bit                ray_error  [RAYS];
  bit                ray_park   [RAYS];
  int                ray_return [RAYS];
  int                ray_since  [RAYS];
  int                ray_free_at[RAYS];
  int                ray_freed  [RAYS];
  bit                epoch_open [   2];
  bit                epoch_drain[   2];

  function automatic cand_model_t random_cand(int window);
    cand_model_t cand;
    cand.outside    = $urandom_range(0, 99) < 8;
    cand.ind_index  = window + $urandom_range(0, 47);
    cand.cell_x     = 3'($urandom_range(0, 6));
    cand.cell_y     = 3'($urandom_range(0, 6));
    cand.cell_z     = 3'($urandom_range(0, 6));
    cand.weight_x   = 8'($urandom);
    cand.weight_y   = 8'($urandom);
    cand.weight_z   = 8'($urandom);
    cand.margin     = fix_t'($urandom);
    cand.dist_scale = dscale_t'($urandom);
    return cand;
  endfunction

  task automatic new_step(int r);
    int window;
    if ($urandom_range(0, 9) < 7) window = $urandom_range(0, HOT_ENTRIES - 48);
    else window = $urandom_range(0, TABLE_ENTRIES - 48);
    ray_count[r] = $urandom_range(1, CANDS);
    for (int c = 0; c < CANDS; c++) ray_cand[r][c] = random_cand(window);
    ray_pending[r] = 8'((1 << ray_count[r]) - 1);
  endtask

  // ==========================================================================
  // Pass issue
  // ==========================================================================

  typedef struct {
    int    issued;
    side_t side;
    fix_t  floor;
    int    lane_cand[LANES];
  } expect_t;

  expect_t    expect_queue[$];
  int         token_queue [$];
  int         group_ray;
  pass_kind_e group_kind;
  int         group_cands [$];
  int         token_left;
  int         token_start;
  int         token_epoch;
  int         latency;

  function automatic grid_pass_t build_pass(int r, pass_kind_e kind, bit first, bit last,
                                            int cands[$], int token);
    grid_pass_t pass;
    pass = '0;
    pass.side.kind = kind;
    pass.side.slot = slot_t'(r);
    pass.side.epoch = epoch_t'(kind == PASS_TOKEN ? token_epoch : ray_epoch[r]);
    pass.side.first_step = 1'($urandom);
    pass.side.t = $urandom;
    pass.side.tmax = $urandom;
    pass.side.group_mask = 8'($urandom);
    pass.side.group_first = first;
    pass.side.group_last = last;
    pass.side.finish_status = 8'($urandom);
    pass.side.token_index = inst_t'(token);
    pass.floor = fix_t'($urandom);
    for (int l = 0; l < LANES; l++) begin
      pass.lane[l].ind_index = 24'($urandom);
      if (l < cands.size()) begin
        cand_model_t cand;
        cand = ray_cand[r][cands[l]];
        pass.lane[l].valid = 1'b1;
        pass.lane[l].cand = cand_t'(cands[l]);
        pass.lane[l].outside = cand.outside;
        pass.lane[l].margin = cand.margin;
        pass.lane[l].dist_scale = cand.dist_scale;
        pass.lane[l].ind_index = 24'(cand.ind_index);
        pass.lane[l].cell_x = cand.cell_x;
        pass.lane[l].cell_y = cand.cell_y;
        pass.lane[l].cell_z = cand.cell_z;
        pass.lane[l].weight_x = cand.weight_x;
        pass.lane[l].weight_y = cand.weight_y;
        pass.lane[l].weight_z = cand.weight_z;
      end
    end
    return pass;
  endfunction

  // ==========================================================================
  // Memory model
  // ==========================================================================

  typedef struct {
    int                   port;
    int                   tag;
    int                   ready;
    int                   last_at;
    int                   beats;
    int                   next;
    int                   key;
    int                   gen;
    logic [DATA_W*16-1:0] data;
    logic [15:0]          error;
  } response_t;

  bit        directed;
  bit        poison_held;
  response_t responses      [$];
  int        beat_slot      [2];
  bit        tag_busy       [2] [MSHRS];
  int        outstanding_gen[2] [int];

  function automatic int line_table(logic [31:0] address);
    for (int t = 0; t < 2; t++) begin
      if (address >= TABLE_BASE[t] && address < TABLE_BASE[t] + 2 * TABLE_ENTRIES) return t;
    end
    return -1;
  endfunction

  function automatic bit owned_key(int port, int key, int t);
    if (port == 0)
      return key >= SHARED_SLOTS + t * OWN_SLOTS && key < SHARED_SLOTS + (t + 1) * OWN_SLOTS;
    return {key[26:0], 5'd0} >= TABLE_BASE[t] && {key[26:0], 5'd0} < TABLE_BASE[t] + 2 * TABLE_ENTRIES;
  endfunction

  task automatic accept_request(int port, mem_rd_req_t request);
    response_t response;
    int        tag;
    tag = int'(request.tag);
    response.port = port;
    response.tag = tag;
    response.next = 0;
    response.last_at = 0;
    response.ready = cycle +
        ($urandom_range(0, 9) == 0 ? $urandom_range(150, 400) : $urandom_range(3, 90));
    if (cycle < BURST_END) response.ready = cycle + 300;
    if (directed) response.ready = cycle + POISON_LATENCY;
    response.error = '0;
    response.data  = '0;
    // A draining epoch sees slow memory, so its fills outlive its rays
    for (int t = 0; t < 2; t++) begin
      if (epoch_drain[t] && owned_key(
              port, port == 0 ? int'((request.addr - ATLAS_BASE) >> 9) : int'(request.addr[31:5]), t
          )) begin
        response.ready += 600;
      end
    end
    if (tag >= MSHRS) fail($sformatf("request tag %0d out of range", tag));
    else if (tag_busy[port][tag]) fail($sformatf("port %0d tag %0d reused while busy", port, tag));
    else tag_busy[port][tag] = 1'b1;
    if (port == 0) begin
      int slot;
      slot = int'((request.addr - ATLAS_BASE) >> 9);
      response.beats = 16;
      response.key = slot;
      if (request.beats_minus_one != 5'd15 || request.addr[8:0] != '0 ||
          slot < 0 || slot >= ATLAS_SLOTS) begin
        fail($sformatf(
             "bad brick request addr %h beats %0d", request.addr, request.beats_minus_one + 1));
        response.key = 0;
      end
      response.gen = slot_gen[response.key];
      if (outstanding_gen[0].exists(
              response.key
          ) && outstanding_gen[0][response.key] == response.gen) begin
        fail($sformatf("second fill of slot %0d while one is live", response.key));
      end
      outstanding_gen[0][response.key] = response.gen;
      response.data = brick_image(response.key, slot_version[response.key]);
      if (directed && slot == POISON_SLOT && !poison_held) begin
        response.ready = cycle + POISON_HOLD;
        poison_held = 1'b1;
      end
      if (!directed && $urandom_range(0, 99) < 3) response.error[$urandom_range(0, 15)] = 1'b1;
    end else begin
      int t;
      response.beats = 1;
      t = line_table(request.addr);
      response.key = int'(request.addr[31:5]);
      response.gen = t < 0 ? 0 : line_gen[t][(request.addr-TABLE_BASE[t])>>5];
      if (request.beats_minus_one != 5'd0 || request.addr[4:0] != '0) begin
        fail($sformatf("bad indirection request addr %h", request.addr));
      end
      if (outstanding_gen[1].exists(
              response.key
          ) && outstanding_gen[1][response.key] == response.gen) begin
        fail($sformatf("second fill of line %h while one is live", request.addr));
      end
      outstanding_gen[1][response.key] = response.gen;
      response.data[DATA_W-1:0] = line_image(request.addr);
      if (!directed && $urandom_range(0, 99) < 3) response.error[0] = 1'b1;
    end
    for (int b = 0; b < 16; b++) begin
      if (response.error[b]) response.data[DATA_W*b+:DATA_W] = ~response.data[DATA_W*b+:DATA_W];
    end
    responses.push_back(response);
  endtask

  // A final beat scheduled to meet an invalidate keeps the brick port idle
  // for a few cycles before its own cycle, so it reaches an empty fill FIFO
  function automatic int pick_response(int port);
    int choices[$];
    bit hold;
    hold = 1'b0;
    for (int i = 0; i < responses.size(); i++) begin
      if (responses[i].port == port && responses[i].last_at > 0 && responses[i].ready <= cycle) begin
        if (responses[i].next < responses[i].beats - 1) return i;
        if (cycle == responses[i].last_at) return i;
        if (cycle < responses[i].last_at && responses[i].last_at - cycle <= 4) hold = 1'b1;
      end
    end
    if (hold || $urandom_range(0, 9) == 0) return -1;
    for (int i = 0; i < responses.size(); i++) begin
      if (responses[i].port == port && responses[i].ready <= cycle &&
          !(responses[i].last_at > cycle && responses[i].next == responses[i].beats - 1)) begin
        choices.push_back(i);
      end
    end
    if (choices.size() == 0) return -1;
    return choices[$urandom_range(0, choices.size()-1)];
  endfunction

  // A beat that answers an error marks its line as one that may come back
  // as an error line, unless an invalidate has passed since the request
  task automatic note_beat(int index);
    response_t response;
    response = responses[index];
    if (!response.error[response.next]) return;
    if (response.port == 0) begin
      if (response.gen == slot_gen[response.key]) slot_error_ok[response.key] = 1'b1;
    end else begin
      int t;
      logic [31:0] address;
      address = {response.key[26:0], 5'd0};
      t = line_table(address);
      if (t >= 0 && response.gen == line_gen[t][(address-TABLE_BASE[t])>>5]) begin
        line_error_ok[t][(address-TABLE_BASE[t])>>5] = 1'b1;
      end
    end
  endtask

  // ==========================================================================
  // Lane checks
  // ==========================================================================

  int cover_error_lanes;
  int cover_samples;
  int cover_margins;
  int cover_pending;

  task automatic check_lane(expect_t expected, int l, sample_lane_t lane, output bit pending,
                            output bit failed);
    int                 r;
    int                 c;
    cand_model_t        cand;
    int                 t;
    logic        [31:0] address;
    int                 line;
    logic        [15:0] entry;
    bit                 error_ok;
    r = int'(expected.side.slot);
    c = expected.lane_cand[l];
    pending = 1'b0;
    failed = 1'b0;
    if (c < 0) begin
      if (lane.valid) fail($sformatf("ray %0d lane %0d valid without a candidate", r, l));
      return;
    end
    cand = ray_cand[r][c];
    if (!lane.valid || int'(lane.cand) != c) begin
      fail($sformatf(
           "ray %0d lane %0d valid %0b cand %0d, expected %0d", r, l, lane.valid, lane.cand, c));
      return;
    end
    if (cand.outside) begin
      if (lane.outcome != LANE_VALUE || lane.value != cand.margin) begin
        fail($sformatf(
             "ray %0d lane %0d outside: outcome %s value %h", r, l, lane.outcome.name(), lane.value
             ));
      end
      return;
    end
    t = ray_epoch[r];
    address = TABLE_BASE[t] + 32'(2 * cand.ind_index);
    line = int'((address - TABLE_BASE[t]) >> 5);
    entry = table_entry[t][cand.ind_index];
    error_ok = line_error_ok[t][line] || (entry[15] && slot_error_ok[int'(entry[14:0])]);
    unique case (lane.outcome)
      LANE_PENDING: begin
        pending = 1'b1;
        cover_pending++;
      end
      LANE_ERROR: begin
        failed = 1'b1;
        cover_error_lanes++;
        if (!error_ok) fail($sformatf("ray %0d lane %0d error without a failed fill", r, l));
      end
      LANE_VALUE: begin
        cover_margins++;
        if (entry[15] || lane.value != cand.margin) begin
          fail($sformatf(
               "ray %0d lane %0d value %h, entry %h margin %h", r, l, lane.value, entry, cand.margin
               ));
        end
      end
      default: begin
        int slot;
        cover_samples++;
        slot = int'(entry[14:0]);
        if (!entry[15]) begin
          fail($sformatf("ray %0d lane %0d sample for an absent entry", r, l));
        end else if (lane.dist_scale != cand.dist_scale || lane.weight_x != cand.weight_x ||
                     lane.weight_y != cand.weight_y || lane.weight_z != cand.weight_z ||
                     lane.parity != {cand.cell_z[0], cand.cell_y[0], cand.cell_x[0]}) begin
          fail($sformatf("ray %0d lane %0d sample fields differ", r, l));
        end else begin
          for (int b = 0; b < 8; b++) begin
            int x;
            int y;
            int z;
            logic [7:0] want;
            x = int'(cand.cell_x) + ((b & 1) ^ int'(cand.cell_x[0]));
            y = int'(cand.cell_y) + (((b >> 1) & 1) ^ int'(cand.cell_y[0]));
            z = int'(cand.cell_z) + ((b >> 2) ^ int'(cand.cell_z[0]));
            want = atlas_sample(slot, slot_version[slot], x, y, z);
            if (lane.sample[b] != want) begin
              fail($sformatf(
                   "ray %0d lane %0d slot %0d bank %0d sample %h, expected %h",
                   r,
                   l,
                   slot,
                   b,
                   lane.sample[b],
                   want
                   ));
              break;
            end
          end
        end
      end
    endcase
  endtask

  // ==========================================================================
  // Coverage probes
  // ==========================================================================

  int cover_four_misses;
  int cover_freeing_merge;
  int cover_freeing_lookup;
  int cover_set_held;
  int cover_join_at_free;
  int cover_fresh_beside_poisoned;
  int cover_poison;
  int cover_poison_in_flight;
  int cover_full_file;
  int cover_reserve;
  int cover_reserved_alloc;
  int cover_error_install;
  int cover_free_waiter;
  int cover_forced_fill;
  int cover_bank_conflict;
  int cover_bypass;
  int cover_wake_return;
  int cover_line_steal;
  int cover_poison_beat;
  int cover_release;
  bit release_due[MSHRS];

  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) continue;
      if (dut.u_brick.u_miss.primary == 4'hf && dut.u_brick.s6_equal[0][3:1] == '0 &&
          dut.u_brick.s6_equal[1][3:2] == '0 && dut.u_brick.s6_equal[2][3] == 1'b0) begin
        cover_four_misses++;
      end
      if ((dut.u_brick.tag_bypass & dut.u_brick.need_brick) != '0 ||
          (dut.u_ind.tag_bypass & dut.u_ind.need_ind) != '0) begin
        cover_freeing_lookup++;
      end
      if (dut.direct != '0) cover_freeing_merge++;
      if (dut.blocked != '0) cover_set_held++;
      if (dut.join_full != '0 && (dut.brick_free || dut.ind_free)) cover_join_at_free++;
      for (int a = 0; a < MSHRS; a++) begin
        for (int b = 0; b < MSHRS; b++) begin
          if (dut.mshr_live[a] && dut.mshr_active[b] && dut.mshr_poisoned[a] &&
              dut.mshr_ind[a] == dut.mshr_ind[b] && dut.mshr_key[a] == dut.mshr_key[b]) begin
            cover_fresh_beside_poisoned++;
          end
        end
      end
      if (dut.poison != '0) cover_poison++;
      if (dut.poison != '0 && (dut.inval_apply || dut.range_apply)) cover_poison_in_flight++;
      if (dut.join_full != '0) cover_full_file++;
      if (dut.reserve) cover_reserve++;
      if (dut.u_mshr.grant_any && dut.u_mshr.reserved_q[dut.grant_index]) cover_reserved_alloc++;
      if ((dut.brick_install && (dut.u_fill.fill_head_q.error || dut.mshr_error[dut.u_fill.fill_index])) ||
          (dut.ind_install && dut.u_fill.ind_beat_q.error)) begin
        cover_error_install++;
      end
      if (slot_free_valid && dut.waiting[slot_free[RAY_W-1:0]]) cover_free_waiter++;
      if (dut.fill_force && dut.fill_write) cover_forced_fill++;
      if ((dut.u_brick.bank_read & ~dut.u_brick.bank_served) != '0) cover_bank_conflict++;
      if (dut.u_brick.u_miss.bypass != '0 || dut.u_ind.u_miss.bypass != '0) cover_bypass++;
      if (dut.ind_write && (dut.u_ind.need_alloc_ind & dut.u_ind.s2_hit) != '0) cover_line_steal++;
      if (dut.u_fill.fill_head_valid_q && dut.u_fill.fill_head_q.last && dut.poison[dut.u_fill.fill_index]) begin
        cover_poison_beat++;
      end
      for (int m = 0; m < MSHRS; m++) begin
        int owner;
        owner = int'(dut.u_mshr.owner_q[m]);
        if (dut.u_mshr.reserved_q[m] && ray_state[owner] == RAY_FREE && ray_freed[owner] + 2 < cycle)
        begin
          fail($sformatf("MSHR %0d reserved for freed ray slot %0d", m, owner));
        end
        if (release_due[m]) begin
          if (dut.u_mshr.reserved_q[m]) fail($sformatf("reservation of MSHR %0d kept unused", m));
          else cover_release++;
        end
        release_due[m] = dut.u_mshr.reserved_q[m] && dut.group_end && dut.u_mshr.armed_q[m] &&
            dut.u_mshr.owner_q[m] == dut.ray_bank &&
            !(dut.u_mshr.grant_any && int'(dut.grant_index) == m);
      end
    end
  end

  // ==========================================================================
  // Sub-bank rule
  // ==========================================================================

  // Served lanes and fill slot at the bank stage, placed by the ordering rule
  // of the specification: two entries per sub-bank, taken in lane order
  localparam int WAYS = CFG.cache_ways;
  localparam int BANKS = 8;
  localparam int ENTRIES_PER_SUB_BANK = 2;

  int cover_third_entry;

  function automatic int sub_bank_of(int way, int set, int row);
    return (way + row + set) % WAYS;
  endfunction

  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) continue;
      begin
        logic [LANES-1:0] read;
        logic [LANES-1:0] on_fill;
        logic [LANES-1:0] expect_served;
        bit               expect_write;
        bit               crowded;
        int               fill_sub_bank;
        int               held_count    [BANKS][WAYS];
        int               held          [BANKS][WAYS] [ENTRIES_PER_SUB_BANK];

        read = dut.u_brick.u_banks.read_i;
        fill_sub_bank = sub_bank_of(
            int'(dut.u_brick.u_banks.fill_way_i),
            int'(dut.u_brick.u_banks.fill_set_i),
            int'(dut.u_brick.u_banks.fill_beat_i[2:0])
        );
        for (int l = 0; l < LANES; l++) begin
          on_fill[l] = 1'b0;
          for (int b = 0; b < BANKS; b++) begin
            if (read[l] && b / 4 == int'(dut.u_brick.u_banks.fill_beat_i[3]) && sub_bank_of(
                    int'(dut.u_brick.u_banks.way_i[l]),
                    int'(dut.u_brick.u_banks.set_i[l]),
                    int'(dut.u_brick.u_banks.row_i[l][b])
                ) == fill_sub_bank) begin
              on_fill[l] = 1'b1;
            end
          end
        end
        expect_write = dut.u_brick.u_banks.fill_i && (dut.u_brick.u_banks.fill_force_i || on_fill == '0);
        if (expect_write != dut.u_brick.u_banks.fill_write_o) begin
          fail($sformatf(
               "fill write %0d, expected %0d", dut.u_brick.u_banks.fill_write_o, expect_write));
        end

        for (int b = 0; b < BANKS; b++) for (int w = 0; w < WAYS; w++) held_count[b][w] = 0;
        for (int l = 0; l < LANES; l++) begin
          expect_served[l] = read[l] && !(expect_write && on_fill[l]);
          crowded = 1'b0;
          for (int b = 0; b < BANKS; b++) begin
            int sub_bank;
            int entry;
            bit found;
            sub_bank = sub_bank_of(
                int'(dut.u_brick.u_banks.way_i[l]),
                int'(dut.u_brick.u_banks.set_i[l]),
                int'(dut.u_brick.u_banks.row_i[l][b])
            );
            entry = 8 * int'(dut.u_brick.u_banks.set_i[l]) + int'(dut.u_brick.u_banks.row_i[l][b]);
            found = 1'b0;
            for (int e = 0; e < held_count[b][sub_bank]; e++) begin
              if (held[b][sub_bank][e] == entry) found = 1'b1;
            end
            if (!found && held_count[b][sub_bank] == ENTRIES_PER_SUB_BANK) crowded = 1'b1;
          end
          if (expect_served[l] && crowded) begin
            expect_served[l] = 1'b0;
            cover_third_entry++;
          end
          if (expect_served[l]) begin
            for (int b = 0; b < BANKS; b++) begin
              int sub_bank;
              int entry;
              bit found;
              sub_bank = sub_bank_of(
                  int'(dut.u_brick.u_banks.way_i[l]),
                  int'(dut.u_brick.u_banks.set_i[l]),
                  int'(dut.u_brick.u_banks.row_i[l][b])
              );
              entry = 8 * int'(dut.u_brick.u_banks.set_i[l]) + int'(dut.u_brick.u_banks.row_i[l][b]);
              found = 1'b0;
              for (int e = 0; e < held_count[b][sub_bank]; e++) begin
                if (held[b][sub_bank][e] == entry) found = 1'b1;
              end
              if (!found) begin
                held[b][sub_bank][held_count[b][sub_bank]] = entry;
                held_count[b][sub_bank]++;
              end
            end
          end
        end
        if (expect_served != dut.u_brick.u_banks.served_o) begin
          fail($sformatf(
               "bank lanes served %b, expected %b", dut.u_brick.u_banks.served_o, expect_served));
        end
      end
    end
  end

  // ==========================================================================
  // Cycle model
  // ==========================================================================

  int admitted;
  int finished;
  int aborted;
  int commits;
  int phase_epoch;
  int phase_start;
  bit traffic;
  int stat_lookups;
  int stat_hits;
  int stat_misses;
  int stat_conflicts;
  int stat_fills;

  task automatic start_commit(int t);
    int rewritten[$];
    // New table content and new brick content for some of the epoch's own slots
    for (int i = 0; i < TABLE_ENTRIES; i++) table_entry[t][i] = random_entry(t);
    for (int i = 0; i < TABLE_ENTRIES / 16; i++) begin
      line_gen[t][i]++;
      line_error_ok[t][i] = 1'b0;
    end
    // Slots with a fill in flight go first, so invalidates meet live fills
    foreach (outstanding_gen[0][key]) begin
      if (key >= SHARED_SLOTS + t * OWN_SLOTS && key < SHARED_SLOTS + (t + 1) * OWN_SLOTS &&
          rewritten.size() < INVALS / 2) begin
        rewritten.push_back(key);
      end
    end
    for (int k = 0; k < INVALS; k++) begin
      inval_list[k] = '0;
      if (k < rewritten.size() || $urandom_range(0, 3) != 0) begin
        int slot;
        slot = k < rewritten.size() ? rewritten[k] :
            SHARED_SLOTS + t * OWN_SLOTS + $urandom_range(0, HOT_SLOTS - 1);
        inval_list[k].valid = 1'b1;
        inval_list[k].slot = atlas_slot_t'(slot);
        slot_version[slot]++;
        slot_gen[slot]++;
        slot_error_ok[slot] = 1'b0;
      end
    end
    // The new table sends hot entries to the rewritten slots
    for (int k = 0; k < rewritten.size(); k++) begin
      for (int j = 0; j < 4; j++)
      table_entry[t][$urandom_range(0, HOT_ENTRIES-1)] = {1'b1, 15'(rewritten[k])};
    end
    // Fills of the epoch return around its tokens. The final beat of a fill
    // of invalidated slot k arrives with token k at the brick lookup stage.
    token_start = cycle + 24;
    for (int i = 0; i < responses.size(); i++) begin
      if (owned_key(responses[i].port, responses[i].key, t)) begin
        // Indirection fills are held past the tokens, so the epoch's new rays
        // miss those lines beside their poisoned MSHRs
        responses[i].ready = cycle + (responses[i].port == 1 ? 1500 : $urandom_range(0, 40));
        for (int k = 0; k < rewritten.size(); k++) begin
          if (responses[i].port == 0 && responses[i].key == rewritten[k]) begin
            // Later entries hold their poisoned fill, so new rays miss beside it
            if (k == 0) begin
              responses[i].ready   = cycle;
              responses[i].last_at = token_start + k + AT_BRICK_LOOKUP - FILL_HEAD_DELAY;
            end else begin
              responses[i].ready = cycle + 1500;
            end
          end
        end
      end
    end
    token_epoch = t;
    token_left  = INVALS;
    commits++;
  endtask

  // ==========================================================================
  // Directed poison phase
  // ==========================================================================

  int poison_start;

  function automatic bit poison_late();
    return cycle - poison_start >= POISON_LIMIT;
  endfunction

  // Commit of epoch 0 with one invalidate, the table lines renewed as in
  // start_commit
  task automatic poison_commit();
    epoch_open[0] = 1'b0;
    for (int i = 0; i < TABLE_ENTRIES / 16; i++) begin
      line_gen[0][i]++;
      line_error_ok[0][i] = 1'b0;
    end
    inval_list = '0;
    inval_list[0].valid = 1'b1;
    inval_list[0].slot = atlas_slot_t'(POISON_SLOT);
    slot_version[POISON_SLOT]++;
    slot_gen[POISON_SLOT]++;
    slot_error_ok[POISON_SLOT] = 1'b0;
    token_start = cycle + 24;
    token_epoch = 0;
    token_left = INVALS;
    commits++;
    while (!epoch_open[0] && !poison_late()) @(posedge clk);
  endtask

  // One ray of epoch 0 on the poison entry, one step long
  task automatic poison_ray(output int r);
    r = -1;
    while (r < 0 && !poison_late()) begin
      @(posedge clk);
      for (int k = 0; k < RAYS && r < 0; k++) begin
        if (ray_state[k] == RAY_FREE && ray_free_at[k] <= cycle) r = k;
      end
    end
    if (r < 0) return;
    ray_state[r] = RAY_READY;
    ray_epoch[r] = 0;
    ray_steps[r] = 1;
    ray_abort[r] = 1'b0;
    ray_count[r] = 1;
    ray_cand[r][0] = random_cand(0);
    ray_cand[r][0].outside = 1'b0;
    ray_cand[r][0].ind_index = POISON_ENTRY;
    ray_pending[r] = 8'h1;
    admitted++;
  endtask

  task automatic poison_phase();
    int first;
    int second;
    int earlier;
    bit busy;
    directed = 1'b1;
    poison_start = cycle;
    earlier = cover_fresh_beside_poisoned;

    // Cold slot behind a renewed entry
    table_entry[0][POISON_ENTRY] = {1'b1, 15'(POISON_SLOT)};
    poison_commit();

    // Miss with its fill held, then abort the parked ray
    poison_ray(first);
    while (first >= 0 && !(poison_held && ray_state[first] == RAY_PARKED) && !poison_late()) begin
      @(posedge clk);
    end
    if (first >= 0 && ray_state[first] == RAY_PARKED) begin
      ray_abort[first] = 1'b1;
      ray_state[first] = RAY_READY;
      aborted++;
    end
    while (first >= 0 && ray_state[first] != RAY_FREE && !poison_late()) @(posedge clk);

    // The invalidate meets the held fill, and a new ray misses the slot
    poison_commit();
    poison_ray(second);
    while (second >= 0 && ray_state[second] != RAY_FREE && !poison_late()) @(posedge clk);

    // Held fill returns
    busy = 1'b1;
    while (busy && !poison_late()) begin
      @(posedge clk);
      busy = token_left != 0 || !idle;
      for (int r = 0; r < RAYS; r++) begin
        if (ray_state[r] != RAY_FREE) busy = 1'b1;
      end
    end
    directed = 1'b0;
    if (poison_late()) fail("directed poison phase did not finish");
    if (cover_fresh_beside_poisoned == earlier) begin
      fail("directed poison phase met no fresh MSHR beside the poisoned one");
    end
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    latency = -1;
    admitted = 0;
    finished = 0;
    aborted = 0;
    commits = 0;
    group_ray = -1;
    token_left = 0;
    token_start = 0;
    token_epoch = 0;
    traffic = 1'b1;
    directed = 1'b0;
    poison_held = 1'b0;
    phase_epoch = 0;
    phase_start = 0;
    stat_lookups = 0;
    stat_hits = 0;
    stat_misses = 0;
    stat_conflicts = 0;
    stat_fills = 0;
    cover_four_misses = 0;
    cover_freeing_merge = 0;
    cover_freeing_lookup = 0;
    cover_set_held = 0;
    cover_join_at_free = 0;
    cover_fresh_beside_poisoned = 0;
    cover_poison = 0;
    cover_poison_in_flight = 0;
    cover_full_file = 0;
    cover_reserve = 0;
    cover_reserved_alloc = 0;
    cover_error_install = 0;
    cover_free_waiter = 0;
    cover_forced_fill = 0;
    cover_bank_conflict = 0;
    cover_third_entry = 0;
    cover_bypass = 0;
    cover_wake_return = 0;
    cover_line_steal = 0;
    cover_poison_beat = 0;
    cover_release = 0;
    for (int m = 0; m < MSHRS; m++) release_due[m] = 1'b0;
    cover_error_lanes = 0;
    cover_samples = 0;
    cover_margins = 0;
    cover_pending = 0;
    beat_slot = '{-1, -1};
    epoch_open = '{1'b1, 1'b1};
    epoch_drain = '{1'b0, 1'b0};
    for (int t = 0; t < 2; t++) begin
      for (int i = 0; i < TABLE_ENTRIES; i++) table_entry[t][i] = random_entry(t);
      for (int i = 0; i < TABLE_ENTRIES / 16; i++) begin
        line_gen[t][i] = 0;
        line_error_ok[t][i] = 1'b0;
      end
      for (int m = 0; m < MSHRS; m++) tag_busy[t][m] = 1'b0;
    end
    // Four present entries on four bricks of one line, for the first ray, and
    // twelve bricks of one set for the burst that follows it
    for (int i = 0; i < 4; i++) table_entry[0][i] = {1'b1, 15'(i * 5 + 1)};
    for (int i = 0; i < BURST_RAYS; i++) table_entry[0][16+i] = {1'b1, 15'(16 * (i + 1))};
    for (int s = 0; s < ATLAS_SLOTS; s++) begin
      slot_version[s] = 0;
      slot_gen[s] = 0;
      slot_error_ok[s] = 1'b0;
    end
    for (int r = 0; r < RAYS; r++) begin
      ray_state[r] = RAY_FREE;
      ray_flag[r] = 1'b0;
      ray_abort[r] = 1'b0;
      ray_free_at[r] = 0;
      ray_freed[r] = 0;
    end
    for (int e = 0; e < MAX_EPOCHS; e++) begin
      params[e] = '0;
      params[e].ind_base = TABLE_BASE[e%2][31:1];
      params[e].ind_inval_base = TABLE_BASE[e%2][31:5];
      params[e].ind_inval_lines = 16'(TABLE_ENTRIES / 16);
    end
    inval_list = '0;
    grid_valid = 1'b0;
    grid = '0;
    slot_free_valid = 1'b0;
    slot_free = '0;
    rd_req_ready = '0;
    rd_beat_valid = '0;
    rd_beat = '0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) continue;
      cycle++;

      // ----------------------------------------------------------------------
      // Outputs of the cache
      // ----------------------------------------------------------------------

      if (sample_valid) begin
        expect_t expected;
        int      lookups;
        int      hits;
        int      pendings;
        if (expect_queue.size() == 0) begin
          fail("pass out of the cache with none in flight");
        end else begin
          expected = expect_queue.pop_front();
          if (latency < 0) latency = cycle - expected.issued;
          if (cycle - expected.issued != latency) begin
            fail($sformatf("pass latency %0d, earlier passes %0d", cycle - expected.issued, latency
                 ));
          end
          if (sample.side != expected.side || sample.floor != expected.floor) begin
            fail("side band changed in the cache");
          end
          lookups = 0;
          hits = 0;
          pendings = 0;
          if (expected.side.kind == PASS_STEP || expected.side.kind == PASS_REPLAY) begin
            int r;
            r = int'(expected.side.slot);
            for (int l = 0; l < LANES; l++) begin
              bit pending;
              bit failed;
              check_lane(expected, l, sample.lane[l], pending, failed);
              if (expected.lane_cand[l] >= 0) begin
                int c;
                c = expected.lane_cand[l];
                if (!ray_cand[r][c].outside) begin
                  lookups++;
                  if (pending) pendings++;
                  else hits++;
                end
                if (!pending) ray_served[r][c] = 1'b1;
                if (failed) ray_error[r] = 1'b1;
              end
            end
            if (sample.park) ray_park[r] = 1'b1;
            if (sample.park && pendings == 0) fail($sformatf("ray %0d park without pending", r));
          end else begin
            for (int l = 0; l < LANES; l++) begin
              if (sample.lane[l].valid) fail("lane on a token or finish pass");
            end
            if (sample.park) fail("park on a token or finish pass");
          end
          if (int'(stat.lookups) != lookups || int'(stat.hits) != hits ||
              int'(stat.misses) + int'(stat.conflicts) != pendings) begin
            fail($sformatf(
                 "statistics %0d %0d %0d %0d for %0d lookups %0d hits",
                 stat.lookups,
                 stat.hits,
                 stat.misses,
                 stat.conflicts,
                 lookups,
                 hits
                 ));
          end
          stat_lookups += int'(stat.lookups);
          stat_hits += int'(stat.hits);
          stat_misses += int'(stat.misses);
          stat_conflicts += int'(stat.conflicts);
          if (expected.side.group_last && expected.side.kind != PASS_TOKEN) begin
            int r;
            r = int'(expected.side.slot);
            ray_return[r] = cycle + $urandom_range(1, 8);
          end
        end
      end else if ({stat.lookups, stat.hits, stat.misses, stat.conflicts} != '0) begin
        fail("statistics without a pass");
      end
      if (stat.fill) stat_fills++;

      if (token_done_valid) begin
        if (token_queue.size() == 0) begin
          fail("token done without a token");
        end else begin
          int expected;
          expected = token_queue.pop_front();
          if (int'(token_done.index) != expected % 16 || int'(token_done.epoch) != expected / 16 ||
              token_done.last != (expected % 16 == 15)) begin
            fail($sformatf(
                 "token done %0d/%0d/%0b, expected %0d",
                 token_done.epoch,
                 token_done.index,
                 token_done.last,
                 expected
                 ));
          end
          // Rays of a committed epoch wait for its last token
          if (token_done.last) epoch_open[int'(token_done.epoch)] = 1'b1;
        end
      end

      // ----------------------------------------------------------------------
      // Wake-ups, then returns, so a wake in the return cycle is kept
      // ----------------------------------------------------------------------

      if (wake_valid != (wake_mask != '0)) fail("wake valid does not match the mask");
      for (int r = 0; r < RAYS; r++) begin
        if (wake_valid && wake_mask[r]) begin
          if (ray_state[r] == RAY_PARKED) ray_state[r] = RAY_READY;
          else if (ray_state[r] == RAY_FLIGHT) ray_flag[r] = 1'b1;
        end
      end

      for (int r = 0; r < RAYS; r++) begin
        if (ray_state[r] == RAY_FLIGHT && ray_return[r] == cycle) begin
          ray_pending[r] &= ~ray_served[r];
          if (ray_abort[r] || ray_error[r]) begin
            ray_state[r]   = RAY_DONE;
            ray_free_at[r] = cycle + $urandom_range(1, 30);
          end else if (ray_pending[r] == '0) begin
            ray_steps[r]--;
            if (ray_steps[r] == 0) begin
              ray_state[r]   = RAY_DONE;
              ray_free_at[r] = cycle + $urandom_range(1, 30);
            end else begin
              new_step(r);
              ray_state[r] = RAY_READY;
            end
          end else if (ray_park[r] && !ray_flag[r]) begin
            ray_state[r] = RAY_PARKED;
            ray_since[r] = cycle;
          end else begin
            if (ray_park[r]) cover_wake_return++;
            ray_state[r] = RAY_READY;
          end
          ray_flag[r] = 1'b0;
        end
      end

      // ----------------------------------------------------------------------
      // Memory
      // ----------------------------------------------------------------------

      for (int p = 0; p < 2; p++) begin
        if (rd_req_valid[p] && rd_req_ready[p]) accept_request(p, rd_req[p]);
        if (rd_beat_valid[p] && rd_beat_ready[p]) begin
          int index;
          index = beat_slot[p];
          note_beat(index);
          responses[index].next++;
          if (responses[index].next == responses[index].beats) begin
            tag_busy[p][responses[index].tag] = 1'b0;
            if (outstanding_gen[p].exists(
                    responses[index].key
                ) && outstanding_gen[p][responses[index].key] == responses[index].gen) begin
              outstanding_gen[p].delete(responses[index].key);
            end
            responses.delete(index);
            for (int q = 0; q < 2; q++) begin
              if (beat_slot[q] > index) beat_slot[q]--;
            end
          end
          beat_slot[p] = -1;
        end
      end
      // The indirection port drops for one cycle at most, at a second hold
      // for the served lane within a run of beats
      if (rd_beat_valid[1] && !rd_beat_ready[1] && ind_beat_held) begin
        fail("indirection beat held in two cycles running");
      end
      ind_beat_held = rd_beat_valid[1] && !rd_beat_ready[1];

      for (int p = 0; p < 2; p++) begin
        if (beat_slot[p] < 0) beat_slot[p] = pick_response(p);
        rd_req_ready[p] <= $urandom_range(0, 9) < 8;
        if (beat_slot[p] >= 0) begin
          mem_rd_beat_t beat;
          response_t    response;
          response   = responses[beat_slot[p]];
          beat.data  = response.data[DATA_W*response.next+:DATA_W];
          beat.tag   = 8'(response.tag);
          beat.beat  = 5'(response.next);
          beat.last  = response.next == response.beats - 1;
          beat.error = response.error[response.next];
          rd_beat[p] <= beat;
          rd_beat_valid[p] <= 1'b1;
        end else begin
          rd_beat_valid[p] <= 1'b0;
        end
      end

      // ----------------------------------------------------------------------
      // Slot free and admission
      // ----------------------------------------------------------------------

      slot_free_valid <= 1'b0;
      for (int r = 0; r < RAYS; r++) begin
        if (ray_state[r] == RAY_DONE && ray_free_at[r] <= cycle) begin
          ray_state[r]   = RAY_FREE;
          ray_free_at[r] = cycle + 3;
          ray_freed[r]   = cycle;
          slot_free_valid <= 1'b1;
          slot_free <= slot_t'(r);
          finished++;
          break;
        end
      end

      for (int e = 0; e < 2; e++) begin
        if (epoch_drain[e]) begin
          bit busy;
          busy = 1'b0;
          for (int r = 0; r < RAYS; r++) begin
            if (ray_state[r] != RAY_FREE && ray_epoch[r] == e) busy = 1'b1;
          end
          if (!busy && token_left == 0 && group_ray < 0) begin
            epoch_drain[e] = 1'b0;
            start_commit(e);
          end
        end
      end

      if (traffic) begin
        int start;
        start = $urandom_range(0, RAYS - 1);
        for (int k = 0; k < RAYS; k++) begin
          int r;
          int e;
          r = (start + k) % RAYS;
          e = admitted <= BURST_RAYS ? 0 : $urandom_range(0, 1);
          if (cycle < BURST_START && admitted > 0) continue;
          if (cycle < BURST_END && admitted > BURST_RAYS) continue;
          if (ray_state[r] == RAY_FREE && ray_free_at[r] <= cycle && epoch_open[e]) begin
            ray_state[r] = RAY_READY;
            ray_epoch[r] = e;
            ray_steps[r] = $urandom_range(1, 5);
            ray_abort[r] = 1'b0;
            new_step(r);
            if (admitted == 0) begin
              ray_count[r] = 4;
              for (int c = 0; c < 4; c++) begin
                ray_cand[r][c].outside   = 1'b0;
                ray_cand[r][c].ind_index = c;
              end
              ray_pending[r] = 8'hf;
            end else if (admitted <= BURST_RAYS) begin
              ray_count[r] = 1;
              ray_steps[r] = 1;
              ray_cand[r][0].outside = 1'b0;
              ray_cand[r][0].ind_index = 16 + admitted - 1;
              ray_pending[r] = 8'h1;
            end
            admitted++;
            break;
          end
        end
      end

      // Aborts wake a parked ray, which then leaves with a finish pass
      if (!directed && ($urandom_range(
              0, 299
          ) == 0 || (cycle % 4 == 0 && (epoch_drain[0] || epoch_drain[1])))) begin
        int start;
        start = $urandom_range(0, RAYS - 1);
        for (int k = 0; k < RAYS; k++) begin
          int r;
          r = (start + k) % RAYS;
          if (ray_state[r] == RAY_PARKED && !ray_abort[r] &&
              (!epoch_drain[ray_epoch[r]] ? $urandom_range(
                  0, 299
              ) == 0 : 1'b1)) begin
            ray_abort[r] = 1'b1;
            ray_state[r] = RAY_READY;
            aborted++;
            break;
          end
        end
      end

      // Commit phases: drain one epoch's rays, rewrite its table and bricks
      if (traffic && cycle - phase_start > PHASE_CYCLES && !epoch_drain[0] && !epoch_drain[1] &&
          token_left == 0) begin
        epoch_open[phase_epoch]  = 1'b0;
        epoch_drain[phase_epoch] = 1'b1;
        // Slow memory for the draining epoch keeps some of its fills in flight
        // until its invalidates arrive
        for (int i = 0; i < responses.size(); i++) begin
          if (responses[i].next == 0 && owned_key(
                  responses[i].port, responses[i].key, phase_epoch
              )) begin
            responses[i].ready = responses[i].ready + 600;
          end
        end
        phase_epoch = 1 - phase_epoch;
        phase_start = cycle;
      end

      for (int r = 0; r < RAYS; r++) begin
        if (ray_state[r] == RAY_PARKED && cycle - ray_since[r] > PARK_LIMIT) begin
          fail($sformatf("ray %0d parked since cycle %0d and never woken", r, ray_since[r]));
          ray_since[r] = cycle;
        end
      end

      // ----------------------------------------------------------------------
      // Issue
      // ----------------------------------------------------------------------

      grid_valid <= 1'b0;
      if (group_ray >= 0) begin
        grid_pass_t pass;
        expect_t    expected;
        automatic int cands[$];
        cands = group_cands;
        pass  = build_pass(group_ray, group_kind, 1'b0, 1'b1, cands, 0);
        grid <= pass;
        grid_valid <= 1'b1;
        expected.issued = cycle + 1;
        expected.side   = pass.side;
        expected.floor  = pass.floor;
        for (int l = 0; l < LANES; l++) expected.lane_cand[l] = l < cands.size() ? cands[l] : -1;
        expect_queue.push_back(expected);
        group_ray = -1;
      end else if (token_left > 0 && cycle >= token_start) begin
        grid_pass_t   pass;
        expect_t      expected;
        int           index;
        automatic int none     [$];
        index = INVALS - token_left;
        pass  = build_pass(0, PASS_TOKEN, 1'b1, 1'b1, none, index);
        grid <= pass;
        grid_valid <= 1'b1;
        expected.issued = cycle + 1;
        expected.side   = pass.side;
        expected.floor  = pass.floor;
        for (int l = 0; l < LANES; l++) expected.lane_cand[l] = -1;
        expect_queue.push_back(expected);
        token_queue.push_back(token_epoch * 16 + index);
        token_left--;
      end else if ($urandom_range(0, 19) != 0) begin
        int start;
        start = $urandom_range(0, RAYS - 1);
        for (int k = 0; k < RAYS; k++) begin
          int r;
          r = (start + k) % RAYS;
          if (ray_state[r] == RAY_READY) begin
            grid_pass_t   pass;
            expect_t      expected;
            automatic int cands    [$];
            pass_kind_e   kind;
            ray_state[r]  = RAY_FLIGHT;
            ray_flag[r]   = 1'b0;
            ray_served[r] = '0;
            ray_error[r]  = 1'b0;
            ray_park[r]   = 1'b0;
            ray_return[r] = -1;
            if (ray_abort[r]) begin
              kind = PASS_FINISH;
            end else begin
              kind = ray_pending[r] == 8'((1 << ray_count[r]) - 1) ? PASS_STEP : PASS_REPLAY;
              for (int c = 0; c < CANDS; c++) begin
                if (ray_pending[r][c]) cands.push_back(c);
              end
            end
            group_cands = {};
            while (cands.size() > 4) group_cands.push_front(cands.pop_back());
            pass = build_pass(r, kind, 1'b1, group_cands.size() == 0, cands, 0);
            grid <= pass;
            grid_valid <= 1'b1;
            expected.issued = cycle + 1;
            expected.side   = pass.side;
            expected.floor  = pass.floor;
            for (int l = 0; l < LANES; l++)
            expected.lane_cand[l] = l < cands.size() ? cands[l] : -1;
            expect_queue.push_back(expected);
            if (group_cands.size() > 0) begin
              group_ray  = r;
              group_kind = kind;
            end
            break;
          end
        end
      end

      if (cycle == TRAFFIC_CYCLES) traffic = 1'b0;
    end
  end

  // ==========================================================================
  // End of test
  // ==========================================================================

  initial begin
    bit busy;
    wait (rst_n);
    wait (cycle == TRAFFIC_CYCLES);
    busy = 1'b1;
    while (busy && cycle < TRAFFIC_CYCLES + DRAIN_LIMIT) begin
      @(posedge clk);
      busy = token_left != 0 || epoch_drain[0] || epoch_drain[1];
      for (int r = 0; r < RAYS; r++) begin
        if (ray_state[r] != RAY_FREE) busy = 1'b1;
      end
      if (!idle) busy = 1'b1;
    end
    if (busy) fail("rays or fills still busy at the end of the drain");
    else poison_phase();
    $display("admitted %0d finished %0d aborted %0d commits %0d", admitted, finished, aborted,
             commits);
    $display("lookups %0d hits %0d misses %0d conflicts %0d fills %0d", stat_lookups, stat_hits,
             stat_misses, stat_conflicts, stat_fills);
    $display("lanes: samples %0d margins %0d pending %0d errors %0d", cover_samples, cover_margins,
             cover_pending, cover_error_lanes);
    $display("cover: four misses %0d, merge at free %0d, poison %0d (in flight %0d)",
             cover_four_misses, cover_freeing_merge, cover_poison, cover_poison_in_flight);
    $display("cover: full file %0d, reserve %0d, reserved allocation %0d, error install %0d",
             cover_full_file, cover_reserve, cover_reserved_alloc, cover_error_install);
    $display("cover: free with waiter %0d, forced fill %0d, bank conflict %0d, bypass %0d",
             cover_free_waiter, cover_forced_fill, cover_bank_conflict, cover_bypass);
    $display("cover: wake at return %0d, line steal %0d, poison at a final beat %0d, release %0d",
             cover_wake_return, cover_line_steal, cover_poison_beat, cover_release);
    $display("cover: lookup at free %0d, set held %0d, join at free %0d", cover_freeing_lookup,
             cover_set_held, cover_join_at_free);
    $display("cover: fresh MSHR beside a poisoned one %0d, third entry of a sub-bank %0d",
             cover_fresh_beside_poisoned, cover_third_entry);
    if (cover_four_misses == 0) fail("not covered: four lanes missing on four bricks");
    if (cover_freeing_lookup == 0) fail("not covered: lookup in an MSHR freeing cycle");
    if (cover_freeing_merge == 0) fail("not covered: merge in an MSHR freeing cycle");
    if (cover_set_held == 0) fail("not covered: miss with every way of its set held");
    if (cover_join_at_free == 0) fail("not covered: full-file join in a freeing cycle");
    if (cover_fresh_beside_poisoned == 0) fail("not covered: fresh MSHR beside a poisoned one");
    if (cover_poison_in_flight == 0) fail("not covered: invalidate of an in-flight fill");
    if (cover_full_file == 0 || cover_reserve == 0 || cover_reserved_alloc == 0) begin
      fail("not covered: full MSHR file with reservations");
    end
    if (cover_error_install == 0 || cover_error_lanes == 0) fail("not covered: fill error line");
    if (cover_free_waiter == 0) fail("not covered: slot free with waiter bits");
    if (cover_forced_fill == 0) fail("not covered: forced fill write");
    if (cover_bank_conflict == 0) fail("not covered: bank conflict");
    if (cover_third_entry == 0) fail("not covered: third entry of a sub-bank");
    if (cover_bypass == 0) fail("not covered: previous-cycle allocation bypass");
    if (cover_release == 0) fail("not covered: unused reservation released");
    if (cover_poison_beat == 0) fail("not covered: invalidate at the final beat of a fill");
    if (!set_thrash_done || !line_thrash_done || !done_reservation_done || !pin_replay_done ||
        !way_owner_done || !holder_leaves_done || !reissue_done || !atlas_move_done) begin
      fail("directed cases still running at the end of the test");
    end
    errors += set_thrash_errors + line_thrash_errors + done_reservation_errors +
        pin_replay_errors + way_owner_errors + holder_leaves_errors + reissue_errors +
        atlas_move_errors;
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule
