// ============================================================================
// fv_mshr.sv : formal harness of chf_bcache_mshr
// ============================================================================

module fv_mshr
  import chf_pkg::*;
#(
    localparam chf_cfg_t    CFG       = CHF_CFG_FORMAL,
    localparam int unsigned MSHRS     = CFG.mshrs,
    localparam int unsigned MSHR_W    = 1,
    localparam int unsigned RAY_W     = $clog2(ray_slots(CFG)),
    localparam int unsigned LINE_W    = ADDR_W - 5,
    localparam int unsigned SET_W     = $clog2(CFG.cache_sets),
    localparam int unsigned IND_SET_W = $clog2(CFG.ind_sets),
    localparam int unsigned WAY_W     = 1,
    localparam int unsigned IND_WAY_W = 2,
    localparam int unsigned ENTRY_W   = 2
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  range_i,
    input logic        [LINE_W-1:0]              range_low_i,
    input logic        [  LINE_W:0]              range_high_i,
    input logic                                  inval_i,
    input atlas_slot_t                           inval_slot_i,
    input logic        [       1:0]              request_i,
    input logic        [       1:0][  RAY_W-1:0] request_ray_i,
    input logic        [       1:0][ LINE_W-1:0] request_key_i,
    input logic        [       1:0][ENTRY_W-1:0] request_way_i,
    input logic        [       1:0]              request_found_i,
    input logic                                  full_waiting_i,
    input logic                                  hold_valid_i,
    input logic                                  hold_ind_i,
    input logic        [ SET_W-1:0]              hold_set_i,
    input logic        [ RAY_W-1:0]              hold_ray_i,
    input logic        [       1:0]              served_i,
    input logic                                  turn_valid_i,
    input logic                                  turn_release_i,
    input logic                                  done_valid_i,
    input logic        [ RAY_W-1:0]              done_ray_i,
    input logic                                  arm_i,
    input logic        [ RAY_W-1:0]              arm_ray_i,
    input logic                                  end_i,
    input logic        [ RAY_W-1:0]              end_ray_i,
    input logic                                  reserve_i,
    input logic        [ RAY_W-1:0]              reserve_ray_i,
    input logic                                  slot_free_valid_i,
    input logic        [ RAY_W-1:0]              slot_free_i,
    input logic                                  brick_free_i,
    input logic                                  brick_fill_i,
    input logic        [MSHR_W-1:0]              brick_free_index_i,
    input logic                                  brick_error_i,
    input logic        [MSHR_W-1:0]              brick_error_index_i,
    input logic                                  ind_free_i,
    input logic                                  ind_fill_i,
    input logic        [MSHR_W-1:0]              ind_free_index_i,
    input logic        [ MSHRS-1:0]              pinned_i,
    input logic        [       1:0]              rd_req_ready_i
);

  localparam int unsigned REQ_BRICK = 0;
  localparam int unsigned REQ_IND = 1;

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
  // Unit
  // ==========================================================================

  logic [         MSHRS-1:0]              reserve_open;
  logic                                   check_reserved;
  logic [         MSHRS-1:0]              live;
  logic [         MSHRS-1:0]              filled;
  logic [         MSHRS-1:0]              active;
  logic [         MSHRS-1:0]              poisoned;
  logic [         MSHRS-1:0]              ind;
  logic [         MSHRS-1:0][ LINE_W-1:0] key;
  logic [         MSHRS-1:0][ENTRY_W-1:0] way;
  logic [  CFG.ind_ways-1:0]              ind_held;
  logic [CFG.cache_ways-1:0]              brick_held;
  logic [               1:0][  SET_W-1:0] request_set;

  chf_bcache_mshr #(
      .CFG(CFG)
  ) u_mshr (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ind_key_i          ('0),
      .ind_match_o        (),
      .ind_index_o        (),
      .brick_key_i        ('0),
      .brick_match_o      (),
      .brick_index_o      (),
      .ind_held_set_i     (request_key_i[REQ_IND][IND_SET_W-1:0]),
      .ind_held_o         (ind_held),
      .brick_held_set_i   (request_key_i[REQ_BRICK][SET_W-1:0]),
      .brick_held_o       (brick_held),
      .range_i            (range_i),
      .range_low_i        (range_low_i),
      .range_high_i       (range_high_i),
      .inval_i            (inval_i),
      .inval_slot_i       (inval_slot_i),
      .poison_o           (),
      .request_i          (request_i),
      .request_ray_i      (request_ray_i),
      .request_key_i      (request_key_i),
      .request_way_i      (request_way_i),
      .request_found_i    (request_found_i),
      .request_addr_i     ('0),
      .full_waiting_i     (full_waiting_i),
      .hold_valid_i       (hold_valid_i),
      .hold_ind_i         (hold_ind_i),
      .hold_set_i         (hold_set_i),
      .hold_ray_i         (hold_ray_i),
      .served_i           (served_i),
      .turn_valid_i       (turn_valid_i),
      .turn_release_i     (turn_release_i),
      .done_valid_i       (done_valid_i),
      .done_ray_i         (done_ray_i),
      .in_hold_o          (),
      .grant_o            (),
      .full_o             (),
      .blocked_o          (),
      .lost_o             (),
      .grant_index_o      (),
      .last_valid_o       (),
      .last_ind_o         (),
      .last_key_o         (),
      .last_index_o       (),
      .arm_i              (arm_i),
      .arm_ray_i          (arm_ray_i),
      .end_i              (end_i),
      .end_ray_i          (end_ray_i),
      .reserve_i          (reserve_i),
      .reserve_ray_i      (reserve_ray_i),
      .reserve_open_o     (reserve_open[0]),
      .check_ray_i        (reserve_ray_i),
      .check_reserved_o   (check_reserved),
      .holder_reserved_o  (),
      .slot_free_valid_i  (slot_free_valid_i),
      .slot_free_i        (slot_free_i),
      .brick_free_i       (brick_free_i),
      .brick_fill_i       (brick_fill_i),
      .brick_free_index_i (brick_free_index_i),
      .brick_error_i      (brick_error_i),
      .brick_error_index_i(brick_error_index_i),
      .ind_free_i         (ind_free_i),
      .ind_fill_i         (ind_fill_i),
      .ind_free_index_i   (ind_free_index_i),
      .pinned_i           (pinned_i),
      .release_o          (),
      .live_o             (live),
      .filled_o           (filled),
      .active_o           (active),
      .poisoned_o         (poisoned),
      .settled_o          (),
      .error_o            (),
      .ind_o              (ind),
      .key_o              (key),
      .way_o              (way),
      .rd_req_valid_o     (),
      .rd_req_ready_i     (rd_req_ready_i),
      .rd_req_o           ()
  );

  assign reserve_open[MSHRS-1:1] = '0;

  // ==========================================================================
  // Assumptions
  // ==========================================================================

  // The miss stage allocates a key that no live MSHR has, into a way that
  // the held masks show free. Fill ends name live MSHRs of their kind, and
  // a reservation goes to a full-file waiter without one.
  logic [1:0] key_live;
  logic       ray_reserved;

  always_comb begin
    key_live     = '0;
    ray_reserved = 1'b0;
    for (int m = 0; m < MSHRS; m++) begin
      if (active[m] && !ind[m] && key[m] == request_key_i[REQ_BRICK]) key_live[REQ_BRICK] = 1'b1;
      if (active[m] && ind[m] && key[m] == request_key_i[REQ_IND]) key_live[REQ_IND] = 1'b1;
      if (u_mshr.reserved_q[m] && u_mshr.owner_q[m] == reserve_ray_i) ray_reserved = 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int r = 0; r < 2; r++) begin
        if (request_i[r] && request_found_i[r]) assume (!key_live[r]);
      end
      if (request_i[REQ_BRICK] && request_found_i[REQ_BRICK]) begin
        assume (request_way_i[REQ_BRICK][1] == 1'b0 && !brick_held[request_way_i[REQ_BRICK][0]]);
      end
      if (request_i[REQ_IND] && request_found_i[REQ_IND]) begin
        assume (!ind_held[request_way_i[REQ_IND]]);
      end
      assume (!brick_free_i || (live[brick_free_index_i] && !ind[brick_free_index_i]));
      assume (!ind_free_i || (live[ind_free_index_i] && ind[ind_free_index_i]));
      assume (!brick_fill_i || (brick_free_i && !poisoned[brick_free_index_i]));
      assume (!ind_fill_i || (ind_free_i && !poisoned[ind_free_index_i]));
      assume (!(brick_free_i && ind_free_i && brick_free_index_i == ind_free_index_i));
      assume (!reserve_i || (reserve_open[0] && full_waiting_i && !check_reserved));
    end
  end

  logic unused;
  assign unused = ^{filled, ray_reserved};

endmodule
