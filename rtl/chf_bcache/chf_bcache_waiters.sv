// ============================================================================
// chf_bcache_waiters.sv : waiter masks, full-file mask and wake-ups
// ============================================================================

module chf_bcache_waiters
  import chf_pkg::*;
#(
    parameter  chf_cfg_t    CFG    = CHF_CFG,
    localparam int unsigned RAYS   = CFG.rays,
    localparam int unsigned MSHRS  = CFG.mshrs,
    localparam int unsigned MSHR_W = MSHRS > 1 ? $clog2(MSHRS) : 1,
    localparam int unsigned RAY_W  = $clog2(RAYS)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         alloc_i,
    input  logic [MSHR_W-1:0]            alloc_index_i,
    input  logic [ RAY_W-1:0]            alloc_ray_i,
    input  logic [       1:0]            merge_i,
    input  logic [       1:0][RAY_W-1:0] merge_ray_i,
    input  logic [       1:0][MSHRS-1:0] merge_target_i,
    input  logic [       1:0]            direct_i,
    input  logic [       1:0][RAY_W-1:0] direct_ray_i,
    input  logic                         issue_i,
    input  logic [ RAY_W-1:0]            issue_ray_i,
    input  logic [       1:0]            join_i,
    input  logic [       1:0][RAY_W-1:0] join_ray_i,
    input  logic [ MSHRS-1:0]            poison_i,
    input  logic [ MSHRS-1:0]            fill_i,
    input  logic [ MSHRS-1:0]            free_i,
    input  logic [ MSHRS-1:0]            filled_i,
    input  logic [ MSHRS-1:0]            ind_i,
    input  logic                         look_brick_i,
    input  logic [ RAY_W-1:0]            look_brick_ray_i,
    input  logic                         look_ind_i,
    input  logic [ RAY_W-1:0]            look_ind_ray_i,
    input  logic [       1:0]            block_i,
    input  logic [       1:0][RAY_W-1:0] block_ray_i,
    input  logic                         way_free_i,
    input  logic                         reserve_i,
    input  logic                         slot_free_valid_i,
    input  logic [ RAY_W-1:0]            slot_free_i,
    output logic                         full_waiting_o,
    output logic                         pick_valid_o,
    output logic [ RAY_W-1:0]            pick_o,
    output logic [ MSHRS-1:0]            pinned_o,
    output logic [  RAYS-1:0]            waiting_o,
    output logic                         wake_valid_o,
    output logic [  RAYS-1:0]            wake_mask_o
);

  // ==========================================================================
  // State
  // ==========================================================================

  logic [MSHRS-1:0][RAYS-1:0] mask_q;
  logic [ RAYS-1:0]           full_q;
  logic [ RAYS-1:0]           way_q;
  logic [ RAYS-1:0]           freed;
  logic [ RAYS-1:0]           wake;

  assign freed = slot_free_valid_i ? RAYS'(1) << slot_free_i : '0;

  always_comb begin
    waiting_o = full_q | way_q;
    for (int unsigned m = 0; m < MSHRS; m++) waiting_o |= mask_q[m];
  end

  // A filled MSHR's mask holds the rays that have not looked its line up
  for (genvar m = 0; m < MSHRS; m++) begin : g_pinned
    assign pinned_o[m] = mask_q[m] != '0;
  end

  // ==========================================================================
  // Round-robin pick
  // ==========================================================================

  // The pick is registered to keep the 256-bit search out of the grant path,
  // so it is checked against the mask again before it is used.
  logic [RAY_W-1:0] pointer_q;
  logic [RAY_W-1:0] pick_q;
  logic             pick_any_q;
  logic [RAY_W-1:0] pick;
  logic [RAY_W-1:0] pick_above;
  logic [ RAYS-1:0] above;
  logic             found_above;
  logic             found_any;

  // The last slot is at or above every pointer value
  for (genvar r = 0; r < RAYS; r++) begin : g_above
    if (r == RAYS - 1) begin : g_last
      assign above[r] = full_q[r];
    end else begin : g_compare
      assign above[r] = full_q[r] && RAY_W'(r) >= pointer_q;
    end
  end

  chf_bcache_first #(
      .N(RAYS)
  ) u_first_above (
      .bits_i (above),
      .found_o(found_above),
      .index_o(pick_above)
  );

  chf_bcache_first #(
      .N(RAYS)
  ) u_first_any (
      .bits_i (full_q),
      .found_o(found_any),
      .index_o(pick)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q  <= '0;
      pick_q     <= '0;
      pick_any_q <= 1'b0;
    end else begin
      pick_q     <= found_above ? pick_above : pick;
      pick_any_q <= found_any;
      if (reserve_i) pointer_q <= pick_q + 1'b1;
    end
  end

  assign full_waiting_o = |full_q;
  assign pick_o         = pick_q;
  assign pick_valid_o   = pick_any_q && full_q[pick_q] && !freed[pick_q];

  // ==========================================================================
  // Wake-ups
  // ==========================================================================

  // A fill or a poison wakes the whole mask, a reservation wakes its ray, and
  // a released way wakes every ray that waits for a way
  logic [RAYS-1:0] stop_wake;
  logic [RAYS-1:0] way_wake;
  logic [     1:0] direct_live;
  logic [     1:0] block_live;
  logic            wake_any;

  always_comb begin
    stop_wake = '0;
    for (int unsigned m = 0; m < MSHRS; m++) begin
      if (poison_i[m] || fill_i[m]) stop_wake |= mask_q[m];
    end
    stop_wake &= ~freed;
    way_wake = way_free_i ? way_q & ~freed : '0;
    wake = stop_wake | way_wake;
    for (int unsigned r = 0; r < 2; r++) begin
      if (direct_i[r]) wake[direct_ray_i[r]] = 1'b1;
      if (block_i[r] && way_free_i) wake[block_ray_i[r]] = 1'b1;
    end
    if (reserve_i) wake[pick_q] = 1'b1;
    wake &= ~freed;
  end

  // The valid bit is built from its terms, so the 256-bit OR stays off the
  // path from the allocation stage
  for (genvar r = 0; r < 2; r++) begin : g_direct_live
    assign direct_live[r] = direct_i[r] && !freed[direct_ray_i[r]];
    assign block_live[r]  = block_i[r] && way_free_i && !freed[block_ray_i[r]];
  end

  assign wake_any = stop_wake != '0 || way_wake != '0 || direct_live != '0 || block_live != '0 ||
      reserve_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_valid_o <= 1'b0;
      wake_mask_o  <= '0;
    end else begin
      wake_valid_o <= wake_any;
      wake_mask_o  <= wake;
    end
  end

  // ==========================================================================
  // Masks
  // ==========================================================================

  logic [MSHRS-1:0][RAYS-1:0] mask_d;
  logic [ RAYS-1:0]           full_d;
  logic [ RAYS-1:0]           way_d;
  logic [ RAYS-1:0]           looked_brick;
  logic [ RAYS-1:0]           looked_ind;

  assign looked_brick = look_brick_i ? RAYS'(1) << look_brick_ray_i : '0;
  assign looked_ind   = look_ind_i ? RAYS'(1) << look_ind_ray_i : '0;

  // The first pass of a group at a cache's allocation stage comes after the
  // compare of every pass of the group, so the ray leaves every mask of that
  // cache there. A filled MSHR then drops the ray's pin, and a live one is
  // joined again by the merge of a lane that still misses, which wins over
  // the clear in the same cycle. Merges never target a filled MSHR.
  always_comb begin
    for (int unsigned m = 0; m < MSHRS; m++) begin
      mask_d[m] = mask_q[m];
      if (poison_i[m] || free_i[m]) begin
        mask_d[m] = '0;
      end else if (alloc_i && alloc_index_i == MSHR_W'(m)) begin
        mask_d[m] = RAYS'(1) << alloc_ray_i;
      end else begin
        mask_d[m] &= ~(ind_i[m] ? looked_ind : looked_brick);
        for (int unsigned r = 0; r < 2; r++) begin
          if (merge_i[r] && merge_target_i[r][m]) mask_d[m][merge_ray_i[r]] = 1'b1;
        end
      end
      mask_d[m] &= ~freed;
    end

    // A new pass group leaves the full-file and way masks, and rejoins if it
    // still finds the file full or its set held
    full_d = full_q;
    if (issue_i) full_d[issue_ray_i] = 1'b0;
    for (int unsigned r = 0; r < 2; r++) begin
      if (join_i[r]) full_d[join_ray_i[r]] = 1'b1;
    end
    if (reserve_i) full_d[pick_q] = 1'b0;
    full_d &= ~freed;

    way_d = way_free_i ? '0 : way_q;
    if (issue_i) way_d[issue_ray_i] = 1'b0;
    for (int unsigned r = 0; r < 2; r++) begin
      if (block_i[r] && !way_free_i) way_d[block_ray_i[r]] = 1'b1;
    end
    way_d &= ~freed;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '0;
      full_q <= '0;
      way_q  <= '0;
    end else begin
      mask_q <= mask_d;
      full_q <= full_d;
      way_q  <= way_d;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Every ray that joined a mask stays in some mask until it is woken, its
  // slot is freed or it issues a new pass group
  logic [RAYS-1:0] joined_q;
  logic [RAYS-1:0] joined;
  logic [RAYS-1:0] issued;

  assign issued = issue_i ? RAYS'(1) << issue_ray_i : '0;

  always_comb begin
    joined = '0;
    if (alloc_i) joined[alloc_ray_i] = 1'b1;
    for (int unsigned r = 0; r < 2; r++) begin
      if (merge_i[r] && (merge_target_i[r] & ~poison_i) != '0) joined[merge_ray_i[r]] = 1'b1;
      if (join_i[r]) joined[join_ray_i[r]] = 1'b1;
      if (block_i[r]) joined[block_ray_i[r]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      joined_q <= '0;
    end else begin
      joined_q <= ((joined_q & ~issued) | joined) & ~wake & ~freed;
    end
  end

  a_parked_ray_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (joined_q & ~waiting_o) == '0)
  else $error("chf_bcache_waiters a ray left every mask without a wake-up");

  a_issue_leaves_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_i && !(join_i[0] && join_ray_i[0] == issue_ray_i) &&
      !(join_i[1] && join_ray_i[1] == issue_ray_i) |=> !full_q[$past(
      issue_ray_i
  )])
  else $error("chf_bcache_waiters new pass group left its ray in the full-file mask");

  a_merge_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !((merge_i[0] && (merge_target_i[0] & (poison_i | free_i | filled_i)) != '0) ||
        (merge_i[1] && (merge_target_i[1] & (poison_i | free_i | filled_i)) != '0)))
  else $error("chf_bcache_waiters merge into a poisoned, freeing or filled MSHR");

  a_alloc_not_stopping :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_i |-> !poison_i[alloc_index_i] && !fill_i[alloc_index_i] && !filled_i[alloc_index_i])
  else $error("chf_bcache_waiters allocation of a busy MSHR");

  a_fill_not_filled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (fill_i & filled_i) == '0)
  else $error("chf_bcache_waiters fill of a filled MSHR");

  a_allocated_mask_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> mask_q[alloc_index_i] == '0)
  else $error("chf_bcache_waiters allocated MSHR still has waiters");

  a_wake_valid_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wake_any == (wake != '0))
  else $error("chf_bcache_waiters wake valid differs from the mask");

  a_reserve_waiter :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reserve_i |-> pick_valid_o)
  else $error("chf_bcache_waiters reservation without a valid pick");
`endif

  // ==========================================================================
  // Formal properties
  // ==========================================================================

`ifdef CHF_FORMAL
  `define CHF_WAITERS_PROPERTIES
`elsif SYNTHESIS
`else
  `define CHF_WAITERS_PROPERTIES
`endif

`ifdef CHF_WAITERS_PROPERTIES
  // Rays that entered a mask and have not been woken, freed or reissued
  logic [RAYS-1:0] waiter_joined_q;
  logic [RAYS-1:0] waiter_joined;
  logic [RAYS-1:0] waiter_issued;
  logic [RAYS-1:0] waiter_due;
  logic [RAYS-1:0] waiter_due_q;
  logic [RAYS-1:0] waiter_woken;

  assign waiter_issued = issue_i ? RAYS'(1) << issue_ray_i : '0;
  assign waiter_woken  = wake_valid_o ? wake_mask_o : '0;

  always_comb begin
    waiter_joined = '0;
    if (alloc_i) waiter_joined[alloc_ray_i] = 1'b1;
    for (int unsigned r = 0; r < 2; r++) begin
      if (merge_i[r] && (merge_target_i[r] & ~poison_i) != '0) waiter_joined[merge_ray_i[r]] = 1'b1;
      if (join_i[r]) waiter_joined[join_ray_i[r]] = 1'b1;
      if (block_i[r]) waiter_joined[block_ray_i[r]] = 1'b1;
    end
  end

  // Rays owed a wake-up in the next cycle: every waiter of a fill or a
  // poison, and every way waiter when a way is released
  always_comb begin
    waiter_due = way_free_i ? way_q : '0;
    for (int unsigned m = 0; m < MSHRS; m++) begin
      if (fill_i[m] || poison_i[m]) waiter_due |= mask_q[m];
    end
    waiter_due &= ~freed;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiter_joined_q <= '0;
      waiter_due_q    <= '0;
    end else begin
      waiter_joined_q <= ((waiter_joined_q & ~waiter_issued) | waiter_joined) & ~wake & ~freed;
      waiter_due_q    <= waiter_due;
    end
  end

  // Nothing is lost from a mask: a waiting ray leaves only with a wake-up
  f_waiter_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (waiter_joined_q & ~waiting_o) == '0);

  // A fill, a poison or a released way wakes its waiters one cycle later
  f_wake_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (waiter_due_q & ~waiter_woken) == '0);
  `undef CHF_WAITERS_PROPERTIES
`endif

endmodule
