// ============================================================================
// fv_waiters.sv : formal harness of chf_bcache_waiters
// ============================================================================

module fv_waiters
  import chf_pkg::*;
#(
    localparam chf_cfg_t    CFG    = CHF_CFG_FORMAL,
    localparam int unsigned RAYS   = CFG.rays,
    localparam int unsigned MSHRS  = CFG.mshrs,
    localparam int unsigned MSHR_W = 1,
    localparam int unsigned RAY_W  = 3
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         alloc_i,
    input logic [MSHR_W-1:0]            alloc_index_i,
    input logic                         alloc_ind_i,
    input logic [ RAY_W-1:0]            alloc_ray_i,
    input logic [       1:0]            merge_i,
    input logic [       1:0][RAY_W-1:0] merge_ray_i,
    input logic [       1:0][MSHRS-1:0] merge_target_i,
    input logic [       1:0]            direct_i,
    input logic [       1:0][RAY_W-1:0] direct_ray_i,
    input logic                         issue_i,
    input logic [ RAY_W-1:0]            issue_ray_i,
    input logic [       1:0]            join_i,
    input logic [       1:0][RAY_W-1:0] join_ray_i,
    input logic [ MSHRS-1:0]            poison_i,
    input logic [ MSHRS-1:0]            fill_i,
    input logic [ MSHRS-1:0]            free_i,
    input logic [ MSHRS-1:0]            drain_i,
    input logic                         look_brick_i,
    input logic [ RAY_W-1:0]            look_brick_ray_i,
    input logic [       1:0]            block_i,
    input logic [       1:0][RAY_W-1:0] block_ray_i,
    input logic                         way_free_i,
    input logic                         reserve_i,
    input logic                         slot_free_valid_i,
    input logic [ RAY_W-1:0]            slot_free_i
);

  typedef enum logic [1:0] {
    MSHR_IDLE     = 2'd0,
    MSHR_LIVE     = 2'd1,
    MSHR_POISONED = 2'd2,
    MSHR_FILLED   = 2'd3
  } mshr_state_e;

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
  // MSHR life
  // ==========================================================================

  // An MSHR is allocated, then filled and pinned until released, or
  // poisoned and drained when its fill ends
  mshr_state_e             state_q[MSHRS];
  logic        [MSHRS-1:0] ind_q;
  logic        [MSHRS-1:0] filled;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ind_q <= '0;
      for (int m = 0; m < MSHRS; m++) state_q[m] <= MSHR_IDLE;
    end else begin
      for (int m = 0; m < MSHRS; m++) begin
        if (alloc_i && alloc_index_i == MSHR_W'(m)) begin
          state_q[m] <= MSHR_LIVE;
          ind_q[m]   <= alloc_ind_i;
        end else if (fill_i[m]) begin
          state_q[m] <= MSHR_FILLED;
        end else if (poison_i[m]) begin
          state_q[m] <= MSHR_POISONED;
        end else if (free_i[m] || drain_i[m]) begin
          state_q[m] <= MSHR_IDLE;
        end
      end
    end
  end

  always_comb begin
    for (int m = 0; m < MSHRS; m++) filled[m] = state_q[m] == MSHR_FILLED;
  end

  // ==========================================================================
  // Unit
  // ==========================================================================

  logic            pick_valid;
  logic [RAYS-1:0] waiting;

  chf_bcache_waiters #(
      .CFG(CFG)
  ) u_waiters (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_i          (alloc_i),
      .alloc_index_i    (alloc_index_i),
      .alloc_ray_i      (alloc_ray_i),
      .merge_i          (merge_i),
      .merge_ray_i      (merge_ray_i),
      .merge_target_i   (merge_target_i),
      .direct_i         (direct_i),
      .direct_ray_i     (direct_ray_i),
      .issue_i          (issue_i),
      .issue_ray_i      (issue_ray_i),
      .join_i           (join_i),
      .join_ray_i       (join_ray_i),
      .poison_i         (poison_i),
      .fill_i           (fill_i),
      .free_i           (free_i),
      .filled_i         (filled),
      .ind_i            (ind_q),
      .look_brick_i     (look_brick_i),
      .look_brick_ray_i (look_brick_ray_i),
      .look_ind_i       (issue_i),
      .look_ind_ray_i   (issue_ray_i),
      .block_i          (block_i),
      .block_ray_i      (block_ray_i),
      .way_free_i       (way_free_i),
      .reserve_i        (reserve_i),
      .slot_free_valid_i(slot_free_valid_i),
      .slot_free_i      (slot_free_i),
      .full_waiting_o   (),
      .pick_valid_o     (pick_valid),
      .pick_o           (),
      .pinned_o         (),
      .waiting_o        (waiting),
      .wake_valid_o     (),
      .wake_mask_o      ()
  );

  // ==========================================================================
  // Assumptions
  // ==========================================================================

  // A brick lookup leaves the masks only for a ray that started a new pass
  // group since it last joined one
  logic [RAYS-1:0] started_q;
  logic [RAYS-1:0] joined;

  always_comb begin
    joined = '0;
    if (alloc_i) joined[alloc_ray_i] = 1'b1;
    for (int r = 0; r < 2; r++) begin
      if (merge_i[r]) joined[merge_ray_i[r]] = 1'b1;
      if (join_i[r]) joined[join_ray_i[r]] = 1'b1;
      if (block_i[r]) joined[block_ray_i[r]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) started_q <= '0;
    else started_q <= (started_q | (issue_i ? RAYS'(1) << issue_ray_i : '0)) & ~joined;
  end

  always_comb begin
    if (rst_ni) begin
      for (int m = 0; m < MSHRS; m++) begin
        assume (!fill_i[m] || state_q[m] == MSHR_LIVE);
        assume (!poison_i[m] || state_q[m] == MSHR_LIVE);
        assume (!free_i[m] || state_q[m] == MSHR_FILLED);
        assume (!drain_i[m] || state_q[m] == MSHR_POISONED);
        assume (!(fill_i[m] && poison_i[m]));
      end
      assume (!alloc_i || state_q[alloc_index_i] == MSHR_IDLE);
      for (int r = 0; r < 2; r++) begin
        for (int m = 0; m < MSHRS; m++) begin
          assume (!(merge_i[r] && merge_target_i[r][m]) ||
              (state_q[m] == MSHR_LIVE && !fill_i[m] && !poison_i[m]));
        end
        assume (!merge_i[r] || merge_target_i[r] != '0);
      end
      assume (!reserve_i || pick_valid);
      assume (!look_brick_i || started_q[look_brick_ray_i] ||
          (issue_i && issue_ray_i == look_brick_ray_i));
    end
  end

  // ==========================================================================
  // Lemmas
  // ==========================================================================

  for (genvar m = 0; m < MSHRS; m++) begin : g_mshr
    l_idle_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (state_q[m] != MSHR_IDLE && state_q[m] != MSHR_POISONED) || u_waiters.mask_q[m] == '0);
  end

  // A waiting ray is in the mask of a live MSHR or in the full-file or way mask
  logic [RAYS-1:0] live_waiting;

  always_comb begin
    live_waiting = u_waiters.full_q | u_waiters.way_q;
    for (int m = 0; m < MSHRS; m++) begin
      if (state_q[m] == MSHR_LIVE) live_waiting |= u_waiters.mask_q[m];
    end
  end

  l_joined_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (u_waiters.waiter_joined_q & ~live_waiting) == '0);

  l_started :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (u_waiters.waiter_joined_q & started_q) == '0);

  logic unused;
  assign unused = ^{waiting};

endmodule
