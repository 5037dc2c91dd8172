// ============================================================================
// chf_bcache.sv : indirection and brick cache with MSHRs
// ============================================================================

module chf_bcache
  import chf_pkg::*;
#(
    parameter chf_cfg_t CFG = CHF_CFG
) (
    input logic clk_i,
    input logic rst_ni,
    input logic grid_valid_i,
    input grid_pass_t grid_i,
    output logic sample_valid_o,
    output sample_pass_t sample_o,
    input epoch_params_t [MAX_EPOCHS-1:0] params_i,
    input addr_t atlas_base_i,
    output inst_t token_index_o,
    input inval_entry_t token_inval_i,
    output logic token_done_valid_o,
    output token_done_t token_done_o,
    output logic wake_valid_o,
    output logic [CFG.rays-1:0] wake_mask_o,
    input logic slot_free_valid_i,
    input slot_t slot_free_i,
    output logic [1:0] rd_req_valid_o,
    input logic [1:0] rd_req_ready_i,
    output mem_rd_req_t [1:0] rd_req_o,
    input logic [1:0] rd_beat_valid_i,
    output logic [1:0] rd_beat_ready_o,
    input mem_rd_beat_t [1:0] rd_beat_i,
    output bcache_stat_t stat_o,
    output logic idle_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned RAYS = CFG.rays;
  localparam int unsigned RAY_W = $clog2(RAYS);
  localparam int unsigned MSHRS = CFG.mshrs;
  localparam int unsigned MSHR_W = MSHRS > 1 ? $clog2(MSHRS) : 1;
  localparam int unsigned SETS = CFG.cache_sets;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned WAYS = CFG.cache_ways;
  localparam int unsigned WAY_W = WAYS > 1 ? $clog2(WAYS) : 1;
  localparam int unsigned IND_SETS = CFG.ind_sets;
  localparam int unsigned IND_SET_W = $clog2(IND_SETS);
  localparam int unsigned IND_WAYS = CFG.ind_ways;
  localparam int unsigned IND_WAY_W = IND_WAYS > 1 ? $clog2(IND_WAYS) : 1;
  localparam int unsigned ENTRY_WAY_W = WAY_W > IND_WAY_W ? WAY_W : IND_WAY_W;
  localparam int unsigned IND_ADDR_W = IND_SET_W + IND_WAY_W;
  localparam int unsigned OFFSET_W = $clog2(BEAT_BYTES);
  localparam int unsigned LINE_W = ADDR_W - OFFSET_W;
  localparam int unsigned BRICK_OFFSET_W = $clog2(BRICK_BYTES);
  localparam int unsigned BANKS = 8;
  localparam int unsigned ROW_W = 3;
  localparam int unsigned ENTRY_W = 16;
  localparam int unsigned ENTRIES_W = $clog2(DATA_W / ENTRY_W);

  localparam int unsigned REQ_BRICK = 0;
  localparam int unsigned REQ_IND = 1;

  // Fill buffer depth and the wait after which a beat takes its cycle
  localparam int unsigned FILL_DEPTH = 4;
  localparam int unsigned FILL_WAIT = 1;
  localparam int unsigned FILL_COUNT_W = $clog2(FILL_DEPTH + 1);
  localparam int unsigned WAIT_W = $clog2(FILL_WAIT + 1);

  // ==========================================================================
  // Stage latencies
  // ==========================================================================

  localparam int unsigned ADDRESS_LATENCY = 1;
  localparam int unsigned IND_LOOKUP_LATENCY = 1;
  localparam int unsigned IND_READ_LATENCY = RAM_READ_LATENCY;
  localparam int unsigned ENTRY_LATENCY = 1;
  localparam int unsigned BRICK_LOOKUP_LATENCY = 1;
  localparam int unsigned BANK_READ_LATENCY = RAM_READ_LATENCY;
  localparam int unsigned SAMPLE_LATENCY = 1;
  localparam int unsigned LATENCY = ADDRESS_LATENCY + IND_LOOKUP_LATENCY + IND_READ_LATENCY +
      ENTRY_LATENCY + BRICK_LOOKUP_LATENCY + BANK_READ_LATENCY + SAMPLE_LATENCY;

  // Cycle of each stage after the pass enters
  localparam int unsigned AT_IND_LOOKUP = ADDRESS_LATENCY;
  localparam int unsigned AT_IND_READ = AT_IND_LOOKUP + IND_LOOKUP_LATENCY;
  localparam int unsigned AT_ENTRY = AT_IND_READ + IND_READ_LATENCY;
  localparam int unsigned AT_BRICK_LOOKUP = AT_ENTRY + ENTRY_LATENCY;
  localparam int unsigned AT_BANK_READ = AT_BRICK_LOOKUP + BRICK_LOOKUP_LATENCY;
  localparam int unsigned AT_SAMPLE = AT_BANK_READ + BANK_READ_LATENCY;

  if ((1 << SET_W) != SETS || (1 << IND_SET_W) != IND_SETS) begin : g_sets_check
    $error("chf_bcache needs power-of-two set counts");
  end

  if (CFG.sampler_lanes != LANES) begin : g_lanes_check
    $error("chf_bcache has %0d lanes, not %0d", LANES, CFG.sampler_lanes);
  end

  // ==========================================================================
  // Types
  // ==========================================================================

  typedef enum logic [2:0] {
    STATE_NONE     = 3'd0,
    STATE_FALLBACK = 3'd1,
    STATE_LINE     = 3'd2,
    STATE_MARGIN   = 3'd3,
    STATE_BRICK    = 3'd4,
    STATE_SAMPLE   = 3'd5,
    STATE_PENDING  = 3'd6,
    STATE_ERROR    = 3'd7
  } state_e;

  typedef logic [LINE_W-IND_SET_W-1:0] ind_tag_t;
  typedef logic [ATLAS_SLOT_W-SET_W-1:0] brick_tag_t;

  typedef struct packed {
    state_e state;
    logic   park;
    logic   miss;
  } status_t;

  typedef struct packed {
    logic       valid;
    cand_t      cand;
    logic       outside;
    fix_t       margin;
    dscale_t    dist_scale;
    logic [2:0] cell_x;
    logic [2:0] cell_y;
    logic [2:0] cell_z;
    logic [7:0] weight_x;
    logic [7:0] weight_y;
    logic [7:0] weight_z;
  } carry_lane_t;

  typedef struct packed {
    side_t                   side;
    fix_t                    floor;
    carry_lane_t [LANES-1:0] lane;
  } carry_t;

  typedef struct packed {
    status_t [LANES-1:0]             status;
    logic [LANES-1:0][ENTRIES_W-1:0] entry;
  } line_wait_t;

  // ==========================================================================
  // Pass carry
  // ==========================================================================

  carry_t carry_in;
  carry_t carry_lookup;
  carry_t carry_read;
  carry_t carry_entry;
  carry_t carry_brick;
  carry_t carry_bank;
  carry_t carry_out;
  logic   valid_lookup;
  logic   valid_read;
  logic   valid_entry;
  logic   valid_brick;
  logic   valid_bank;
  logic   valid_out;

  always_comb begin
    carry_in.side  = grid_i.side;
    carry_in.floor = grid_i.floor;
    for (int unsigned l = 0; l < LANES; l++) begin
      carry_in.lane[l].valid      = grid_i.lane[l].valid;
      carry_in.lane[l].cand       = grid_i.lane[l].cand;
      carry_in.lane[l].outside    = grid_i.lane[l].outside;
      carry_in.lane[l].margin     = grid_i.lane[l].margin;
      carry_in.lane[l].dist_scale = grid_i.lane[l].dist_scale;
      carry_in.lane[l].cell_x     = grid_i.lane[l].cell_x;
      carry_in.lane[l].cell_y     = grid_i.lane[l].cell_y;
      carry_in.lane[l].cell_z     = grid_i.lane[l].cell_z;
      carry_in.lane[l].weight_x   = grid_i.lane[l].weight_x;
      carry_in.lane[l].weight_y   = grid_i.lane[l].weight_y;
      carry_in.lane[l].weight_z   = grid_i.lane[l].weight_z;
    end
  end

  chf_delay #(
      .T      (carry_t),
      .LATENCY(ADDRESS_LATENCY)
  ) u_carry_address (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(grid_valid_i),
      .data_i (carry_in),
      .valid_o(valid_lookup),
      .data_o (carry_lookup)
  );

  chf_delay #(
      .T      (carry_t),
      .LATENCY(IND_LOOKUP_LATENCY)
  ) u_carry_ind_lookup (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_lookup),
      .data_i (carry_lookup),
      .valid_o(valid_read),
      .data_o (carry_read)
  );

  chf_delay #(
      .T      (carry_t),
      .LATENCY(IND_READ_LATENCY)
  ) u_carry_ind_read (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_read),
      .data_i (carry_read),
      .valid_o(valid_entry),
      .data_o (carry_entry)
  );

  chf_delay #(
      .T      (carry_t),
      .LATENCY(ENTRY_LATENCY)
  ) u_carry_entry (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_entry),
      .data_i (carry_entry),
      .valid_o(valid_brick),
      .data_o (carry_brick)
  );

  chf_delay #(
      .T      (carry_t),
      .LATENCY(BRICK_LOOKUP_LATENCY)
  ) u_carry_brick_lookup (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_brick),
      .data_i (carry_brick),
      .valid_o(valid_bank),
      .data_o (carry_bank)
  );

  chf_delay #(
      .T      (carry_t),
      .LATENCY(BANK_READ_LATENCY + SAMPLE_LATENCY)
  ) u_carry_bank (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_bank),
      .data_i (carry_bank),
      .valid_o(valid_out),
      .data_o (carry_out)
  );

  logic             ray_pass_read;
  logic             ray_pass_bank;
  logic [RAY_W-1:0] ray_read;
  logic [RAY_W-1:0] ray_bank;

  assign ray_pass_read = valid_read && carry_read.side.kind != PASS_TOKEN;
  assign ray_pass_bank = valid_bank && carry_bank.side.kind != PASS_TOKEN;
  assign ray_read      = carry_read.side.slot[RAY_W-1:0];
  assign ray_bank      = carry_bank.side.slot[RAY_W-1:0];

  // ==========================================================================
  // Shared state: tags, MSHRs, waiters
  // ==========================================================================

  // Indirection tags
  logic         [    LANES-1:0][     LINE_W-1:0] ind_key;
  logic         [    LANES-1:0]                  ind_tag_hit;
  logic         [    LANES-1:0][  IND_WAY_W-1:0] ind_tag_way;
  logic         [    LANES-1:0]                  ind_tag_error;
  logic         [    LANES-1:0]                  ind_tag_bypass;
  logic                                          ind_victim_found;
  logic         [IND_WAY_W-1:0]                  ind_victim_way;
  logic         [ IND_WAYS-1:0]                  ind_held;
  logic                                          ind_install;
  logic                                          range_apply;
  logic         [   LINE_W-1:0]                  range_low_q;
  logic         [     LINE_W:0]                  range_high_q;
  logic                                          range_q;

  // Brick tags
  atlas_slot_t  [    LANES-1:0]                  brick_key;
  logic         [    LANES-1:0]                  brick_tag_hit;
  logic         [    LANES-1:0][      WAY_W-1:0] brick_tag_way;
  logic         [    LANES-1:0]                  brick_tag_error;
  logic         [    LANES-1:0]                  brick_tag_bypass;
  logic                                          brick_victim_found;
  logic         [    WAY_W-1:0]                  brick_victim_way;
  logic         [     WAYS-1:0]                  brick_held;
  logic                                          brick_install;
  logic                                          inval_apply;
  inval_entry_t                                  inval_q;

  // MSHR lookups
  logic         [    LANES-1:0]                  ind_mshr_match;
  logic         [    LANES-1:0][     MSHR_W-1:0] ind_mshr_index;
  logic         [    LANES-1:0]                  brick_mshr_match;
  logic         [    LANES-1:0][     MSHR_W-1:0] brick_mshr_index;

  // Allocation
  logic         [          1:0]                  request;
  logic         [          1:0][      RAY_W-1:0] request_ray;
  logic         [          1:0][     LINE_W-1:0] request_key;
  logic         [          1:0][ENTRY_WAY_W-1:0] request_way;
  logic         [          1:0]                  request_found;
  addr_t        [          1:0]                  request_addr;
  logic         [          1:0]                  grant;
  logic         [          1:0]                  full;
  logic         [          1:0]                  blocked;
  logic         [          1:0]                  lost;
  logic         [          1:0][     MSHR_W-1:0] holder;
  logic         [   MSHR_W-1:0]                  grant_index;
  logic                                          last_valid;
  logic                                          last_ind;
  logic         [   LINE_W-1:0]                  last_key;
  logic         [   MSHR_W-1:0]                  last_index;

  // MSHR state
  logic         [    MSHRS-1:0]                  mshr_live;
  logic         [    MSHRS-1:0]                  mshr_active;
  logic         [    MSHRS-1:0]                  mshr_poisoned;
  logic         [    MSHRS-1:0]                  mshr_settled;
  logic         [    MSHRS-1:0]                  mshr_error;
  logic         [    MSHRS-1:0]                  mshr_ind;
  logic         [    MSHRS-1:0][     LINE_W-1:0] mshr_key;
  logic         [    MSHRS-1:0][ENTRY_WAY_W-1:0] mshr_way;
  logic         [    MSHRS-1:0]                  poison;
  logic         [    MSHRS-1:0]                  stop;

  // Waiters and reservations
  logic         [          1:0]                  merge;
  logic         [          1:0][      MSHRS-1:0] merge_target;
  logic         [          1:0]                  direct;
  logic         [          1:0]                  join_full;
  logic                                          full_waiting;
  logic                                          pick_valid;
  logic         [    RAY_W-1:0]                  pick;
  logic                                          reserve_open;
  logic                                          reserve;
  logic         [     RAYS-1:0]                  waiting;
  logic                                          group_start;
  logic                                          group_end;

  // Fills
  mem_rd_beat_t                                  fill_head;
  logic         [   MSHR_W-1:0]                  fill_index;
  mem_rd_beat_t                                  ind_beat_q;
  logic                                          brick_free;
  logic         [   MSHR_W-1:0]                  brick_free_index;
  logic                                          brick_beat_error;
  logic                                          ind_free;
  logic         [   MSHR_W-1:0]                  ind_free_index;
  logic                                          ind_write;

  // Tag arrays, for the checks
  logic         [ IND_SETS-1:0][   IND_WAYS-1:0] ind_tag_valid;
  ind_tag_t     [ IND_SETS-1:0][   IND_WAYS-1:0] ind_tag_key;
  logic         [     SETS-1:0][       WAYS-1:0] brick_tag_valid;
  brick_tag_t   [     SETS-1:0][       WAYS-1:0] brick_tag_key;

  // ==========================================================================
  // Address stage
  // ==========================================================================

  logic         [    LANES-1:0]                  need_lookup;
  logic         [    LANES-1:0][     LINE_W-1:0] line_lookup;
  logic         [    LANES-1:0][  ENTRIES_W-1:0] entry_lookup;
  logic         [   ADDR_W-1:1]                  ind_base_in;
  logic         [   LINE_W-1:0]                  inval_base_in;
  logic         [         15:0]                  inval_lines_in;

  assign ind_base_in    = params_i[grid_i.side.epoch].scalars.ind_base[ADDR_W-1:1];
  assign inval_base_in  = params_i[grid_i.side.epoch].scalars.ind_inval_base[ADDR_W-1:OFFSET_W];
  assign inval_lines_in = params_i[grid_i.side.epoch].scalars.ind_inval_lines;

  // Entries are 16 bits, so the sum starts at bit 1 and IND_BASE bit 0 drops
  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < LANES; l++) begin
      logic [ADDR_W-1:1] address;
      address = ind_base_in + (ADDR_W - 1)'(grid_i.lane[l].ind_index);
      need_lookup[l]  <= grid_i.lane[l].valid && !grid_i.lane[l].outside &&
          (grid_i.side.kind == PASS_STEP || grid_i.side.kind == PASS_REPLAY);
      line_lookup[l] <= address[ADDR_W-1:OFFSET_W];
      entry_lookup[l] <= address[OFFSET_W-1:1];
    end
  end

  // The indirection range of a commit rides on token 0, and its end is summed
  // here so that the tag compare has only comparators.
  always_ff @(posedge clk_i) begin
    range_q      <= grid_i.side.kind == PASS_TOKEN && grid_i.side.token_index == '0 &&
        inval_lines_in != '0;
    range_low_q <= inval_base_in;
    range_high_q <= {1'b0, inval_base_in} + (LINE_W + 1)'(inval_lines_in);
  end

  // ==========================================================================
  // Indirection lookup stage
  // ==========================================================================

  logic [LANES-1:0]            need_ind;
  logic [LANES-1:0][LANES-1:0] line_equal;

  for (genvar l = 0; l < LANES; l++) begin : g_ind_lookup
    assign need_ind[l] = valid_lookup && need_lookup[l];
    assign ind_key[l]  = line_lookup[l];
    for (genvar k = 0; k < LANES; k++) begin : g_equal
      assign line_equal[l][k] = line_lookup[l] == line_lookup[k];
    end
  end

  assign range_apply = valid_lookup && range_q;

  // Lookup results, registered for the allocation stage
  logic [LANES-1:0]                s2_need;
  logic [LANES-1:0]                s2_hit;
  logic [LANES-1:0]                s2_error;
  logic [LANES-1:0][IND_WAY_W-1:0] s2_way;
  logic [LANES-1:0]                s2_match;
  logic [LANES-1:0][   MSHR_W-1:0] s2_index;
  logic [LANES-1:0][   LINE_W-1:0] s2_key;
  logic [LANES-1:0][    LANES-1:0] s2_equal;
  logic [LANES-1:0][ENTRIES_W-1:0] s2_entry;

  always_ff @(posedge clk_i) begin
    s2_need  <= need_ind;
    s2_hit   <= ind_tag_hit;
    s2_error <= ind_tag_error;
    s2_way   <= ind_tag_way;
    s2_match <= ind_mshr_match;
    s2_index <= ind_mshr_index;
    s2_key   <= line_lookup;
    s2_equal <= line_equal;
    s2_entry <= entry_lookup;
  end

  chf_bcache_tags #(
      .SETS (IND_SETS),
      .WAYS (IND_WAYS),
      .KEY_W(LINE_W),
      .PORTS(LANES),
      .RANGE(1'b1)
  ) u_ind_tags (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lookup_key_i   (ind_key),
      .lookup_hit_o   (ind_tag_hit),
      .lookup_way_o   (ind_tag_way),
      .lookup_error_o (ind_tag_error),
      .lookup_bypass_o(ind_tag_bypass),
      .victim_set_i   (request_key[REQ_IND][IND_SET_W-1:0]),
      .victim_held_i  (ind_held),
      .victim_found_o (ind_victim_found),
      .victim_way_o   (ind_victim_way),
      .clear_i        (grant[REQ_IND]),
      .clear_set_i    (request_key[REQ_IND][IND_SET_W-1:0]),
      .clear_way_i    (ind_victim_way),
      .install_i      (ind_install),
      .install_key_i  (mshr_key[ind_free_index]),
      .install_way_i  (mshr_way[ind_free_index][IND_WAY_W-1:0]),
      .install_error_i(ind_beat_q.error),
      .inval_i        (1'b0),
      .inval_key_i    ('0),
      .range_i        (range_apply),
      .range_low_i    (range_low_q),
      .range_high_i   (range_high_q),
      .valid_o        (ind_tag_valid),
      .tag_o          (ind_tag_key)
  );

  // ==========================================================================
  // Indirection allocation and read stage
  // ==========================================================================

  logic       [ LANES-1:0]                 need_alloc_ind;
  logic       [ LANES-1:0]                 line_read;
  logic       [ LANES-1:0][IND_ADDR_W-1:0] line_read_addr;
  logic       [ LANES-1:0][    DATA_W-1:0] line_data;
  logic                                    request_lane_valid_ind;
  logic       [LANE_W-1:0]                 request_lane_ind;
  logic       [ LANES-1:0]                 park_ind;
  logic       [ LANES-1:0]                 miss_ind;
  line_wait_t                              line_wait_early;
  line_wait_t                              line_wait_late;
  logic                                    line_wait_valid;

  for (genvar l = 0; l < LANES; l++) begin : g_ind_read
    assign need_alloc_ind[l] = valid_read && s2_need[l];
    assign line_read[l]      = need_alloc_ind[l] && s2_hit[l] && !s2_error[l] && !ind_write;
    assign line_read_addr[l] = {s2_key[l][IND_SET_W-1:0], s2_way[l]};
  end

  chf_bcache_miss #(
      .CFG  (CFG),
      .KEY_W(LINE_W)
  ) u_ind_miss (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .need_i        (need_alloc_ind),
      .hit_i         (s2_hit),
      .match_i       (s2_match),
      .index_i       (s2_index),
      .key_i         (s2_key),
      .equal_i       (s2_equal),
      .last_valid_i  (last_valid && last_ind),
      .last_key_i    (last_key),
      .last_index_i  (last_index),
      .active_i      (mshr_active),
      .stop_i        (stop),
      .grant_i       (grant[REQ_IND]),
      .full_i        (full[REQ_IND]),
      .blocked_i     (blocked[REQ_IND]),
      .lost_i        (lost[REQ_IND]),
      .holder_i      (holder[REQ_IND]),
      .request_o     (request_lane_valid_ind),
      .request_lane_o(request_lane_ind),
      .merge_o       (merge[REQ_IND]),
      .merge_target_o(merge_target[REQ_IND]),
      .direct_o      (direct[REQ_IND]),
      .join_o        (join_full[REQ_IND]),
      .park_o        (park_ind),
      .miss_o        (miss_ind)
  );

  assign request[REQ_IND]       = request_lane_valid_ind;
  assign request_ray[REQ_IND]   = ray_read;
  assign request_key[REQ_IND]   = s2_key[request_lane_ind];
  assign request_way[REQ_IND]   = ENTRY_WAY_W'(ind_victim_way);
  assign request_found[REQ_IND] = ind_victim_found;
  assign request_addr[REQ_IND]  = {s2_key[request_lane_ind], OFFSET_W'(0)};

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      status_t status;
      status.park = 1'b0;
      status.miss = 1'b0;
      if (!valid_read || !carry_read.lane[l].valid) begin
        status.state = STATE_NONE;
      end else if (carry_read.lane[l].outside || !s2_need[l]) begin
        status.state = STATE_FALLBACK;
      end else if (s2_hit[l] && s2_error[l]) begin
        status.state = STATE_ERROR;
      end else if (s2_hit[l]) begin
        status.state = ind_write ? STATE_PENDING : STATE_LINE;
      end else begin
        status.state = STATE_PENDING;
        status.park  = park_ind[l];
        status.miss  = miss_ind[l];
      end
      line_wait_early.status[l] = status;
    end
    line_wait_early.entry = s2_entry;
  end

  chf_bcache_lines #(
      .CFG(CFG)
  ) u_lines (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .read_i(line_read),
      .read_addr_i(line_read_addr),
      .write_i(ind_write),
      .write_addr_i({
        mshr_key[ind_free_index][IND_SET_W-1:0], mshr_way[ind_free_index][IND_WAY_W-1:0]
      }),
      .write_data_i(ind_beat_q.data),
      .read_data_o(line_data)
  );

  chf_delay #(
      .T      (line_wait_t),
      .LATENCY(IND_READ_LATENCY)
  ) u_line_wait (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_read),
      .data_i (line_wait_early),
      .valid_o(line_wait_valid),
      .data_o (line_wait_late)
  );

  // The first pass of a group arms a reservation granted before it, and its
  // ray leaves the full-file mask until the group finds the file full again
  assign group_start = ray_pass_read && carry_read.side.group_first;

  // ==========================================================================
  // Entry stage
  // ==========================================================================

  status_t [LANES-1:0] s5_status;
  atlas_slot_t [LANES-1:0] s5_slot;

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < LANES; l++) begin
      logic [ENTRY_W-1:0] entry;
      status_t status;
      entry  = line_data[l][ENTRY_W*line_wait_late.entry[l]+:ENTRY_W];
      status = line_wait_late.status[l];
      if (status.state == STATE_LINE) begin
        status.state = entry[ENTRY_W-1] ? STATE_BRICK : STATE_MARGIN;
      end
      s5_status[l] <= status;
      s5_slot[l]   <= entry[ATLAS_SLOT_W-1:0];
    end
  end

  // The invalidate entry is fetched one stage ahead of its use, so the mux in
  // the staging bank and the tag compare sit in different cycles.
  assign token_index_o = carry_entry.side.token_index;

  always_ff @(posedge clk_i) begin
    inval_q <= token_inval_i;
  end

  // ==========================================================================
  // Brick lookup stage
  // ==========================================================================

  logic [LANES-1:0]                       need_brick;
  logic [LANES-1:0][LANES-1:0]            slot_equal;
  logic [LANES-1:0][BANKS-1:0][ROW_W-1:0] row_brick;
  logic [LANES-1:0][BANKS-1:0][ROW_W-1:0] position_brick;

  // Upper two bits of the footprint coordinate with the given parity
  function automatic logic [2:1] footprint_half(logic [2:0] coordinate, logic parity);
    return 2'((coordinate + 3'(coordinate[0] ^ parity)) >> 1);
  endfunction

  for (genvar l = 0; l < LANES; l++) begin : g_brick_lookup
    assign need_brick[l] = valid_brick && s5_status[l].state == STATE_BRICK;
    assign brick_key[l]  = s5_slot[l];
    for (genvar k = 0; k < LANES; k++) begin : g_equal
      assign slot_equal[l][k] = s5_slot[l] == s5_slot[k];
    end

    // Footprint sample of each parity bank, and its row and position
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic [2:1] x;
      logic [2:1] y;
      logic [2:1] z;
      assign x = footprint_half(carry_brick.lane[l].cell_x, 1'(b % 2));
      assign y = footprint_half(carry_brick.lane[l].cell_y, 1'((b / 2) % 2));
      assign z = footprint_half(carry_brick.lane[l].cell_z, 1'(b / 4));
      assign row_brick[l][b] = {z, y[2]};
      assign position_brick[l][b] = {y[1], x};
    end
  end

  assign inval_apply = valid_brick && carry_brick.side.kind == PASS_TOKEN && inval_q.valid;

  logic        [LANES-1:0]                        s6_need;
  logic        [LANES-1:0]                        s6_hit;
  logic        [LANES-1:0]                        s6_error;
  logic        [LANES-1:0][ WAY_W-1:0]            s6_way;
  logic        [LANES-1:0]                        s6_match;
  logic        [LANES-1:0][MSHR_W-1:0]            s6_index;
  atlas_slot_t [LANES-1:0]                        s6_slot;
  logic        [LANES-1:0][ LANES-1:0]            s6_equal;
  logic        [LANES-1:0][ BANKS-1:0][ROW_W-1:0] s6_row;
  logic        [LANES-1:0][ BANKS-1:0][ROW_W-1:0] s6_position;
  addr_t       [LANES-1:0]                        s6_addr;
  status_t     [LANES-1:0]                        s6_status;

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < LANES; l++) begin
      s6_addr[l] <= {
        atlas_base_i[ADDR_W-1:BRICK_OFFSET_W] + (ADDR_W - BRICK_OFFSET_W)'(s5_slot[l]),
        BRICK_OFFSET_W'(0)
      };
    end
    s6_need     <= need_brick;
    s6_hit      <= brick_tag_hit;
    s6_error    <= brick_tag_error;
    s6_way      <= brick_tag_way;
    s6_match    <= brick_mshr_match;
    s6_index    <= brick_mshr_index;
    s6_slot     <= s5_slot;
    s6_equal    <= slot_equal;
    s6_row      <= row_brick;
    s6_position <= position_brick;
    s6_status   <= s5_status;
  end

  chf_bcache_tags #(
      .SETS (SETS),
      .WAYS (WAYS),
      .KEY_W(ATLAS_SLOT_W),
      .PORTS(LANES),
      .RANGE(1'b0)
  ) u_brick_tags (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lookup_key_i   (brick_key),
      .lookup_hit_o   (brick_tag_hit),
      .lookup_way_o   (brick_tag_way),
      .lookup_error_o (brick_tag_error),
      .lookup_bypass_o(brick_tag_bypass),
      .victim_set_i   (request_key[REQ_BRICK][SET_W-1:0]),
      .victim_held_i  (brick_held),
      .victim_found_o (brick_victim_found),
      .victim_way_o   (brick_victim_way),
      .clear_i        (grant[REQ_BRICK]),
      .clear_set_i    (request_key[REQ_BRICK][SET_W-1:0]),
      .clear_way_i    (brick_victim_way),
      .install_i      (brick_install),
      .install_key_i  (mshr_key[brick_free_index][ATLAS_SLOT_W-1:0]),
      .install_way_i  (mshr_way[brick_free_index][WAY_W-1:0]),
      .install_error_i(mshr_error[brick_free_index] || fill_head.error),
      .inval_i        (inval_apply),
      .inval_key_i    (inval_q.slot),
      .range_i        (1'b0),
      .range_low_i    ('0),
      .range_high_i   ('0),
      .valid_o        (brick_tag_valid),
      .tag_o          (brick_tag_key)
  );

  // Copy token report
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_done_valid_o <= 1'b0;
    end else begin
      token_done_valid_o <= valid_brick && carry_brick.side.kind == PASS_TOKEN;
    end
  end

  always_ff @(posedge clk_i) begin
    token_done_o.epoch <= carry_brick.side.epoch;
    token_done_o.index <= carry_brick.side.token_index;
    token_done_o.last  <= carry_brick.side.token_index == inst_t'(INVALS - 1);
  end

  // ==========================================================================
  // Brick allocation and bank stage
  // ==========================================================================

  logic    [ LANES-1:0]                 need_alloc_brick;
  logic    [ LANES-1:0]                 bank_read;
  logic    [ LANES-1:0]                 bank_served;
  logic    [ LANES-1:0][SET_W-1:0]      bank_set;
  logic    [ LANES-1:0][BANKS-1:0][7:0] bank_sample;
  logic                                 request_lane_valid_brick;
  logic    [LANE_W-1:0]                 request_lane_brick;
  logic    [ LANES-1:0]                 park_brick;
  logic    [ LANES-1:0]                 miss_brick;
  logic                                 fill_offer;
  logic                                 fill_force;
  logic                                 fill_write;
  status_t [ LANES-1:0]                 status_bank;
  status_t [ LANES-1:0]                 status_out;
  logic                                 status_out_valid;

  for (genvar l = 0; l < LANES; l++) begin : g_bank_stage
    assign need_alloc_brick[l] = valid_bank && s6_need[l];
    assign bank_read[l]        = need_alloc_brick[l] && s6_hit[l] && !s6_error[l];
    assign bank_set[l]         = s6_slot[l][SET_W-1:0];
  end

  chf_bcache_miss #(
      .CFG  (CFG),
      .KEY_W(ATLAS_SLOT_W)
  ) u_brick_miss (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .need_i        (need_alloc_brick),
      .hit_i         (s6_hit),
      .match_i       (s6_match),
      .index_i       (s6_index),
      .key_i         (s6_slot),
      .equal_i       (s6_equal),
      .last_valid_i  (last_valid && !last_ind),
      .last_key_i    (last_key[ATLAS_SLOT_W-1:0]),
      .last_index_i  (last_index),
      .active_i      (mshr_active),
      .stop_i        (stop),
      .grant_i       (grant[REQ_BRICK]),
      .full_i        (full[REQ_BRICK]),
      .blocked_i     (blocked[REQ_BRICK]),
      .lost_i        (lost[REQ_BRICK]),
      .holder_i      (holder[REQ_BRICK]),
      .request_o     (request_lane_valid_brick),
      .request_lane_o(request_lane_brick),
      .merge_o       (merge[REQ_BRICK]),
      .merge_target_o(merge_target[REQ_BRICK]),
      .direct_o      (direct[REQ_BRICK]),
      .join_o        (join_full[REQ_BRICK]),
      .park_o        (park_brick),
      .miss_o        (miss_brick)
  );

  assign request[REQ_BRICK]       = request_lane_valid_brick;
  assign request_ray[REQ_BRICK]   = ray_bank;
  assign request_key[REQ_BRICK]   = LINE_W'(s6_slot[request_lane_brick]);
  assign request_way[REQ_BRICK]   = ENTRY_WAY_W'(brick_victim_way);
  assign request_found[REQ_BRICK] = brick_victim_found;
  assign request_addr[REQ_BRICK]  = s6_addr[request_lane_brick];

  chf_bcache_banks #(
      .CFG    (CFG),
      .LATENCY(BANK_READ_LATENCY + SAMPLE_LATENCY)
  ) u_banks (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (bank_read),
      .way_i       (s6_way),
      .set_i       (bank_set),
      .row_i       (s6_row),
      .position_i  (s6_position),
      .served_o    (bank_served),
      .fill_i      (fill_offer),
      .fill_force_i(fill_force),
      .fill_way_i  (mshr_way[fill_index][WAY_W-1:0]),
      .fill_set_i  (mshr_key[fill_index][SET_W-1:0]),
      .fill_beat_i (fill_head.beat[3:0]),
      .fill_data_i (fill_head.data),
      .fill_write_o(fill_write),
      .sample_o    (bank_sample)
  );

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      status_bank[l] = s6_status[l];
      if (s6_status[l].state == STATE_BRICK) begin
        if (s6_hit[l] && s6_error[l]) begin
          status_bank[l].state = STATE_ERROR;
        end else if (s6_hit[l]) begin
          status_bank[l].state = bank_served[l] ? STATE_SAMPLE : STATE_PENDING;
        end else begin
          status_bank[l].state = STATE_PENDING;
          status_bank[l].park  = park_brick[l];
          status_bank[l].miss  = miss_brick[l];
        end
      end
    end
  end

  chf_delay #(
      .T      (status_t[LANES-1:0]),
      .LATENCY(BANK_READ_LATENCY + SAMPLE_LATENCY)
  ) u_status_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_bank),
      .data_i (status_bank),
      .valid_o(status_out_valid),
      .data_o (status_out)
  );

  // A reservation not used by the group that it armed is released at the end
  assign group_end = ray_pass_bank && carry_bank.side.group_last;

  // ==========================================================================
  // MSHR file and waiters
  // ==========================================================================

  assign reserve   = pick_valid && reserve_open;

  chf_bcache_mshr #(
      .CFG(CFG)
  ) u_mshr (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ind_key_i          (ind_key),
      .ind_match_o        (ind_mshr_match),
      .ind_index_o        (ind_mshr_index),
      .brick_key_i        (brick_key),
      .brick_match_o      (brick_mshr_match),
      .brick_index_o      (brick_mshr_index),
      .ind_held_set_i     (request_key[REQ_IND][IND_SET_W-1:0]),
      .ind_held_o         (ind_held),
      .brick_held_set_i   (request_key[REQ_BRICK][SET_W-1:0]),
      .brick_held_o       (brick_held),
      .range_i            (range_apply),
      .range_low_i        (range_low_q),
      .range_high_i       (range_high_q),
      .inval_i            (inval_apply),
      .inval_slot_i       (inval_q.slot),
      .poison_o           (poison),
      .request_i          (request),
      .request_ray_i      (request_ray),
      .request_key_i      (request_key),
      .request_way_i      (request_way),
      .request_found_i    (request_found),
      .request_addr_i     (request_addr),
      .full_waiting_i     (full_waiting),
      .grant_o            (grant),
      .full_o             (full),
      .blocked_o          (blocked),
      .lost_o             (lost),
      .holder_o           (holder),
      .grant_index_o      (grant_index),
      .last_valid_o       (last_valid),
      .last_ind_o         (last_ind),
      .last_key_o         (last_key),
      .last_index_o       (last_index),
      .arm_i              (group_start),
      .arm_ray_i          (ray_read),
      .end_i              (group_end),
      .end_ray_i          (ray_bank),
      .reserve_i          (reserve),
      .reserve_ray_i      (pick),
      .reserve_open_o     (reserve_open),
      .slot_free_valid_i  (slot_free_valid_i),
      .slot_free_i        (slot_free_i[RAY_W-1:0]),
      .brick_free_i       (brick_free),
      .brick_free_index_i (brick_free_index),
      .brick_error_i      (brick_beat_error),
      .brick_error_index_i(fill_index),
      .ind_free_i         (ind_free),
      .ind_free_index_i   (ind_free_index),
      .live_o             (mshr_live),
      .active_o           (mshr_active),
      .poisoned_o         (mshr_poisoned),
      .settled_o          (mshr_settled),
      .error_o            (mshr_error),
      .ind_o              (mshr_ind),
      .key_o              (mshr_key),
      .way_o              (mshr_way),
      .rd_req_valid_o     (rd_req_valid_o),
      .rd_req_ready_i     (rd_req_ready_i),
      .rd_req_o           (rd_req_o)
  );

  chf_bcache_waiters #(
      .CFG(CFG)
  ) u_waiters (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_i          (grant != '0),
      .alloc_index_i    (grant_index),
      .alloc_ray_i      (grant[REQ_IND] ? ray_read : ray_bank),
      .merge_i          (merge),
      .merge_ray_i      ({ray_read, ray_bank}),
      .merge_target_i   (merge_target),
      .direct_i         (direct),
      .direct_ray_i     ({ray_read, ray_bank}),
      .issue_i          (group_start),
      .issue_ray_i      (ray_read),
      .join_i           (join_full),
      .join_ray_i       ({ray_read, ray_bank}),
      .stop_i           (stop),
      .reserve_i        (reserve),
      .slot_free_valid_i(slot_free_valid_i),
      .slot_free_i      (slot_free_i[RAY_W-1:0]),
      .full_waiting_o   (full_waiting),
      .pick_valid_o     (pick_valid),
      .pick_o           (pick),
      .waiting_o        (waiting),
      .wake_valid_o     (wake_valid_o),
      .wake_mask_o      (wake_mask_o)
  );

  // ==========================================================================
  // Brick fills
  // ==========================================================================

  logic                    fill_head_valid;
  logic                    fill_pop;
  logic [FILL_COUNT_W-1:0] fill_count;
  logic                    fill_dropped;
  logic [      WAIT_W-1:0] fill_wait_q;

  chf_fifo #(
      .T    (mem_rd_beat_t),
      .DEPTH(FILL_DEPTH)
  ) u_fill_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rd_beat_valid_i[REQ_BRICK]),
      .in_ready_o (rd_beat_ready_o[REQ_BRICK]),
      .in_data_i  (rd_beat_i[REQ_BRICK]),
      .out_valid_o(fill_head_valid),
      .out_ready_i(fill_pop),
      .out_data_o (fill_head),
      .count_o    (fill_count)
  );

  // Beats of a poisoned MSHR are dropped at once. Poison from a token at the
  // brick lookup stage in this cycle counts too.
  assign fill_index       = fill_head.tag[MSHR_W-1:0];
  assign fill_dropped     = fill_head_valid && (mshr_poisoned[fill_index] || poison[fill_index]);
  assign fill_offer       = fill_head_valid && !fill_dropped && mshr_settled[fill_index];
  assign fill_force       = fill_wait_q == WAIT_W'(FILL_WAIT);
  assign fill_pop         = fill_dropped || fill_write;

  assign brick_beat_error = fill_write && fill_head.error;
  assign brick_free       = fill_pop && fill_head.last;
  assign brick_free_index = fill_index;
  assign brick_install    = fill_write && fill_head.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_wait_q <= '0;
    end else if (fill_pop || !fill_head_valid) begin
      fill_wait_q <= '0;
    end else if (!fill_force) begin
      fill_wait_q <= fill_wait_q + 1'b1;
    end
  end

  // ==========================================================================
  // Indirection fills
  // ==========================================================================

  // An indirection beat is written into every lane copy in the cycle after it
  // arrives, and lanes reading a copy in that cycle replay. The port is never
  // held, as the memory interface expects of this source.
  logic ind_beat_valid_q;
  logic ind_dropped;

  assign rd_beat_ready_o[REQ_IND] = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ind_beat_valid_q <= 1'b0;
    end else begin
      ind_beat_valid_q <= rd_beat_valid_i[REQ_IND];
    end
  end

  always_ff @(posedge clk_i) begin
    ind_beat_q <= rd_beat_i[REQ_IND];
  end

  assign ind_free_index = ind_beat_q.tag[MSHR_W-1:0];
  assign ind_dropped    = mshr_poisoned[ind_free_index] || poison[ind_free_index];
  assign ind_free       = ind_beat_valid_q;
  assign ind_install    = ind_beat_valid_q && !ind_dropped;
  assign ind_write      = ind_install && !ind_beat_q.error;

  // ==========================================================================
  // MSHR stop vector
  // ==========================================================================

  always_comb begin
    stop = poison;
    if (brick_free) stop[brick_free_index] = 1'b1;
    if (ind_free) stop[ind_free_index] = 1'b1;
  end

  // ==========================================================================
  // Output stage
  // ==========================================================================

  always_comb begin
    sample_o.side  = carry_out.side;
    sample_o.floor = carry_out.floor;
    sample_o.park  = 1'b0;
    for (int unsigned l = 0; l < LANES; l++) begin
      sample_lane_t lane;
      lane.valid = carry_out.lane[l].valid;
      lane.cand = carry_out.lane[l].cand;
      lane.dist_scale = carry_out.lane[l].dist_scale;
      lane.sample = bank_sample[l];
      lane.parity = {
        carry_out.lane[l].cell_z[0], carry_out.lane[l].cell_y[0], carry_out.lane[l].cell_x[0]
      };
      lane.weight_x = carry_out.lane[l].weight_x;
      lane.weight_y = carry_out.lane[l].weight_y;
      lane.weight_z = carry_out.lane[l].weight_z;
      lane.value = '0;
      unique case (status_out[l].state)
        STATE_FALLBACK, STATE_MARGIN: begin
          lane.outcome = LANE_VALUE;
          lane.value   = carry_out.lane[l].margin;
        end
        STATE_SAMPLE:  lane.outcome = LANE_SAMPLE;
        STATE_PENDING: lane.outcome = LANE_PENDING;
        STATE_ERROR:   lane.outcome = LANE_ERROR;
        default:       lane.outcome = LANE_VALUE;
      endcase
      sample_o.lane[l] = lane;
      if (status_out[l].park) sample_o.park = 1'b1;
    end
  end

  assign sample_valid_o = valid_out;

  // ==========================================================================
  // Statistics and idle
  // ==========================================================================

  logic [2:0] fill_backlog_q;
  logic [1:0] fills_done;

  assign fills_done = 2'(brick_install) + 2'(ind_install);

  always_comb begin
    stat_o = '0;
    if (valid_out) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        unique case (status_out[l].state)
          STATE_SAMPLE, STATE_MARGIN, STATE_ERROR: begin
            stat_o.lookups = stat_o.lookups + 3'd1;
            stat_o.hits    = stat_o.hits + 3'd1;
          end
          STATE_PENDING: begin
            stat_o.lookups = stat_o.lookups + 3'd1;
            if (status_out[l].miss) stat_o.misses = stat_o.misses + 3'd1;
            else stat_o.conflicts = stat_o.conflicts + 3'd1;
          end
          default: ;
        endcase
      end
    end
    stat_o.fill = fill_backlog_q != '0 || fills_done != '0;
  end

  // Two fills can finish in one cycle, so the fill event is spread out
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_backlog_q <= '0;
    end else begin
      fill_backlog_q <= fill_backlog_q + 3'(fills_done) - 3'(stat_o.fill);
    end
  end

  assign idle_o = mshr_live == '0 && !fill_head_valid && !ind_beat_valid_q;

  // ==========================================================================
  // Unused
  // ==========================================================================

  logic [LANES-1:0] unused_outside;

  for (genvar l = 0; l < LANES; l++) begin : g_unused
    assign unused_outside[l] = carry_out.lane[l].outside;
  end

  logic unused_inputs;
  assign unused_inputs = ^{params_i, atlas_base_i[BRICK_OFFSET_W-1:0], slot_free_i,
                           fill_head.tag, fill_head.beat, ind_beat_q.tag, ind_beat_q.beat,
                           ind_beat_q.last, fill_count, line_wait_valid, status_out_valid,
                           mshr_ind, waiting, ind_tag_valid,
                           ind_tag_key, brick_tag_valid, brick_tag_key, unused_outside,
                           ind_tag_bypass, brick_tag_bypass};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    if (AT_SAMPLE + SAMPLE_LATENCY != LATENCY) $error("chf_bcache stage latencies do not add up");
  end

  if (AT_BANK_READ - AT_IND_READ != IND_READ_LATENCY + ENTRY_LATENCY + BRICK_LOOKUP_LATENCY)
  begin : g_join_check
    $error("chf_bcache allocation stages are not where the carry expects them");
  end

  // Ray slots seen since their last free
  logic [RAYS-1:0] in_use_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_use_q <= '0;
    end else begin
      for (int unsigned r = 0; r < RAYS; r++) begin
        if (ray_pass_read && ray_read == RAY_W'(r)) in_use_q[r] <= 1'b1;
        if (slot_free_valid_i && slot_free_i[RAY_W-1:0] == RAY_W'(r)) in_use_q[r] <= 1'b0;
      end
    end
  end

  // A slot holds a valid line or a live MSHR, never both
  logic line_and_mshr;

  always_comb begin
    line_and_mshr = 1'b0;
    for (int unsigned m = 0; m < MSHRS; m++) begin
      if (mshr_active[m] && !mshr_ind[m]) begin
        for (int unsigned w = 0; w < WAYS; w++) begin
          if (brick_tag_valid[mshr_key[m][SET_W-1:0]][w] &&
              brick_tag_key[mshr_key[m][SET_W-1:0]][w] ==
              mshr_key[m][ATLAS_SLOT_W-1:SET_W]) begin
            line_and_mshr = 1'b1;
          end
        end
      end
      if (mshr_active[m] && mshr_ind[m]) begin
        for (int unsigned w = 0; w < IND_WAYS; w++) begin
          if (ind_tag_valid[mshr_key[m][IND_SET_W-1:0]][w] &&
              ind_tag_key[mshr_key[m][IND_SET_W-1:0]][w] ==
              mshr_key[m][LINE_W-1:IND_SET_W]) begin
            line_and_mshr = 1'b1;
          end
        end
      end
    end
  end

  a_line_or_mshr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !line_and_mshr)
  else $error("chf_bcache slot with a valid line and a live MSHR");

  a_waiter_in_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (waiting & ~in_use_q) == '0)
  else $error("chf_bcache waiter bit for a free ray slot");

  a_poisoned_no_install :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(brick_install && (mshr_poisoned[brick_free_index] || poison[brick_free_index])) &&
      !(ind_install && (mshr_poisoned[ind_free_index] || poison[ind_free_index])))
  else $error("chf_bcache poisoned MSHR installed a line");

  a_fill_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!fill_write || mshr_settled[fill_index]) && (!ind_write || mshr_settled[ind_free_index]))
  else $error("chf_bcache fill write before the reads of the old line passed");

  a_fill_for_live_mshr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!fill_head_valid || (mshr_live[fill_index] && !mshr_ind[fill_index])) &&
      (!ind_beat_valid_q || (mshr_live[ind_free_index] && mshr_ind[ind_free_index])))
  else $error("chf_bcache fill beat for an MSHR that is not waiting for it");

  a_fill_fifo_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_count <= FILL_COUNT_W'(FILL_DEPTH))
  else $error("chf_bcache fill FIFO above depth");

  a_fill_ready_when_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_count < FILL_COUNT_W'(FILL_DEPTH) |-> rd_beat_ready_o[REQ_BRICK])
  else $error("chf_bcache fill port held with room in the FIFO");

  a_fill_wait_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_force && fill_offer |-> fill_write)
  else $error("chf_bcache forced fill beat did not write");

  a_no_pass_of_freed_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_free_valid_i |-> !(ray_pass_read && ray_read == slot_free_i[RAY_W-1:0]) &&
          !(ray_pass_bank && ray_bank == slot_free_i[RAY_W-1:0]))
  else $error("chf_bcache slot freed while its pass is in the cache");

  a_token_stage_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(inval_apply && need_brick != '0) && !(range_apply && need_ind != '0))
  else $error("chf_bcache token shares a lookup stage with lanes");

  a_fill_backlog :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_backlog_q < 3'd6)
  else $error("chf_bcache fill statistic backlog grows");

  a_line_join :
  assert property (@(posedge clk_i) disable iff (!rst_ni) line_wait_valid == valid_entry)
  else $error("chf_bcache line data and lane status out of step");

  a_status_join :
  assert property (@(posedge clk_i) disable iff (!rst_ni) status_out_valid == valid_out)
  else $error("chf_bcache samples and lane status out of step");

  a_wake_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({wake_valid_o, idle_o}))
  else $error("chf_bcache wake-up or idle unknown");
`endif

endmodule
