// ============================================================================
// chf_bcache_miss.sv : per-pass miss resolution after the tag compare
// ============================================================================

module chf_bcache_miss
  import chf_pkg::*;
#(
    parameter  chf_cfg_t    CFG    = CHF_CFG,
    parameter  int unsigned KEY_W  = 15,
    localparam int unsigned MSHRS  = CFG.mshrs,
    localparam int unsigned MSHR_W = MSHRS > 1 ? $clog2(MSHRS) : 1
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic [ LANES-1:0]             need_i,
    input  logic [ LANES-1:0]             wait_i,
    input  logic [ LANES-1:0]             hit_i,
    input  logic [ LANES-1:0]             match_i,
    input  logic [ LANES-1:0][MSHR_W-1:0] index_i,
    input  logic [ LANES-1:0][ KEY_W-1:0] key_i,
    input  logic [ LANES-1:0][ LANES-1:0] equal_i,
    input  logic                          last_valid_i,
    input  logic [ KEY_W-1:0]             last_key_i,
    input  logic [MSHR_W-1:0]             last_index_i,
    input  logic [ MSHRS-1:0]             active_i,
    input  logic [ MSHRS-1:0]             stop_i,
    input  logic [ MSHRS-1:0]             fill_i,
    input  logic                          grant_i,
    input  logic                          full_i,
    input  logic                          blocked_i,
    input  logic                          lost_i,
    output logic                          request_o,
    output logic [LANE_W-1:0]             request_lane_o,
    output logic                          merge_o,
    output logic [ MSHRS-1:0]             merge_target_o,
    output logic                          direct_o,
    output logic                          join_o,
    output logic                          block_o,
    output logic [ LANES-1:0]             park_o,
    output logic [ LANES-1:0]             miss_o
);

  // ==========================================================================
  // Lane classes
  // ==========================================================================

  // A lane that looked up in the cycle of the previous allocation could not
  // see it, so a key equal to that allocation merges into it. A lane left out
  // of the wait mask neither merges nor requests, and replays unparked.
  logic [LANES-1:0] bypass;
  logic [LANES-1:0] merging;
  logic [LANES-1:0] primary;
  logic [LANES-1:0] same;

  for (genvar l = 0; l < LANES; l++) begin : g_class
    logic missed;

    assign missed     = need_i[l] && !hit_i[l] && wait_i[l];
    assign bypass[l]  = missed && !match_i[l] && last_valid_i && key_i[l] == last_key_i;
    assign merging[l] = missed && (match_i[l] || bypass[l]);
    assign primary[l] = missed && !match_i[l] && !bypass[l];
  end

  // ==========================================================================
  // Requesting lane
  // ==========================================================================

  always_comb begin
    request_lane_o = '0;
    for (int l = LANES - 1; l >= 0; l--) begin
      if (primary[l]) request_lane_o = LANE_W'(l);
    end
  end

  assign request_o = primary != '0;

  for (genvar l = 0; l < LANES; l++) begin : g_same
    assign same[l] = primary[l] && equal_i[l][request_lane_o];
  end

  // ==========================================================================
  // Waits
  // ==========================================================================

  // A lane waits on the MSHR it matched or on the previous allocation. When
  // every way of its set is held, the requesting lane waits for a way.
  logic [LANES-1:0]             blocking;
  logic [LANES-1:0][MSHR_W-1:0] target;
  logic [LANES-1:0]             target_open;

  for (genvar l = 0; l < LANES; l++) begin : g_wait
    assign blocking[l] = same[l] && blocked_i;
    assign target[l] = match_i[l] ? index_i[l] : last_index_i;
    assign target_open[l] = active_i[target[l]] && !stop_i[target[l]];
  end

  // A wait on an MSHR that is poisoned in this cycle goes into this cycle's
  // wake-up vector instead of the mask. A wait on an MSHR whose fill ends in
  // this cycle goes into both, so the ray is woken and pins the line.
  always_comb begin
    merge_target_o = '0;
    direct_o = 1'b0;
    for (int unsigned l = 0; l < LANES; l++) begin
      if (merging[l] && target_open[l]) merge_target_o[target[l]] = 1'b1;
      if (merging[l] && (!target_open[l] || fill_i[target[l]])) direct_o = 1'b1;
    end
  end

  assign merge_o = merge_target_o != '0;
  assign join_o  = request_o && full_i;
  assign block_o = blocked_i;

  for (genvar l = 0; l < LANES; l++) begin : g_outcome
    assign park_o[l] = merging[l] || blocking[l] || (same[l] && grant_i) || (primary[l] && full_i);
    assign miss_o[l] = merging[l] || blocking[l] || (same[l] && grant_i);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_one_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) request_o |-> $onehot(
      {grant_i, full_i, blocked_i, lost_i}
  ))
  else $error("chf_bcache_miss request without exactly one answer");

  a_no_answer_unasked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !request_o |-> !(grant_i || full_i || blocked_i || lost_i))
  else $error("chf_bcache_miss answer without a request");

  a_park_joined :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      park_o != '0 |-> merge_o || direct_o || join_o || block_o || grant_i)
  else $error("chf_bcache_miss park without a waiter mask or wake-up");

  a_classes_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (merging & primary) == '0)
  else $error("chf_bcache_miss lane both merging and primary");

  a_waits_in_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (park_o & ~wait_i) == '0 && (!request_o || wait_i[request_lane_o]))
  else $error("chf_bcache_miss lane outside the wait mask waits or requests");

  a_blocked_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) blocked_i |-> park_o[request_lane_o])
  else $error("chf_bcache_miss miss on a fully held set did not wait for a way");
`endif

endmodule
