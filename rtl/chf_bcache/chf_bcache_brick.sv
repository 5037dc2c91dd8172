// ============================================================================
// chf_bcache_brick.sv : brick lookup, miss and bank stages
// ============================================================================

module chf_bcache_brick
  import chf_pkg::*;
  import chf_bcache_pkg::*;
#(
    parameter  chf_cfg_t    CFG         = CHF_CFG,
    parameter  int unsigned LATENCY     = RAM_READ_LATENCY + 1,
    localparam int unsigned MSHRS       = CFG.mshrs,
    localparam int unsigned MSHR_W      = MSHRS > 1 ? $clog2(MSHRS) : 1,
    localparam int unsigned SETS        = CFG.cache_sets,
    localparam int unsigned WAYS        = CFG.cache_ways,
    localparam int unsigned SET_W       = $clog2(SETS),
    localparam int unsigned WAY_W       = WAYS > 1 ? $clog2(WAYS) : 1,
    localparam int unsigned IND_WAY_W   = CFG.ind_ways > 1 ? $clog2(CFG.ind_ways) : 1,
    localparam int unsigned ENTRY_WAY_W = WAY_W > IND_WAY_W ? WAY_W : IND_WAY_W,
    localparam int unsigned LINE_W      = ADDR_W - $clog2(BEAT_BYTES),
    localparam int unsigned TAG_W       = ATLAS_SLOT_W - SET_W,
    localparam int unsigned BANKS       = 8,
    localparam int unsigned ROW_W       = 3
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  addr_t                                                  atlas_base_i,
    input  inst_t                                                  entry_token_index_i,
    output inst_t                                                  token_index_o,
    input  inval_entry_t                                           token_inval_i,
    output logic                                                   token_done_valid_o,
    output token_done_t                                            token_done_o,
    input  logic                                                   brick_valid_i,
    input  side_t                                                  brick_side_i,
    input  logic         [       LANES-1:0][       2:0]            brick_cell_x_i,
    input  logic         [       LANES-1:0][       2:0]            brick_cell_y_i,
    input  logic         [       LANES-1:0][       2:0]            brick_cell_z_i,
    input  status_t      [       LANES-1:0]                        status_i,
    input  atlas_slot_t  [       LANES-1:0]                        slot_i,
    input  logic                                                   bank_valid_i,
    input  logic                                                   out_valid_i,
    output atlas_slot_t  [       LANES-1:0]                        key_o,
    input  logic         [       LANES-1:0]                        mshr_match_i,
    input  logic         [       LANES-1:0][MSHR_W-1:0]            mshr_index_i,
    output logic                                                   inval_apply_o,
    output atlas_slot_t                                            inval_slot_o,
    output logic                                                   request_o,
    output logic         [      LINE_W-1:0]                        request_key_o,
    output logic         [ ENTRY_WAY_W-1:0]                        request_way_o,
    output logic                                                   request_found_o,
    output addr_t                                                  request_addr_o,
    input  logic         [        WAYS-1:0]                        held_i,
    input  logic                                                   last_valid_i,
    input  logic         [ATLAS_SLOT_W-1:0]                        last_key_i,
    input  logic         [      MSHR_W-1:0]                        last_index_i,
    input  logic         [       MSHRS-1:0]                        active_i,
    input  logic         [       MSHRS-1:0]                        stop_i,
    input  logic                                                   grant_i,
    input  logic                                                   full_i,
    input  logic                                                   blocked_i,
    input  logic                                                   lost_i,
    input  logic         [       LANES-1:0]                        wait_lanes_i,
    input  logic         [       MSHRS-1:0]                        fill_done_i,
    output logic                                                   merge_o,
    output logic         [       MSHRS-1:0]                        merge_target_o,
    output logic                                                   direct_o,
    output logic                                                   join_o,
    output logic                                                   block_o,
    input  logic                                                   install_i,
    input  atlas_slot_t                                            install_key_i,
    input  logic         [       WAY_W-1:0]                        install_way_i,
    input  logic                                                   install_error_i,
    input  logic                                                   fill_i,
    input  logic                                                   fill_force_i,
    input  logic         [       WAY_W-1:0]                        fill_way_i,
    input  logic         [       SET_W-1:0]                        fill_set_i,
    input  logic         [             3:0]                        fill_beat_i,
    input  logic         [      DATA_W-1:0]                        fill_data_i,
    output logic                                                   fill_write_o,
    output logic                                                   hit_replay_o,
    output logic                                                   displaced_o,
    output logic                                                   first_lookup_o,
    output logic                                                   decided_o,
    output status_t      [       LANES-1:0]                        status_o,
    output logic         [       LANES-1:0][ BANKS-1:0][      7:0] sample_o,
    output logic         [        SETS-1:0][  WAYS-1:0]            tag_valid_o,
    output logic         [        SETS-1:0][  WAYS-1:0][TAG_W-1:0] tag_key_o
);

  localparam int unsigned BRICK_OFFSET_W = $clog2(BRICK_BYTES);

  // ==========================================================================
  // Invalidate entry
  // ==========================================================================

  // The invalidate entry is fetched one stage ahead of its use, so the mux in
  // the staging bank and the tag compare sit in different cycles.
  inval_entry_t inval_q;

  assign token_index_o = entry_token_index_i;

  always_ff @(posedge clk_i) begin
    inval_q <= token_inval_i;
  end

  // ==========================================================================
  // Atlas base
  // ==========================================================================

  // Every brick line is dropped in the cycle after the atlas base changes,
  // because each brick moves with the base. The register takes a base write
  // only while the unit is idle, with no fill in flight and no line pinned.
  logic [ADDR_W-1:BRICK_OFFSET_W] atlas_base_q;
  logic                           atlas_moved;
  logic                           atlas_flush_q;

  assign atlas_moved = atlas_base_i[ADDR_W-1:BRICK_OFFSET_W] != atlas_base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      atlas_base_q  <= '0;
      atlas_flush_q <= 1'b0;
    end else begin
      atlas_base_q  <= atlas_base_i[ADDR_W-1:BRICK_OFFSET_W];
      atlas_flush_q <= atlas_moved;
    end
  end

  // ==========================================================================
  // Lookup stage
  // ==========================================================================

  logic        [ LANES-1:0]                       need_brick;
  logic        [ LANES-1:0][BANKS-1:0][ROW_W-1:0] row_brick;
  logic        [ LANES-1:0][BANKS-1:0][ROW_W-1:0] position_brick;
  logic        [ LANES-1:0]                       tag_bypass;
  logic        [LANE_W-1:0]                       request_lane;
  atlas_slot_t                                    request_slot;
  logic                                           victim_found;
  logic        [ WAY_W-1:0]                       victim_way;

  // Upper two bits of the footprint coordinate with the given parity
  function automatic logic [2:1] footprint_half(logic [2:0] coordinate, logic parity);
    return 2'((coordinate + 3'(coordinate[0] ^ parity)) >> 1);
  endfunction

  for (genvar l = 0; l < LANES; l++) begin : g_lookup
    assign need_brick[l] = brick_valid_i && status_i[l].state == STATE_BRICK;
    assign key_o[l]      = slot_i[l];

    // Footprint sample of each parity bank, and its row and position
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic [2:1] x;
      logic [2:1] y;
      logic [2:1] z;
      assign x = footprint_half(brick_cell_x_i[l], 1'(b % 2));
      assign y = footprint_half(brick_cell_y_i[l], 1'((b / 2) % 2));
      assign z = footprint_half(brick_cell_z_i[l], 1'(b / 4));
      assign row_brick[l][b] = {z, y[2]};
      assign position_brick[l][b] = {y[1], x};
    end
  end

  assign inval_apply_o = brick_valid_i && brick_side_i.kind == PASS_TOKEN && inval_q.valid;
  assign inval_slot_o  = inval_q.slot;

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
        atlas_base_i[ADDR_W-1:BRICK_OFFSET_W] + (ADDR_W - BRICK_OFFSET_W)'(slot_i[l]),
        BRICK_OFFSET_W'(0)
      };
    end
    s6_row      <= row_brick;
    s6_position <= position_brick;
    s6_status   <= status_i;
  end

  chf_bcache_compare #(
      .CFG  (CFG),
      .SETS (SETS),
      .WAYS (WAYS),
      .KEY_W(ATLAS_SLOT_W),
      .RANGE(1'b0)
  ) u_compare (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .need_i         (need_brick),
      .key_i          (key_o),
      .mshr_match_i   (mshr_match_i),
      .mshr_index_i   (mshr_index_i),
      .bypass_o       (tag_bypass),
      .need_o         (s6_need),
      .hit_o          (s6_hit),
      .error_o        (s6_error),
      .way_o          (s6_way),
      .match_o        (s6_match),
      .index_o        (s6_index),
      .key_o          (s6_slot),
      .equal_o        (s6_equal),
      .request_lane_i (request_lane),
      .request_key_o  (request_slot),
      .held_i         (held_i),
      .victim_found_o (victim_found),
      .victim_way_o   (victim_way),
      .grant_i        (grant_i),
      .install_i      (install_i),
      .install_key_i  (install_key_i),
      .install_way_i  (install_way_i),
      .install_error_i(install_error_i),
      .inval_i        (inval_apply_o),
      .inval_key_i    (inval_q.slot),
      .range_i        (1'b0),
      .range_low_i    ('0),
      .range_high_i   ('0),
      .flush_i        (atlas_flush_q),
      .tag_valid_o    (tag_valid_o),
      .tag_key_o      (tag_key_o)
  );

  // Copy token report
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_done_valid_o <= 1'b0;
    end else begin
      token_done_valid_o <= brick_valid_i && brick_side_i.kind == PASS_TOKEN;
    end
  end

  always_ff @(posedge clk_i) begin
    token_done_o.epoch <= brick_side_i.epoch;
    token_done_o.index <= brick_side_i.token_index;
    token_done_o.last  <= brick_side_i.token_index == inst_t'(INVALS - 1);
  end

  // ==========================================================================
  // Allocation and bank stage
  // ==========================================================================

  logic    [LANES-1:0]            need_alloc_brick;
  logic    [LANES-1:0]            bank_read;
  logic    [LANES-1:0]            bank_served;
  logic    [LANES-1:0][SET_W-1:0] bank_set;
  logic    [LANES-1:0]            park_brick;
  logic    [LANES-1:0]            miss_brick;
  status_t [LANES-1:0]            status_bank;
  logic                           status_out_valid;

  for (genvar l = 0; l < LANES; l++) begin : g_bank_stage
    assign need_alloc_brick[l] = bank_valid_i && s6_need[l];
    assign bank_read[l]        = need_alloc_brick[l] && s6_hit[l] && !s6_error[l];
    assign bank_set[l]         = s6_slot[l][SET_W-1:0];
  end

  chf_bcache_miss #(
      .CFG  (CFG),
      .KEY_W(ATLAS_SLOT_W)
  ) u_miss (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .need_i        (need_alloc_brick),
      .wait_i        (wait_lanes_i),
      .hit_i         (s6_hit),
      .match_i       (s6_match),
      .index_i       (s6_index),
      .key_i         (s6_slot),
      .equal_i       (s6_equal),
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
      .park_o        (park_brick),
      .miss_o        (miss_brick)
  );

  assign request_key_o   = LINE_W'(request_slot);
  assign request_way_o   = ENTRY_WAY_W'(victim_way);
  assign request_found_o = victim_found;
  assign request_addr_o  = s6_addr[request_lane];

  chf_bcache_banks #(
      .CFG    (CFG),
      .LATENCY(LATENCY)
  ) u_banks (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (bank_read),
      .way_i       (s6_way),
      .set_i       (bank_set),
      .row_i       (s6_row),
      .position_i  (s6_position),
      .served_o    (bank_served),
      .displaced_o (displaced_o),
      .fill_i      (fill_i),
      .fill_force_i(fill_force_i),
      .fill_way_i  (fill_way_i),
      .fill_set_i  (fill_set_i),
      .fill_beat_i (fill_beat_i),
      .fill_data_i (fill_data_i),
      .fill_write_o(fill_write_o),
      .sample_o    (sample_o)
  );

  assign hit_replay_o = (bank_read & ~bank_served) != '0;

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

  assign first_lookup_o = bank_valid_i && s6_status[0].state == STATE_BRICK;

  // Lane 0 is decided once it has a sample read, a value or an error
  assign decided_o = bank_valid_i && status_bank[0].state != STATE_PENDING;

  chf_delay #(
      .T      (status_t[LANES-1:0]),
      .LATENCY(LATENCY)
  ) u_status_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(bank_valid_i),
      .data_i (status_bank),
      .valid_o(status_out_valid),
      .data_o (status_o)
  );

  // ==========================================================================
  // Unused
  // ==========================================================================

  logic unused_brick;
  assign unused_brick = ^{tag_bypass, atlas_base_i[BRICK_OFFSET_W-1:0], brick_side_i};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_token_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(inval_apply_o && need_brick != '0))
  else $error("chf_bcache_brick token shares the lookup stage with lanes");

  a_atlas_move_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (atlas_moved || atlas_flush_q) |-> need_brick == '0 && active_i == '0)
  else $error("chf_bcache_brick atlas base moved beside a lookup or a live fill");

  a_status_join :
  assert property (@(posedge clk_i) disable iff (!rst_ni) status_out_valid == out_valid_i)
  else $error("chf_bcache_brick samples and lane status out of step");
`endif

endmodule
