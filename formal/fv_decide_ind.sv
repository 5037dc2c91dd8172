// ============================================================================
// fv_decide_ind.sv : formal harness of the indirection-side decision
// ============================================================================

module fv_decide_ind
  import chf_pkg::*;
  import chf_bcache_pkg::*;
#(
    localparam chf_cfg_t    CFG       = CHF_CFG_FORMAL,
    localparam int unsigned MSHRS     = CFG.mshrs,
    localparam int unsigned MSHR_W    = 1,
    localparam int unsigned IND_SETS  = CFG.ind_sets,
    localparam int unsigned IND_WAYS  = CFG.ind_ways,
    localparam int unsigned IND_SET_W = $clog2(IND_SETS),
    localparam int unsigned IND_WAY_W = $clog2(IND_WAYS),
    localparam int unsigned WAY_W     = 2,
    localparam int unsigned LINE_W    = ADDR_W - $clog2(BEAT_BYTES),
    localparam int unsigned TAG_W     = LINE_W - IND_SET_W,
    localparam int unsigned LATENCY   = RAM_READ_LATENCY
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic                                       grid_valid_i,
    input grid_pass_t                                 grid_i,
    input cache_params_t [MAX_EPOCHS-1:0]             params_i,
    input logic          [     LANES-1:0]             mshr_match_i,
    input logic          [     LANES-1:0][MSHR_W-1:0] mshr_index_i,
    input logic          [  IND_WAYS-1:0]             held_i,
    input logic                                       last_valid_i,
    input logic          [    LINE_W-1:0]             last_key_i,
    input logic          [    MSHR_W-1:0]             last_index_i,
    input logic          [     MSHRS-1:0]             active_i,
    input logic          [     MSHRS-1:0]             stop_i,
    input logic                                       grant_i,
    input logic                                       full_i,
    input logic                                       blocked_i,
    input logic                                       lost_i,
    input logic          [     LANES-1:0]             wait_lanes_i,
    input logic          [     MSHRS-1:0]             fill_done_i,
    input logic          [           1:0]             rd_beat_valid_i,
    input mem_rd_beat_t  [           1:0]             rd_beat_i,
    input logic          [     MSHRS-1:0]             mshr_live_i,
    input logic          [     MSHRS-1:0]             mshr_poisoned_i,
    input logic          [     MSHRS-1:0]             mshr_settled_i,
    input logic          [     MSHRS-1:0]             mshr_error_i,
    input logic          [     MSHRS-1:0]             mshr_ind_i,
    input logic          [     MSHRS-1:0][LINE_W-1:0] mshr_key_i,
    input logic          [     MSHRS-1:0][ WAY_W-1:0] mshr_way_i,
    input logic          [     MSHRS-1:0]             poison_i,
    input logic                                       fill_write_i,
    input logic                                       served_i,
    input logic                                       pin_take_i,
    input logic                                       pin_end_i
);

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic initial_q = 1'b1;

  always @(posedge clk_i) initial_q <= 1'b0;

  // Reset in the first cycle, and at any time later
  always_comb begin
    if (initial_q) assume (!rst_ni);
  end

  // ==========================================================================
  // Stage valids and lane carry
  // ==========================================================================

  logic               lookup_valid_q;
  logic               read_valid_q;
  logic [LATENCY-1:0] entry_valid_q;
  logic [  LANES-1:0] lookup_lane_valid_q;
  logic [  LANES-1:0] lookup_lane_outside_q;
  logic [  LANES-1:0] read_lane_valid_q;
  logic [  LANES-1:0] read_lane_outside_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= 1'b0;
      read_valid_q   <= 1'b0;
      entry_valid_q  <= '0;
    end else begin
      lookup_valid_q <= grid_valid_i;
      read_valid_q   <= lookup_valid_q;
      entry_valid_q  <= {entry_valid_q[LATENCY-2:0], read_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < LANES; l++) begin
      lookup_lane_valid_q[l]   <= grid_i.lane[l].valid;
      lookup_lane_outside_q[l] <= grid_i.lane[l].outside;
    end
    read_lane_valid_q   <= lookup_lane_valid_q;
    read_lane_outside_q <= lookup_lane_outside_q;
  end

  // ==========================================================================
  // Fill path
  // ==========================================================================

  // The brick beats of the fill unit are left free, because only its
  // indirection beat register meets the served lane's line read
  logic                 served_lookup;
  logic                 ind_install;
  logic [   LINE_W-1:0] ind_install_key;
  logic [IND_WAY_W-1:0] ind_install_way;
  logic                 ind_install_error;
  logic                 ind_write;
  logic [   DATA_W-1:0] ind_data;

  chf_bcache_fill #(
      .CFG(CFG)
  ) u_fill (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .rd_beat_valid_i      (rd_beat_valid_i),
      .rd_beat_ready_o      (),
      .rd_beat_i            (rd_beat_i),
      .mshr_live_i          (mshr_live_i),
      .mshr_poisoned_i      (mshr_poisoned_i),
      .mshr_settled_i       (mshr_settled_i),
      .mshr_error_i         (mshr_error_i),
      .mshr_ind_i           (mshr_ind_i),
      .mshr_key_i           (mshr_key_i),
      .mshr_way_i           (mshr_way_i),
      .poison_i             (poison_i),
      .served_ahead_i       (1'b0),
      .served_read_ahead_i  (served_lookup),
      .fill_offer_o         (),
      .fill_force_o         (),
      .fill_way_o           (),
      .fill_set_o           (),
      .fill_beat_o          (),
      .fill_data_o          (),
      .fill_write_i         (fill_write_i),
      .brick_free_o         (),
      .brick_free_index_o   (),
      .brick_error_o        (),
      .brick_error_index_o  (),
      .brick_install_o      (),
      .brick_install_key_o  (),
      .brick_install_way_o  (),
      .brick_install_error_o(),
      .ind_free_o           (),
      .ind_free_index_o     (),
      .ind_install_o        (ind_install),
      .ind_install_key_o    (ind_install_key),
      .ind_install_way_o    (ind_install_way),
      .ind_install_error_o  (ind_install_error),
      .ind_write_o          (ind_write),
      .ind_data_o           (ind_data),
      .fill_o               (),
      .busy_o               ()
  );

  // ==========================================================================
  // Indirection stages
  // ==========================================================================

  logic                                            request;
  logic    [  LINE_W-1:0]                          request_key;
  logic    [   WAY_W-1:0]                          request_way;
  logic                                            request_found;
  logic                                            range_apply;
  logic    [  LINE_W-1:0]                          range_low;
  logic    [    LINE_W:0]                          range_high;
  logic    [   LANES-1:0][  LINE_W-1:0]            lookup_key;
  status_t [   LANES-1:0]                          status;
  logic    [IND_SETS-1:0][IND_WAYS-1:0]            tag_valid;
  logic    [IND_SETS-1:0][IND_WAYS-1:0][TAG_W-1:0] tag_key;

  chf_bcache_ind #(
      .CFG(CFG)
  ) u_ind (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .grid_i             (grid_i),
      .params_i           (params_i),
      .lookup_valid_i     (lookup_valid_q),
      .read_valid_i       (read_valid_q),
      .read_lane_valid_i  (read_lane_valid_q),
      .read_lane_outside_i(read_lane_outside_q),
      .entry_valid_i      (entry_valid_q[LATENCY-1]),
      .key_o              (lookup_key),
      .mshr_match_i       (mshr_match_i),
      .mshr_index_i       (mshr_index_i),
      .range_apply_o      (range_apply),
      .range_low_o        (range_low),
      .range_high_o       (range_high),
      .request_o          (request),
      .request_key_o      (request_key),
      .request_way_o      (request_way),
      .request_found_o    (request_found),
      .request_addr_o     (),
      .held_i             (held_i),
      .last_valid_i       (last_valid_i),
      .last_key_i         (last_key_i),
      .last_index_i       (last_index_i),
      .active_i           (active_i),
      .stop_i             (stop_i),
      .grant_i            (grant_i),
      .full_i             (full_i),
      .blocked_i          (blocked_i),
      .lost_i             (lost_i),
      .wait_lanes_i       (wait_lanes_i),
      .fill_done_i        (fill_done_i),
      .merge_o            (),
      .merge_target_o     (),
      .direct_o           (),
      .join_o             (),
      .block_o            (),
      .install_i          (ind_install),
      .install_key_i      (ind_install_key),
      .install_way_i      (ind_install_way),
      .install_error_i    (ind_install_error),
      .write_i            (ind_write),
      .write_data_i       (ind_data),
      .status_o           (status),
      .slot_o             (),
      .tag_valid_o        (tag_valid),
      .tag_key_o          (tag_key)
  );

  // ==========================================================================
  // Pinned line
  // ==========================================================================

  // The pin stands for the indirection MSHR that the served lane's kept
  // record names, from the install of its line. It can end in any cycle, and
  // a range invalidate that covers its key ends it.
  logic                 pin_valid_q;
  logic [   LINE_W-1:0] pin_key_q;
  logic [IND_WAY_W-1:0] pin_way_q;
  logic [IND_SET_W-1:0] pin_set;
  logic [    TAG_W-1:0] pin_tag;
  logic                 pin_take;
  logic                 pin_inval;

  assign pin_set = pin_key_q[IND_SET_W-1:0];
  assign pin_tag = pin_key_q[LINE_W-1:IND_SET_W];
  assign pin_take = ind_install && pin_take_i && !pin_valid_q;
  assign pin_inval = pin_valid_q && range_apply && pin_key_q >= range_low &&
      {1'b0, pin_key_q} < range_high;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pin_valid_q <= 1'b0;
    end else if (pin_take) begin
      pin_valid_q <= 1'b1;
    end else if (pin_end_i || pin_inval) begin
      pin_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pin_take) begin
      pin_key_q <= ind_install_key;
      pin_way_q <= ind_install_way;
    end
  end

  // ==========================================================================
  // Served pass
  // ==========================================================================

  // Lane 0 of the holder's turn pass at the lookup stage, then at the read
  // stage, and its decision at the entry stage output. The lookup flag is
  // also the fill unit's early flag of the served lane's line read.
  logic                served_pinned_q;
  logic                served_read_q;
  logic   [ LATENCY:0] served_hit_q;
  logic   [LINE_W-1:0] served_key_q;
  state_e              served_state;

  assign served_lookup = lookup_valid_q && served_i && u_ind.need_ind[0];
  assign served_state  = u_ind.line_wait_early.status[0].state;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      served_pinned_q <= 1'b0;
      served_read_q   <= 1'b0;
      served_hit_q    <= '0;
    end else begin
      served_pinned_q <= served_lookup && pin_valid_q && lookup_key[0] == pin_key_q;
      served_read_q   <= served_lookup;
      served_hit_q    <= {served_hit_q[LATENCY-1:0], served_pinned_q};
    end
  end

  always_ff @(posedge clk_i) begin
    if (served_lookup) served_key_q <= lookup_key[0];
  end

  // ==========================================================================
  // Evicted line
  // ==========================================================================

  // The last line that the served lane found resident, and whether a grant
  // has since evicted it, for the cover of a lane whose line left while it
  // waited in the brick cache
  logic                 seen_valid_q;
  logic [   LINE_W-1:0] seen_key_q;
  logic                 seen_evicted_q;
  logic                 refilled_q;
  logic [IND_SET_W-1:0] request_set;
  logic                 evict;
  logic [   LINE_W-1:0] evict_key;

  assign request_set = request_key[IND_SET_W-1:0];
  assign evict       = grant_i && tag_valid[request_set][request_way[IND_WAY_W-1:0]];
  assign evict_key   = {tag_key[request_set][request_way[IND_WAY_W-1:0]], request_set};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_valid_q   <= 1'b0;
      seen_evicted_q <= 1'b0;
      refilled_q     <= 1'b0;
    end else begin
      if (served_read_q && !served_pinned_q && served_state == STATE_LINE) begin
        seen_valid_q   <= 1'b1;
        seen_key_q     <= served_key_q;
        seen_evicted_q <= 1'b0;
      end else if (evict && seen_valid_q && evict_key == seen_key_q) begin
        seen_evicted_q <= 1'b1;
      end
      if (pin_take) refilled_q <= seen_evicted_q && ind_install_key == seen_key_q;
    end
  end

  // ==========================================================================
  // Assumptions
  // ==========================================================================

  logic [IND_SET_W-1:0] install_set;

  assign install_set = ind_install_key[IND_SET_W-1:0];

  always_comb begin
    if (rst_ni) begin
      // The MSHR file grants only a request that found a way
      assume (!grant_i || (request && request_found));

      // An indirection fill installs into the way that its grant cleared
      assume (!ind_install || !tag_valid[install_set][ind_install_way]);

      // The pinned MSHR holds its way in the held mask of its set
      assume (!(pin_valid_q && request_set == pin_set) || held_i[pin_way_q]);
    end
  end

  // ==========================================================================
  // Lemmas
  // ==========================================================================

  l_pin_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !pin_valid_q || (tag_valid[pin_set][pin_way_q] && tag_key[pin_set][pin_way_q] == pin_tag));

  l_served_pinned_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !served_pinned_q || (read_valid_q && u_ind.s2_need[0] && u_ind.s2_hit[0]));

  // ==========================================================================
  // Properties
  // ==========================================================================

  // The served lane's lookup of its pinned line hits, and no indirection
  // fill writes in the cycle of its line read
  f_served_ind_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !served_pinned_q || served_state == STATE_LINE || served_state == STATE_ERROR);

  f_served_ind_unwritten :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !served_read_q || !ind_write);

  f_served_ind_decided :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !served_hit_q[LATENCY] || status[0].state == STATE_BRICK ||
          status[0].state == STATE_MARGIN || status[0].state == STATE_ERROR);

  // ==========================================================================
  // Covers
  // ==========================================================================

  c_pin_take :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pin_take);

  c_served_brick :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      served_hit_q[LATENCY] && status[0].state == STATE_BRICK);

  c_served_margin :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      served_hit_q[LATENCY] && status[0].state == STATE_MARGIN);

  c_served_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      served_hit_q[LATENCY] && status[0].state == STATE_ERROR);

  c_grant_in_pin_set :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      pin_valid_q && grant_i && request_set == pin_set);

  c_pin_inval :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pin_inval);

  c_seen_evicted :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      evict && seen_valid_q && evict_key == seen_key_q);

  c_decided_after_eviction :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      served_hit_q[LATENCY] && refilled_q && pin_valid_q && pin_key_q == seen_key_q);

  c_served_write_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni) served_pinned_q && u_fill.ind_hold);

  c_served_beat_skid :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      served_pinned_q && u_fill.ind_hold && rd_beat_valid_i[1]);

endmodule
