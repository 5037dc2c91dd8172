// ============================================================================
// chf_trilin.sv : trilinear sample lanes and distance decode
// ============================================================================

module chf_trilin
  import chf_pkg::*;
#(
    parameter chf_cfg_t CFG = CHF_CFG
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         sample_valid_i,
    input  sample_pass_t sample_i,
    output logic         dist_valid_o,
    output dist_pass_t   dist_o
);

  // ==========================================================================
  // Latencies
  // ==========================================================================

  localparam int unsigned LANE_LATENCY = 8;

  if (CFG.sampler_lanes != LANES) begin : g_lane_check
    $error("chf_trilin: built for %0d sampler lanes", LANES);
  end

  // ==========================================================================
  // Side-band
  // ==========================================================================

  typedef struct packed {
    side_t side;
    fix_t  floor;
    fix_t  floor_second;
    logic  park;
  } pass_side_t;

  pass_side_t pass_side;
  pass_side_t pass_aligned;

  always_comb begin
    pass_side.side         = sample_i.side;
    pass_side.floor        = sample_i.floor;
    pass_side.floor_second = CFG.smooth_blend ? sample_i.floor_second : FIX_MAX;
    pass_side.park         = sample_i.park;
  end

  chf_delay #(
      .T      (pass_side_t),
      .LATENCY(LANE_LATENCY)
  ) u_side_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(sample_valid_i),
      .data_i (pass_side),
      .valid_o(dist_valid_o),
      .data_o (pass_aligned)
  );

  // ==========================================================================
  // Lanes
  // ==========================================================================

  logic       [LANES-1:0] lane_valid;
  dist_lane_t [LANES-1:0] lane_out;

  for (genvar j = 0; j < LANES; j++) begin : g_lane
    chf_trilin_lane #(
        .LATENCY(LANE_LATENCY)
    ) u_lane (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(sample_valid_i),
        .lane_i (sample_i.lane[j]),
        .valid_o(lane_valid[j]),
        .lane_o (lane_out[j])
    );
  end

  assign dist_o.side = pass_aligned.side;
  assign dist_o.floor = pass_aligned.floor;
  assign dist_o.floor_second = pass_aligned.floor_second;
  assign dist_o.park = pass_aligned.park;
  assign dist_o.lane = lane_out;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_lanes_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_valid == {LANES{dist_valid_o}})
  else $error("chf_trilin: lane and side-band latencies differ");

  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(dist_valid_o));
`endif

endmodule
