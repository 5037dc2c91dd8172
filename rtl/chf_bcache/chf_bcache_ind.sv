// ============================================================================
// chf_bcache_ind.sv : indirection lookup, miss and entry stages
// ============================================================================

module chf_bcache_ind
  import chf_pkg::*;
  import chf_bcache_pkg::*;
#(
    parameter  chf_cfg_t    CFG         = CHF_CFG,
    localparam int unsigned MSHRS       = CFG.mshrs,
    localparam int unsigned MSHR_W      = MSHRS > 1 ? $clog2(MSHRS) : 1,
    localparam int unsigned IND_SETS    = CFG.ind_sets,
    localparam int unsigned IND_WAYS    = CFG.ind_ways,
    localparam int unsigned IND_SET_W   = $clog2(IND_SETS),
    localparam int unsigned IND_WAY_W   = IND_WAYS > 1 ? $clog2(IND_WAYS) : 1,
    localparam int unsigned WAY_W       = CFG.cache_ways > 1 ? $clog2(CFG.cache_ways) : 1,
    localparam int unsigned ENTRY_WAY_W = WAY_W > IND_WAY_W ? WAY_W : IND_WAY_W,
    localparam int unsigned OFFSET_W    = $clog2(BEAT_BYTES),
    localparam int unsigned LINE_W      = ADDR_W - OFFSET_W,
    localparam int unsigned TAG_W       = LINE_W - IND_SET_W
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  grid_pass_t                                               grid_i,
    input  cache_params_t [ MAX_EPOCHS-1:0]                          params_i,
    input  logic                                                     lookup_valid_i,
    input  logic                                                     read_valid_i,
    input  logic          [      LANES-1:0]                          read_lane_valid_i,
    input  logic          [      LANES-1:0]                          read_lane_outside_i,
    input  logic                                                     entry_valid_i,
    output logic          [      LANES-1:0][  LINE_W-1:0]            key_o,
    input  logic          [      LANES-1:0]                          mshr_match_i,
    input  logic          [      LANES-1:0][  MSHR_W-1:0]            mshr_index_i,
    output logic                                                     range_apply_o,
    output logic          [     LINE_W-1:0]                          range_low_o,
    output logic          [       LINE_W:0]                          range_high_o,
    output logic                                                     request_o,
    output logic          [     LINE_W-1:0]                          request_key_o,
    output logic          [ENTRY_WAY_W-1:0]                          request_way_o,
    output logic                                                     request_found_o,
    output addr_t                                                    request_addr_o,
    input  logic          [   IND_WAYS-1:0]                          held_i,
    input  logic                                                     last_valid_i,
    input  logic          [     LINE_W-1:0]                          last_key_i,
    input  logic          [     MSHR_W-1:0]                          last_index_i,
    input  logic          [      MSHRS-1:0]                          active_i,
    input  logic          [      MSHRS-1:0]                          stop_i,
    input  logic                                                     grant_i,
    input  logic                                                     full_i,
    input  logic                                                     blocked_i,
    input  logic                                                     lost_i,
    input  logic          [      LANES-1:0]                          wait_lanes_i,
    input  logic          [      MSHRS-1:0]                          fill_done_i,
    output logic                                                     merge_o,
    output logic          [      MSHRS-1:0]                          merge_target_o,
    output logic                                                     direct_o,
    output logic                                                     join_o,
    output logic                                                     block_o,
    input  logic                                                     install_i,
    input  logic          [     LINE_W-1:0]                          install_key_i,
    input  logic          [  IND_WAY_W-1:0]                          install_way_i,
    input  logic                                                     install_error_i,
    input  logic                                                     write_i,
    input  logic          [     DATA_W-1:0]                          write_data_i,
    output status_t       [      LANES-1:0]                          status_o,
    output atlas_slot_t   [      LANES-1:0]                          slot_o,
    output logic          [   IND_SETS-1:0][IND_WAYS-1:0]            tag_valid_o,
    output logic          [   IND_SETS-1:0][IND_WAYS-1:0][TAG_W-1:0] tag_key_o
);

  localparam int unsigned IND_ADDR_W = IND_SET_W + IND_WAY_W;
  localparam int unsigned ENTRY_W = 16;
  localparam int unsigned ENTRIES_W = $clog2(DATA_W / ENTRY_W);
  localparam int unsigned IND_READ_LATENCY = RAM_READ_LATENCY;

  typedef struct packed {
    status_t [LANES-1:0]             status;
    logic [LANES-1:0][ENTRIES_W-1:0] entry;
  } line_wait_t;

  // ==========================================================================
  // Address stage
  // ==========================================================================

  logic [ LANES-1:0]                need_lookup;
  logic [ LANES-1:0][   LINE_W-1:0] line_lookup;
  logic [ LANES-1:0][ENTRIES_W-1:0] entry_lookup;
  logic [ADDR_W-1:1]                ind_base_in;
  logic [LINE_W-1:0]                inval_base_in;
  logic [      15:0]                inval_lines_in;
  logic                             range_q;

  assign ind_base_in    = params_i[grid_i.side.epoch].ind_base;
  assign inval_base_in  = params_i[grid_i.side.epoch].ind_inval_base;
  assign inval_lines_in = params_i[grid_i.side.epoch].ind_inval_lines;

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
    range_q       <= grid_i.side.kind == PASS_TOKEN && grid_i.side.token_index == '0 &&
        inval_lines_in != '0;
    range_low_o <= inval_base_in;
    range_high_o <= {1'b0, inval_base_in} + (LINE_W + 1)'(inval_lines_in);
  end

  // ==========================================================================
  // Lookup stage
  // ==========================================================================

  logic [    LANES-1:0] need_ind;
  logic [    LANES-1:0] tag_bypass;
  logic [   LANE_W-1:0] request_lane;
  logic                 victim_found;
  logic [IND_WAY_W-1:0] victim_way;

  for (genvar l = 0; l < LANES; l++) begin : g_lookup
    assign need_ind[l] = lookup_valid_i && need_lookup[l];
    assign key_o[l]    = line_lookup[l];
  end

  assign range_apply_o = lookup_valid_i && range_q;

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
    s2_entry <= entry_lookup;
  end

  chf_bcache_compare #(
      .CFG  (CFG),
      .SETS (IND_SETS),
      .WAYS (IND_WAYS),
      .KEY_W(LINE_W),
      .RANGE(1'b1)
  ) u_compare (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .need_i         (need_ind),
      .key_i          (line_lookup),
      .mshr_match_i   (mshr_match_i),
      .mshr_index_i   (mshr_index_i),
      .bypass_o       (tag_bypass),
      .need_o         (s2_need),
      .hit_o          (s2_hit),
      .error_o        (s2_error),
      .way_o          (s2_way),
      .match_o        (s2_match),
      .index_o        (s2_index),
      .key_o          (s2_key),
      .equal_o        (s2_equal),
      .request_lane_i (request_lane),
      .request_key_o  (request_key_o),
      .held_i         (held_i),
      .victim_found_o (victim_found),
      .victim_way_o   (victim_way),
      .grant_i        (grant_i),
      .install_i      (install_i),
      .install_key_i  (install_key_i),
      .install_way_i  (install_way_i),
      .install_error_i(install_error_i),
      .inval_i        (1'b0),
      .inval_key_i    ('0),
      .range_i        (range_apply_o),
      .range_low_i    (range_low_o),
      .range_high_i   (range_high_o),
      .flush_i        (1'b0),
      .tag_valid_o    (tag_valid_o),
      .tag_key_o      (tag_key_o)
  );

  // ==========================================================================
  // Allocation and line read stage
  // ==========================================================================

  logic       [LANES-1:0]                 need_alloc_ind;
  logic       [LANES-1:0]                 line_read;
  logic       [LANES-1:0][IND_ADDR_W-1:0] line_read_addr;
  logic       [LANES-1:0][    DATA_W-1:0] line_data;
  logic       [LANES-1:0]                 park_ind;
  logic       [LANES-1:0]                 miss_ind;
  line_wait_t                             line_wait_early;
  line_wait_t                             line_wait_late;
  logic                                   line_wait_valid;

  for (genvar l = 0; l < LANES; l++) begin : g_read
    assign need_alloc_ind[l] = read_valid_i && s2_need[l];
    assign line_read[l]      = need_alloc_ind[l] && s2_hit[l] && !s2_error[l] && !write_i;
    assign line_read_addr[l] = {s2_key[l][IND_SET_W-1:0], s2_way[l]};
  end

  chf_bcache_miss #(
      .CFG  (CFG),
      .KEY_W(LINE_W)
  ) u_miss (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .need_i        (need_alloc_ind),
      .wait_i        (wait_lanes_i),
      .hit_i         (s2_hit),
      .match_i       (s2_match),
      .index_i       (s2_index),
      .key_i         (s2_key),
      .equal_i       (s2_equal),
      .last_valid_i  (last_valid_i),
      .last_key_i    (last_key_i),
      .last_index_i  (last_index_i),
      .active_i      (active_i),
      .stop_i        (stop_i),
      .fill_i        (fill_done_i),
      .grant_i       (grant_i),
      .full_i        (full_i),
      .blocked_i     (blocked_i),
      .lost_i        (lost_i),
      .request_o     (request_o),
      .request_lane_o(request_lane),
      .merge_o       (merge_o),
      .merge_target_o(merge_target_o),
      .direct_o      (direct_o),
      .join_o        (join_o),
      .block_o       (block_o),
      .park_o        (park_ind),
      .miss_o        (miss_ind)
  );

  assign request_way_o   = ENTRY_WAY_W'(victim_way);
  assign request_found_o = victim_found;
  assign request_addr_o  = {request_key_o, OFFSET_W'(0)};

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      status_t status;
      status.park = 1'b0;
      status.miss = 1'b0;
      if (!read_valid_i || !read_lane_valid_i[l]) begin
        status.state = STATE_NONE;
      end else if (read_lane_outside_i[l] || !s2_need[l]) begin
        status.state = STATE_OUTSIDE;
      end else if (s2_hit[l] && s2_error[l]) begin
        status.state = STATE_ERROR;
      end else if (s2_hit[l]) begin
        status.state = write_i ? STATE_PENDING : STATE_LINE;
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
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (line_read),
      .read_addr_i (line_read_addr),
      .write_i     (write_i),
      .write_addr_i({install_key_i[IND_SET_W-1:0], install_way_i}),
      .write_data_i(write_data_i),
      .read_data_o (line_data)
  );

  chf_delay #(
      .T      (line_wait_t),
      .LATENCY(IND_READ_LATENCY)
  ) u_line_wait (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(read_valid_i),
      .data_i (line_wait_early),
      .valid_o(line_wait_valid),
      .data_o (line_wait_late)
  );

  // ==========================================================================
  // Entry stage
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < LANES; l++) begin
      logic [ENTRY_W-1:0] entry;
      status_t status;
      entry  = line_data[l][ENTRY_W*line_wait_late.entry[l]+:ENTRY_W];
      status = line_wait_late.status[l];
      if (status.state == STATE_LINE) begin
        status.state = entry[ENTRY_W-1] ? STATE_BRICK : STATE_MARGIN;
      end
      status_o[l] <= status;
      slot_o[l]   <= entry[ATLAS_SLOT_W-1:0];
    end
  end

  // ==========================================================================
  // Unused
  // ==========================================================================

  logic unused_ind;
  assign unused_ind = ^{tag_bypass, grid_i};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_token_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(range_apply_o && need_ind != '0))
  else $error("chf_bcache_ind token shares the lookup stage with lanes");

  a_line_join :
  assert property (@(posedge clk_i) disable iff (!rst_ni) line_wait_valid == entry_valid_i)
  else $error("chf_bcache_ind line data and lane status out of step");
`endif

endmodule
