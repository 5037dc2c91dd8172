// ============================================================================
// chf_bcache.sv : indirection and brick cache with MSHRs
// ============================================================================

module chf_bcache
  import chf_pkg::*;
  import chf_bcache_pkg::*;
#(
    parameter chf_cfg_t CFG = CHF_CFG
) (
    input logic clk_i,
    input logic rst_ni,
    input logic grid_valid_i,
    input grid_pass_t grid_i,
    output logic sample_valid_o,
    output sample_pass_t sample_o,
    input cache_params_t [MAX_EPOCHS-1:0] params_i,
    input addr_t atlas_base_i,
    output inst_t token_index_o,
    input inval_entry_t token_inval_i,
    output logic token_done_valid_o,
    output token_done_t token_done_o,
    output logic wake_valid_o,
    output logic [ray_slots(CFG)-1:0] wake_mask_o,
    input logic slot_free_valid_i,
    input slot_t slot_free_i,
    input logic writeback_valid_i,
    input writeback_t writeback_i,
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

  localparam int unsigned RAYS = ray_slots(CFG);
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
  localparam int unsigned HOLD_SET_W = SET_W > IND_SET_W ? SET_W : IND_SET_W;
  localparam int unsigned OFFSET_W = $clog2(BEAT_BYTES);
  localparam int unsigned LINE_W = ADDR_W - OFFSET_W;

  localparam int unsigned REQ_BRICK = 0;
  localparam int unsigned REQ_IND = 1;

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

  typedef logic [LINE_W-IND_SET_W-1:0] ind_tag_t;
  typedef logic [ATLAS_SLOT_W-SET_W-1:0] brick_tag_t;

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
    carry_in.side         = grid_i.side;
    carry_in.floor        = grid_i.floor;
    carry_in.floor_second = CFG.smooth_blend ? grid_i.floor_second : FIX_MAX;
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
  logic [RAY_W-1:0] ray_out;
  logic [LANES-1:0] out_error;
  logic             ray_done_valid;

  assign ray_pass_read = valid_read && carry_read.side.kind != PASS_TOKEN;
  assign ray_pass_bank = valid_bank && carry_bank.side.kind != PASS_TOKEN;
  assign ray_read      = carry_read.side.slot[RAY_W-1:0];
  assign ray_bank      = carry_bank.side.slot[RAY_W-1:0];
  assign ray_out       = carry_out.side.slot[RAY_W-1:0];

  // ==========================================================================
  // Shared state
  // ==========================================================================

  // Lookup keys and MSHR compare
  logic        [     LANES-1:0][     LINE_W-1:0]      ind_key;
  atlas_slot_t [     LANES-1:0]                       brick_key;
  logic        [     LANES-1:0]                       ind_mshr_match;
  logic        [     LANES-1:0][     MSHR_W-1:0]      ind_mshr_index;
  logic        [     LANES-1:0]                       brick_mshr_match;
  logic        [     LANES-1:0][     MSHR_W-1:0]      brick_mshr_index;

  // Invalidation
  logic                                               range_apply;
  logic        [    LINE_W-1:0]                       range_low;
  logic        [      LINE_W:0]                       range_high;
  logic                                               inval_apply;
  atlas_slot_t                                        inval_slot;

  // Allocation
  logic        [           1:0]                       request;
  logic        [           1:0][     LINE_W-1:0]      request_key;
  logic        [           1:0][ENTRY_WAY_W-1:0]      request_way;
  logic        [           1:0]                       request_found;
  addr_t       [           1:0]                       request_addr;
  logic        [  IND_WAYS-1:0]                       ind_held;
  logic        [      WAYS-1:0]                       brick_held;
  logic        [           1:0]                       grant;
  logic        [           1:0]                       full;
  logic        [           1:0]                       blocked;
  logic        [           1:0]                       lost;
  logic        [    MSHR_W-1:0]                       grant_index;
  logic                                               last_valid;
  logic                                               last_ind;
  logic        [    LINE_W-1:0]                       last_key;
  logic        [    MSHR_W-1:0]                       last_index;

  // MSHR state
  logic        [     MSHRS-1:0]                       mshr_live;
  logic        [     MSHRS-1:0]                       mshr_active;
  logic        [     MSHRS-1:0]                       mshr_poisoned;
  logic        [     MSHRS-1:0]                       mshr_settled;
  logic        [     MSHRS-1:0]                       mshr_error;
  logic        [     MSHRS-1:0]                       mshr_ind;
  logic        [     MSHRS-1:0][     LINE_W-1:0]      mshr_key;
  logic        [     MSHRS-1:0][ENTRY_WAY_W-1:0]      mshr_way;
  logic        [     MSHRS-1:0]                       poison;
  logic        [     MSHRS-1:0]                       fill_done;
  logic        [     MSHRS-1:0]                       mshr_filled;
  logic        [     MSHRS-1:0]                       pinned;
  logic        [     MSHRS-1:0]                       pin_release;

  // Waiters and reservations
  logic        [           1:0]                       merge;
  logic        [           1:0][      MSHRS-1:0]      merge_target;
  logic        [           1:0]                       direct;
  logic        [           1:0]                       join_full;
  logic        [           1:0]                       block;
  logic                                               full_waiting;
  logic                                               pick_valid;
  logic        [     RAY_W-1:0]                       pick;
  logic                                               reserve_open;
  logic                                               reserve;
  logic        [      RAYS-1:0]                       waiting;
  logic                                               group_start;
  logic                                               group_end;
  logic                                               hit_replay;
  logic                                               hold_valid;
  logic                                               hold_ind;
  logic        [HOLD_SET_W-1:0]                       hold_set;
  logic        [     RAY_W-1:0]                       hold_ray;
  logic        [           1:0][      LANES-1:0]      wait_lanes;
  logic                                               brick_decided;
  logic                                               brick_displaced;
  logic                                               brick_first_lookup;
  logic        [           1:0]                       served_pinned;
  logic                                               pick_reserved;
  logic                                               holder_reserved;
  logic                                               turn_request;
  logic                                               served_ahead;
  logic                                               served_read_ahead;
  logic        [     RAY_W-1:0]                       holder_next;
  logic                                               turn_ahead;
  logic                                               turn_valid;
  logic                                               turn_start;
  logic                                               turn_end;
  logic        [          15:0]                       turn_count;
  logic        [           1:0]                       served;
  logic                                               turn_release;
  logic                                               done_valid;
  logic        [     RAY_W-1:0]                       done_ray;
  logic        [     MSHRS-1:0]                       mshr_in_hold;
  logic                                               way_free_held;
  logic                                               step_end_valid;
  logic        [           1:0][ HOLD_SET_W-1:0]      block_set;
  logic                                               way_free;

  // Fills
  logic                                               fill_offer;
  logic                                               fill_force;
  logic                                               fill_write;
  logic        [     WAY_W-1:0]                       fill_way;
  logic        [     SET_W-1:0]                       fill_set;
  logic        [           3:0]                       fill_beat;
  logic        [    DATA_W-1:0]                       fill_data;
  logic                                               brick_free;
  logic        [    MSHR_W-1:0]                       brick_free_index;
  logic                                               brick_beat_error;
  logic        [    MSHR_W-1:0]                       brick_error_index;
  logic                                               brick_install;
  atlas_slot_t                                        brick_install_key;
  logic        [     WAY_W-1:0]                       brick_install_way;
  logic                                               brick_install_error;
  logic                                               ind_free;
  logic        [    MSHR_W-1:0]                       ind_free_index;
  logic                                               ind_install;
  logic        [    LINE_W-1:0]                       ind_install_key;
  logic        [ IND_WAY_W-1:0]                       ind_install_way;
  logic                                               ind_install_error;
  logic                                               ind_write;
  logic        [    DATA_W-1:0]                       ind_data;
  logic                                               fill_busy;

  // Lane state between the stages
  status_t     [     LANES-1:0]                       entry_status;
  atlas_slot_t [     LANES-1:0]                       entry_slot;
  status_t     [     LANES-1:0]                       status_out;
  logic        [     LANES-1:0][          8-1:0][7:0] bank_sample;

  // Tag arrays, for the checks
  logic        [  IND_SETS-1:0][   IND_WAYS-1:0]      ind_tag_valid;
  ind_tag_t    [  IND_SETS-1:0][   IND_WAYS-1:0]      ind_tag_key;
  logic        [      SETS-1:0][       WAYS-1:0]      brick_tag_valid;
  brick_tag_t  [      SETS-1:0][       WAYS-1:0]      brick_tag_key;

  // ==========================================================================
  // Indirection stages
  // ==========================================================================

  logic        [     LANES-1:0]                       read_lane_valid;
  logic        [     LANES-1:0]                       read_lane_outside;

  for (genvar l = 0; l < LANES; l++) begin : g_read_lane
    assign read_lane_valid[l]   = carry_read.lane[l].valid;
    assign read_lane_outside[l] = carry_read.lane[l].outside;
  end

  chf_bcache_ind #(
      .CFG(CFG)
  ) u_ind (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .grid_i             (grid_i),
      .params_i           (params_i),
      .lookup_valid_i     (valid_lookup),
      .read_valid_i       (valid_read),
      .read_lane_valid_i  (read_lane_valid),
      .read_lane_outside_i(read_lane_outside),
      .entry_valid_i      (valid_entry),
      .key_o              (ind_key),
      .mshr_match_i       (ind_mshr_match),
      .mshr_index_i       (ind_mshr_index),
      .range_apply_o      (range_apply),
      .range_low_o        (range_low),
      .range_high_o       (range_high),
      .request_o          (request[REQ_IND]),
      .request_key_o      (request_key[REQ_IND]),
      .request_way_o      (request_way[REQ_IND]),
      .request_found_o    (request_found[REQ_IND]),
      .request_addr_o     (request_addr[REQ_IND]),
      .held_i             (ind_held),
      .last_valid_i       (last_valid && last_ind),
      .last_key_i         (last_key),
      .last_index_i       (last_index),
      .active_i           (mshr_active),
      .stop_i             (poison),
      .grant_i            (grant[REQ_IND]),
      .full_i             (full[REQ_IND]),
      .blocked_i          (blocked[REQ_IND]),
      .lost_i             (lost[REQ_IND]),
      .wait_lanes_i       (wait_lanes[REQ_IND]),
      .fill_done_i        (fill_done),
      .merge_o            (merge[REQ_IND]),
      .merge_target_o     (merge_target[REQ_IND]),
      .direct_o           (direct[REQ_IND]),
      .join_o             (join_full[REQ_IND]),
      .block_o            (block[REQ_IND]),
      .install_i          (ind_install),
      .install_key_i      (ind_install_key),
      .install_way_i      (ind_install_way),
      .install_error_i    (ind_install_error),
      .write_i            (ind_write),
      .write_data_i       (ind_data),
      .status_o           (entry_status),
      .slot_o             (entry_slot),
      .tag_valid_o        (ind_tag_valid),
      .tag_key_o          (ind_tag_key)
  );

  // The first pass of a group arms a reservation granted before it, and its
  // ray leaves the full-file mask until the group finds the file full again
  assign group_start = ray_pass_read && carry_read.side.group_first;

  // ==========================================================================
  // Brick stages
  // ==========================================================================

  logic [LANES-1:0][2:0] brick_cell_x;
  logic [LANES-1:0][2:0] brick_cell_y;
  logic [LANES-1:0][2:0] brick_cell_z;

  for (genvar l = 0; l < LANES; l++) begin : g_brick_lane
    assign brick_cell_x[l] = carry_brick.lane[l].cell_x;
    assign brick_cell_y[l] = carry_brick.lane[l].cell_y;
    assign brick_cell_z[l] = carry_brick.lane[l].cell_z;
  end

  chf_bcache_brick #(
      .CFG    (CFG),
      .LATENCY(BANK_READ_LATENCY + SAMPLE_LATENCY)
  ) u_brick (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .atlas_base_i       (atlas_base_i),
      .entry_token_index_i(carry_entry.side.token_index),
      .token_index_o      (token_index_o),
      .token_inval_i      (token_inval_i),
      .token_done_valid_o (token_done_valid_o),
      .token_done_o       (token_done_o),
      .brick_valid_i      (valid_brick),
      .brick_side_i       (carry_brick.side),
      .brick_cell_x_i     (brick_cell_x),
      .brick_cell_y_i     (brick_cell_y),
      .brick_cell_z_i     (brick_cell_z),
      .status_i           (entry_status),
      .slot_i             (entry_slot),
      .bank_valid_i       (valid_bank),
      .out_valid_i        (valid_out),
      .key_o              (brick_key),
      .mshr_match_i       (brick_mshr_match),
      .mshr_index_i       (brick_mshr_index),
      .inval_apply_o      (inval_apply),
      .inval_slot_o       (inval_slot),
      .request_o          (request[REQ_BRICK]),
      .request_key_o      (request_key[REQ_BRICK]),
      .request_way_o      (request_way[REQ_BRICK]),
      .request_found_o    (request_found[REQ_BRICK]),
      .request_addr_o     (request_addr[REQ_BRICK]),
      .held_i             (brick_held),
      .last_valid_i       (last_valid && !last_ind),
      .last_key_i         (last_key[ATLAS_SLOT_W-1:0]),
      .last_index_i       (last_index),
      .active_i           (mshr_active),
      .stop_i             (poison),
      .grant_i            (grant[REQ_BRICK]),
      .full_i             (full[REQ_BRICK]),
      .blocked_i          (blocked[REQ_BRICK]),
      .lost_i             (lost[REQ_BRICK]),
      .wait_lanes_i       (wait_lanes[REQ_BRICK]),
      .fill_done_i        (fill_done),
      .merge_o            (merge[REQ_BRICK]),
      .merge_target_o     (merge_target[REQ_BRICK]),
      .direct_o           (direct[REQ_BRICK]),
      .join_o             (join_full[REQ_BRICK]),
      .block_o            (block[REQ_BRICK]),
      .install_i          (brick_install),
      .install_key_i      (brick_install_key),
      .install_way_i      (brick_install_way),
      .install_error_i    (brick_install_error),
      .fill_i             (fill_offer),
      .fill_force_i       (fill_force),
      .fill_way_i         (fill_way),
      .fill_set_i         (fill_set),
      .fill_beat_i        (fill_beat),
      .fill_data_i        (fill_data),
      .fill_write_o       (fill_write),
      .hit_replay_o       (hit_replay),
      .decided_o          (brick_decided),
      .displaced_o        (brick_displaced),
      .first_lookup_o     (brick_first_lookup),
      .status_o           (status_out),
      .sample_o           (bank_sample),
      .tag_valid_o        (brick_tag_valid),
      .tag_key_o          (brick_tag_key)
  );

  // A lane that leaves with an error finishes its ray at the end of the group.
  // The brick stage keeps its error bits, so the output stage is the first
  // place where they are seen.
  for (genvar l = 0; l < LANES; l++) begin : g_out_error
    assign out_error[l] = carry_out.lane[l].valid && status_out[l].state == STATE_ERROR;
  end

  assign ray_done_valid = valid_out && carry_out.side.kind != PASS_TOKEN && out_error != '0;

  // A reservation not used by the group that it armed is released at the end
  assign group_end = ray_pass_bank && carry_bank.side.group_last;

  // A poison or the end of a pin gives a way back to the misses that wait.
  // A way of the held set goes to the turn holder alone.
  assign way_free = ((poison | pin_release) & ~mshr_in_hold) != '0;
  assign way_free_held = ((poison | pin_release) & mshr_in_hold) != '0;

  // The READY or DONE write-back of a step ends its starved flag and turn
  assign step_end_valid = writeback_valid_i &&
      (writeback_i.action == WB_READY || writeback_i.action == WB_DONE);

  assign block_set[REQ_BRICK] = HOLD_SET_W'(request_key[REQ_BRICK][SET_W-1:0]);
  assign block_set[REQ_IND] = HOLD_SET_W'(request_key[REQ_IND][IND_SET_W-1:0]);

  // ==========================================================================
  // MSHR file and waiters
  // ==========================================================================

  assign reserve = pick_valid && reserve_open;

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
      .range_low_i        (range_low),
      .range_high_i       (range_high),
      .inval_i            (inval_apply),
      .inval_slot_i       (inval_slot),
      .poison_o           (poison),
      .request_i          (request),
      .request_ray_i      ({ray_read, ray_bank}),
      .request_key_i      (request_key),
      .request_way_i      (request_way),
      .request_found_i    (request_found),
      .request_addr_i     (request_addr),
      .full_waiting_i     (full_waiting),
      .hold_valid_i       (hold_valid),
      .hold_ind_i         (hold_ind),
      .hold_set_i         (hold_set),
      .hold_ray_i         (hold_ray),
      .served_i           (served),
      .turn_valid_i       (turn_valid),
      .turn_release_i     (turn_release),
      .done_valid_i       (done_valid),
      .done_ray_i         (done_ray),
      .in_hold_o          (mshr_in_hold),
      .grant_o            (grant),
      .full_o             (full),
      .blocked_o          (blocked),
      .lost_o             (lost),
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
      .check_ray_i        (pick),
      .check_reserved_o   (pick_reserved),
      .holder_reserved_o  (holder_reserved),
      .slot_free_valid_i  (slot_free_valid_i),
      .slot_free_i        (slot_free_i[RAY_W-1:0]),
      .brick_free_i       (brick_free),
      .brick_fill_i       (brick_install),
      .brick_free_index_i (brick_free_index),
      .brick_error_i      (brick_beat_error),
      .brick_error_index_i(brick_error_index),
      .ind_free_i         (ind_free),
      .ind_fill_i         (ind_install),
      .ind_free_index_i   (ind_free_index),
      .pinned_i           (pinned),
      .release_o          (pin_release),
      .live_o             (mshr_live),
      .filled_o           (mshr_filled),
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
      .alloc_i          (grant),
      .alloc_index_i    (grant_index),
      .ray_i            ({ray_read, ray_bank}),
      .merge_i          (merge),
      .merge_target_i   (merge_target),
      .direct_i         (direct),
      .issue_i          (group_start),
      .step_i           (group_start && carry_read.side.kind == PASS_STEP),
      .finish_i         (group_start && carry_read.side.kind == PASS_FINISH),
      .join_i           (join_full),
      .lost_i           (lost),
      .poison_i         (poison),
      .fill_i           (fill_done),
      .free_i           (pin_release),
      .filled_i         (mshr_filled),
      .ind_i            (mshr_ind),
      .brick_pass_i     (ray_pass_bank),
      .brick_first_i    (carry_bank.side.group_first),
      .brick_last_i     (carry_bank.side.group_last),
      .brick_replay_i   (hit_replay),
      .brick_decided_i  (brick_decided),
      .brick_displaced_i(brick_displaced),
      .look_ind_i       (group_start),
      .block_i          (block),
      .block_set_i      (block_set),
      .way_free_i       (way_free),
      .way_free_held_i  (way_free_held),
      .reserve_i        (reserve),
      .pick_reserved_i  (pick_reserved),
      .holder_reserved_i(holder_reserved),
      .ahead_pass_i     (valid_brick && carry_brick.side.kind != PASS_TOKEN),
      .ahead_first_i    (carry_brick.side.group_first),
      .ahead_ray_i      (carry_brick.side.slot[RAY_W-1:0]),
      .slot_free_valid_i(slot_free_valid_i),
      .slot_free_i      (slot_free_i[RAY_W-1:0]),
      .ray_done_valid_i (ray_done_valid),
      .ray_done_i       (ray_out),
      .step_end_valid_i (step_end_valid),
      .step_end_i       (writeback_i.slot[RAY_W-1:0]),
      .full_waiting_o   (full_waiting),
      .request_o        (turn_request),
      .served_ahead_o   (turn_ahead),
      .pick_valid_o     (pick_valid),
      .pick_o           (pick),
      .pinned_o         (pinned),
      .waiting_o        (waiting),
      .hold_valid_o     (hold_valid),
      .hold_ind_o       (hold_ind),
      .hold_set_o       (hold_set),
      .wait_lanes_o     (wait_lanes),
      .served_o         (served),
      .served_pinned_o  (served_pinned),
      .turn_release_o   (turn_release),
      .done_valid_o     (done_valid),
      .done_ray_o       (done_ray),
      .hold_ray_o       (hold_ray),
      .holder_next_o    (holder_next),
      .turn_valid_o     (turn_valid),
      .turn_start_o     (turn_start),
      .turn_end_o       (turn_end),
      .turn_count_o     (turn_count),
      .wake_valid_o     (wake_valid_o),
      .wake_mask_o      (wake_mask_o)
  );

  // ==========================================================================
  // Fills
  // ==========================================================================

  // A brick beat does not count the cycle before the served lane's bank
  // read as a wait, so it is never forced over the served lane
  assign served_ahead = turn_ahead && entry_status[0].state == STATE_BRICK;

  // The served lane's indirection line read is flagged from the pass at the
  // line compare stage, and the fill unit registers the flag. The compare is
  // made with the holder of the next cycle, so a take in this cycle counts.
  assign served_read_ahead = valid_lookup && carry_lookup.side.kind == PASS_REPLAY &&
      carry_lookup.side.group_first && carry_lookup.lane[0].valid &&
      !carry_lookup.lane[0].outside && (turn_valid || turn_start) &&
      carry_lookup.side.slot[RAY_W-1:0] == holder_next;

  chf_bcache_fill #(
      .CFG(CFG)
  ) u_fill (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .rd_beat_valid_i      (rd_beat_valid_i),
      .rd_beat_ready_o      (rd_beat_ready_o),
      .rd_beat_i            (rd_beat_i),
      .mshr_live_i          (mshr_live),
      .mshr_poisoned_i      (mshr_poisoned),
      .mshr_settled_i       (mshr_settled),
      .mshr_error_i         (mshr_error),
      .mshr_ind_i           (mshr_ind),
      .mshr_key_i           (mshr_key),
      .mshr_way_i           (mshr_way),
      .poison_i             (poison),
      .served_ahead_i       (served_ahead),
      .served_read_ahead_i  (served_read_ahead),
      .fill_offer_o         (fill_offer),
      .fill_force_o         (fill_force),
      .fill_way_o           (fill_way),
      .fill_set_o           (fill_set),
      .fill_beat_o          (fill_beat),
      .fill_data_o          (fill_data),
      .fill_write_i         (fill_write),
      .brick_free_o         (brick_free),
      .brick_free_index_o   (brick_free_index),
      .brick_error_o        (brick_beat_error),
      .brick_error_index_o  (brick_error_index),
      .brick_install_o      (brick_install),
      .brick_install_key_o  (brick_install_key),
      .brick_install_way_o  (brick_install_way),
      .brick_install_error_o(brick_install_error),
      .ind_free_o           (ind_free),
      .ind_free_index_o     (ind_free_index),
      .ind_install_o        (ind_install),
      .ind_install_key_o    (ind_install_key),
      .ind_install_way_o    (ind_install_way),
      .ind_install_error_o  (ind_install_error),
      .ind_write_o          (ind_write),
      .ind_data_o           (ind_data),
      .fill_o               (fill_done),
      .busy_o               (fill_busy)
  );

  // ==========================================================================
  // Lane outcomes
  // ==========================================================================

  bcache_stat_t lane_stat;

  chf_bcache_outcome u_outcome (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .valid_i        (valid_out),
      .carry_i        (carry_out),
      .status_i       (status_out),
      .sample_i       (bank_sample),
      .brick_install_i(brick_install),
      .ind_install_i  (ind_install),
      .sample_valid_o (sample_valid_o),
      .sample_o       (sample_o),
      .stat_o         (lane_stat)
  );

  // Turn probe
  always_comb begin
    stat_o            = lane_stat;
    stat_o.turn_start = turn_start;
    stat_o.turn_end   = turn_end;
    stat_o.turn_slot  = turn_valid ? slot_t'(hold_ray) : '0;
  end

  assign idle_o = (mshr_live | mshr_filled) == '0 && !fill_busy;

  // ==========================================================================
  // Unused
  // ==========================================================================

  logic unused_inputs;
  assign unused_inputs = ^{slot_free_i, mshr_ind, waiting, ind_tag_valid, ind_tag_key,
                           brick_tag_valid, brick_tag_key, turn_count, writeback_i,
                           lane_stat.turn_start, lane_stat.turn_end, lane_stat.turn_slot};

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

  // A filled MSHR's way holds its line until the pin ends
  logic filled_lost;

  always_comb begin
    filled_lost = 1'b0;
    for (int unsigned m = 0; m < MSHRS; m++) begin
      if (mshr_filled[m] && !mshr_ind[m]) begin
        if (!brick_tag_valid[mshr_key[m][SET_W-1:0]][mshr_way[m][WAY_W-1:0]] ||
            brick_tag_key[mshr_key[m][SET_W-1:0]][mshr_way[m][WAY_W-1:0]] !=
            mshr_key[m][ATLAS_SLOT_W-1:SET_W]) begin
          filled_lost = 1'b1;
        end
      end
      if (mshr_filled[m] && mshr_ind[m]) begin
        if (!ind_tag_valid[mshr_key[m][IND_SET_W-1:0]][mshr_way[m][IND_WAY_W-1:0]] ||
            ind_tag_key[mshr_key[m][IND_SET_W-1:0]][mshr_way[m][IND_WAY_W-1:0]] !=
            mshr_key[m][LINE_W-1:IND_SET_W]) begin
          filled_lost = 1'b1;
        end
      end
    end
  end

  a_pinned_line_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !filled_lost)
  else $error("chf_bcache pinned line left its way");

  a_waiter_in_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (waiting & ~in_use_q) == '0)
  else $error("chf_bcache waiter bit for a free ray slot");

  a_no_pass_of_freed_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_free_valid_i |-> !(ray_pass_read && ray_read == slot_free_i[RAY_W-1:0]) &&
          !(ray_pass_bank && ray_bank == slot_free_i[RAY_W-1:0]))
  else $error("chf_bcache slot freed while its pass is in the cache");

  // A served lane whose brick line is pinned by its kept record, and whose
  // entry was found, hits that line and is read at this pass
  a_served_pinned_decided :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      served[REQ_BRICK] && carry_bank.side.group_first && served_pinned[REQ_BRICK] &&
          brick_first_lookup |-> brick_decided)
  else $error("chf_bcache served lane on its pinned line was not decided");

  // A beat is never forced in the cycle of the served lane's bank read
  a_served_beat_unforced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) served_ahead |=> !fill_force)
  else $error("chf_bcache fill beat forced over the served lane");

  // The served lane's indirection line read never meets a fill write
  a_served_read_unmet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      served[REQ_IND] && group_start && read_lane_valid[0] && !read_lane_outside[0] |->
          !ind_write && !ind_free)
  else $error("chf_bcache indirection write in the served lane's line read");

  c_served_read_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      served[REQ_IND] && group_start && u_fill.ind_hold);

  // While the holder's request is up, a free MSHR is reserved for it in the
  // same cycle, unless the holder leaves in that cycle
  a_holder_request_served :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      turn_request && reserve_open && !(slot_free_valid_i && slot_free_i[RAY_W-1:0] == hold_ray) &&
          !(group_start && carry_read.side.kind == PASS_FINISH && ray_read == hold_ray) &&
          !(done_valid && done_ray == hold_ray) |-> reserve && pick == hold_ray)
  else $error("chf_bcache free MSHR not reserved for the holder's request");

  c_holder_request_served :
  cover property (@(posedge clk_i) disable iff (!rst_ni) turn_request && reserve);

  c_served_pinned_decided :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      served[REQ_BRICK] && carry_bank.side.group_first && served_pinned[REQ_BRICK] &&
          brick_first_lookup && brick_decided);

  // Atlas base written only while idle
  a_atlas_flush_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_brick.atlas_flush_q |-> idle_o)
  else $error("chf_bcache brick lines dropped beside a fill or a pinned line");

  a_wake_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({wake_valid_o, idle_o}))
  else $error("chf_bcache wake-up or idle unknown");
`endif

endmodule
