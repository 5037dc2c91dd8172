// ============================================================================
// fv_decide.sv : formal harness of the served-lane decision
// ============================================================================

module fv_decide
  import chf_pkg::*;
  import chf_bcache_pkg::*;
#(
    localparam chf_cfg_t    CFG     = CHF_CFG_FORMAL,
    localparam int unsigned MSHRS   = CFG.mshrs,
    localparam int unsigned MSHR_W  = 1,
    localparam int unsigned SETS    = CFG.cache_sets,
    localparam int unsigned WAYS    = CFG.cache_ways,
    localparam int unsigned SET_W   = $clog2(SETS),
    localparam int unsigned WAY_W   = 1,
    localparam int unsigned TAG_W   = ATLAS_SLOT_W - SET_W,
    localparam int unsigned ENTRY_W = 2,
    localparam int unsigned LINE_W  = ADDR_W - $clog2(BEAT_BYTES),
    localparam int unsigned LATENCY = RAM_READ_LATENCY + 1
) (
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input addr_t                                        atlas_base_i,
    input inst_t                                        entry_token_index_i,
    input inval_entry_t                                 token_inval_i,
    input logic                                         brick_valid_i,
    input side_t                                        brick_side_i,
    input logic         [       LANES-1:0][        2:0] brick_cell_x_i,
    input logic         [       LANES-1:0][        2:0] brick_cell_y_i,
    input logic         [       LANES-1:0][        2:0] brick_cell_z_i,
    input status_t      [       LANES-1:0]              status_i,
    input atlas_slot_t  [       LANES-1:0]              slot_i,
    input logic         [       LANES-1:0]              mshr_match_i,
    input logic         [       LANES-1:0][ MSHR_W-1:0] mshr_index_i,
    input logic         [        WAYS-1:0]              held_i,
    input logic                                         last_valid_i,
    input logic         [ATLAS_SLOT_W-1:0]              last_key_i,
    input logic         [      MSHR_W-1:0]              last_index_i,
    input logic         [       MSHRS-1:0]              active_i,
    input logic         [       MSHRS-1:0]              stop_i,
    input logic                                         grant_i,
    input logic                                         full_i,
    input logic                                         blocked_i,
    input logic                                         lost_i,
    input logic         [       LANES-1:0]              wait_lanes_i,
    input logic         [       MSHRS-1:0]              fill_done_i,
    input logic         [             1:0]              rd_beat_valid_i,
    input mem_rd_beat_t [             1:0]              rd_beat_i,
    input logic         [       MSHRS-1:0]              mshr_live_i,
    input logic         [       MSHRS-1:0]              mshr_poisoned_i,
    input logic         [       MSHRS-1:0]              mshr_settled_i,
    input logic         [       MSHRS-1:0]              mshr_error_i,
    input logic         [       MSHRS-1:0]              mshr_ind_i,
    input logic         [       MSHRS-1:0][ LINE_W-1:0] mshr_key_i,
    input logic         [       MSHRS-1:0][ENTRY_W-1:0] mshr_way_i,
    input logic         [       MSHRS-1:0]              poison_i,
    input logic                                         served_i,
    input logic                                         pin_take_i,
    input logic                                         pin_end_i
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
  // Stage valids
  // ==========================================================================

  // The bank stage follows the brick lookup stage by one cycle, as the pass
  // carry of chf_bcache does
  logic               bank_valid_q;
  logic [LATENCY-1:0] out_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_valid_q <= 1'b0;
      out_valid_q  <= '0;
    end else begin
      bank_valid_q <= brick_valid_i;
      out_valid_q  <= {out_valid_q[LATENCY-2:0], bank_valid_q};
    end
  end

  // ==========================================================================
  // Fill path
  // ==========================================================================

  logic                     served_lookup;
  logic                     fill_offer;
  logic                     fill_force;
  logic        [ WAY_W-1:0] fill_way;
  logic        [ SET_W-1:0] fill_set;
  logic        [       3:0] fill_beat;
  logic        [DATA_W-1:0] fill_data;
  logic                     install;
  atlas_slot_t              install_key;
  logic        [ WAY_W-1:0] install_way;
  logic                     install_error;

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
      .served_ahead_i       (served_lookup),
      .served_read_ahead_i  (1'b0),
      .fill_offer_o         (fill_offer),
      .fill_force_o         (fill_force),
      .fill_way_o           (fill_way),
      .fill_set_o           (fill_set),
      .fill_beat_o          (fill_beat),
      .fill_data_o          (fill_data),
      .fill_write_i         (fill_write),
      .brick_free_o         (),
      .brick_free_index_o   (),
      .brick_error_o        (),
      .brick_error_index_o  (),
      .brick_install_o      (install),
      .brick_install_key_o  (install_key),
      .brick_install_way_o  (install_way),
      .brick_install_error_o(install_error),
      .ind_free_o           (),
      .ind_free_index_o     (),
      .ind_install_o        (),
      .ind_install_key_o    (),
      .ind_install_way_o    (),
      .ind_install_error_o  (),
      .ind_write_o          (),
      .ind_data_o           (),
      .fill_o               (),
      .busy_o               ()
  );

  // ==========================================================================
  // Brick stages
  // ==========================================================================

  logic                                                             inval_apply;
  atlas_slot_t                                                      inval_slot;
  logic                                                             request;
  logic        [ADDR_W-$clog2(BEAT_BYTES)-1:0]                      request_key;
  logic                                                             request_found;
  logic                                                             hit_replay;
  logic                                                             first_lookup;
  logic                                                             decided;
  logic        [                     SETS-1:0][WAYS-1:0]            tag_valid;
  logic        [                     SETS-1:0][WAYS-1:0][TAG_W-1:0] tag_key;

  chf_bcache_brick #(
      .CFG    (CFG),
      .LATENCY(LATENCY)
  ) u_brick (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .atlas_base_i       (atlas_base_i),
      .entry_token_index_i(entry_token_index_i),
      .token_index_o      (),
      .token_inval_i      (token_inval_i),
      .token_done_valid_o (),
      .token_done_o       (),
      .brick_valid_i      (brick_valid_i),
      .brick_side_i       (brick_side_i),
      .brick_cell_x_i     (brick_cell_x_i),
      .brick_cell_y_i     (brick_cell_y_i),
      .brick_cell_z_i     (brick_cell_z_i),
      .status_i           (status_i),
      .slot_i             (slot_i),
      .bank_valid_i       (bank_valid_q),
      .out_valid_i        (out_valid_q[LATENCY-1]),
      .key_o              (),
      .mshr_match_i       (mshr_match_i),
      .mshr_index_i       (mshr_index_i),
      .inval_apply_o      (inval_apply),
      .inval_slot_o       (inval_slot),
      .request_o          (request),
      .request_key_o      (request_key),
      .request_way_o      (),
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
      .install_i          (install),
      .install_key_i      (install_key),
      .install_way_i      (install_way),
      .install_error_i    (install_error),
      .fill_i             (fill_offer),
      .fill_force_i       (fill_force),
      .fill_way_i         (fill_way),
      .fill_set_i         (fill_set),
      .fill_beat_i        (fill_beat),
      .fill_data_i        (fill_data),
      .fill_write_o       (fill_write),
      .hit_replay_o       (hit_replay),
      .displaced_o        (),
      .first_lookup_o     (first_lookup),
      .decided_o          (decided),
      .status_o           (),
      .sample_o           (),
      .tag_valid_o        (tag_valid),
      .tag_key_o          (tag_key)
  );

  // ==========================================================================
  // Pinned line
  // ==========================================================================

  // The pin stands for the served lane's filled MSHR with its kept record. It
  // is taken at the install of that MSHR's line and can end in any cycle.
  // An invalidate of its key poisons the MSHR, which ends the kept record.
  logic                    pin_valid_q;
  atlas_slot_t             pin_key_q;
  logic        [WAY_W-1:0] pin_way_q;
  logic        [SET_W-1:0] pin_set;
  logic        [TAG_W-1:0] pin_tag;
  logic                    pin_take;
  logic                    pin_inval;

  assign pin_set   = pin_key_q[SET_W-1:0];
  assign pin_tag   = pin_key_q[ATLAS_SLOT_W-1:SET_W];
  assign pin_take  = install && pin_take_i && !pin_valid_q;
  assign pin_inval = pin_valid_q && inval_apply && inval_slot == pin_key_q;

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
      pin_key_q <= install_key;
      pin_way_q <= install_way;
    end
  end

  // ==========================================================================
  // Served pass
  // ==========================================================================

  // Lane 0 of the holder's first pass, with its entry found, at the brick
  // lookup stage, and at the bank stage a cycle later
  logic served_pinned_q;
  logic served_bank_q;

  assign served_lookup = brick_valid_i && served_i && status_i[0].state == STATE_BRICK;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      served_pinned_q <= 1'b0;
      served_bank_q   <= 1'b0;
    end else begin
      served_pinned_q <= served_lookup && pin_valid_q && slot_i[0] == pin_key_q;
      served_bank_q   <= served_lookup;
    end
  end

  // ==========================================================================
  // Assumptions
  // ==========================================================================

  logic [SET_W-1:0] request_set;
  logic [SET_W-1:0] install_set;
  logic             settled_head_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_head_q <= 1'b0;
    end else begin
      settled_head_q <= u_fill.fill_head_valid_q && !u_fill.fill_pop &&
          mshr_settled_i[u_fill.fill_index];
    end
  end

  assign request_set = request_key[SET_W-1:0];
  assign install_set = install_key[SET_W-1:0];

  always_comb begin
    if (rst_ni) begin
      // The MSHR file grants only a request that found a way
      assume (!grant_i || (request && request_found));

      // A fill installs into the way that its grant cleared, and no other
      // fill uses that way (f_way_exclusive)
      assume (!install || !tag_valid[install_set][install_way]);

      // The filled MSHR of the pin holds its way in the held mask of its set
      assume (!(pin_valid_q && request_set == pin_set) || held_i[pin_way_q]);

      // A beat's MSHR stays live until its last beat is taken, so the head
      // beat stays settled once it was
      assume (!settled_head_q || mshr_settled_i[u_fill.fill_index]);

      // The atlas base keeps its reset value. A base write is taken only
      // while the unit is idle, which this cluster does not model.
      assume (atlas_base_i == '0);
    end
  end

  // ==========================================================================
  // Lemmas
  // ==========================================================================

  l_pin_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !pin_valid_q || (tag_valid[pin_set][pin_way_q] && tag_key[pin_set][pin_way_q] == pin_tag));

  // A forced beat was offered, so its MSHR has settled
  l_force_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !fill_force || (u_fill.fill_head_valid_q && settled_head_q));

  l_served_first_lookup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !served_pinned_q || first_lookup);

  // ==========================================================================
  // Properties
  // ==========================================================================

  // The served lane on its pinned line is decided at its first pass after
  // the fill, so the own fill costs one pass of the holder
  f_served_decided :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !served_pinned_q || decided);

  f_served_beat_unforced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !served_bank_q || !fill_force);

  f_served_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !served_pinned_q || u_brick.status_bank[0].state == STATE_SAMPLE ||
          u_brick.status_bank[0].state == STATE_ERROR);

  // ==========================================================================
  // Covers
  // ==========================================================================

  c_pin_take :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pin_take);

  c_served_sample :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      served_pinned_q && u_brick.status_bank[0].state == STATE_SAMPLE);

  c_served_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      served_pinned_q && u_brick.status_bank[0].state == STATE_ERROR);

  c_served_beside_fill :
  cover property (@(posedge clk_i) disable iff (!rst_ni) served_pinned_q && fill_write);

  c_served_beside_replay :
  cover property (@(posedge clk_i) disable iff (!rst_ni) served_pinned_q && hit_replay);

  c_grant_in_pin_set :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      pin_valid_q && grant_i && request_set == pin_set);

  c_pin_inval :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pin_inval);

  c_beat_held_for_served :
  cover property (@(posedge clk_i) disable iff (!rst_ni) served_bank_q && fill_offer && !fill_write);

  c_beat_forced :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fill_force && fill_write);

  c_served_miss :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      served_bank_q && !served_pinned_q && first_lookup && !decided);

endmodule
