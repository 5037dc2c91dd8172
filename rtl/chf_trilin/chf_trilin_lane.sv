// ============================================================================
// chf_trilin_lane.sv : trilinear interpolation and distance scale
// ============================================================================

module chf_trilin_lane
  import chf_pkg::*;
#(
    parameter int unsigned LATENCY = 8
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         valid_i,
    input  sample_lane_t lane_i,
    output logic         valid_o,
    output dist_lane_t   lane_o
);

  // ==========================================================================
  // Latencies
  // ==========================================================================

  localparam int unsigned LERP_X_LATENCY = 2;
  localparam int unsigned LERP_Y_LATENCY = 2;
  localparam int unsigned LERP_Z_LATENCY = 2;
  localparam int unsigned SCALE_LATENCY = 2;
  localparam int unsigned LERP_Y_AT = LERP_X_LATENCY;
  localparam int unsigned LERP_Z_AT = LERP_Y_AT + LERP_Y_LATENCY;
  localparam int unsigned SCALE_AT = LERP_Z_AT + LERP_Z_LATENCY;
  localparam int unsigned STAGES = SCALE_AT + SCALE_LATENCY;

  // Pass-through fields meet the scaled distance in the last register
  localparam int unsigned PASS_DELAY = STAGES - 1;

  if (STAGES != LATENCY) begin : g_latency_check
    $error("chf_trilin_lane: stages add up to %0d, parent expects %0d", STAGES, LATENCY);
  end

  // ==========================================================================
  // Side-band
  // ==========================================================================

  typedef struct packed {
    logic          valid;
    cand_t         cand;
    lane_outcome_e outcome;
    fix_t          value;
  } pass_through_t;

  logic          [7:0] weight_y;
  logic          [7:0] weight_z;
  dscale_t             dist_scale;
  pass_through_t       pass_through;
  logic                weight_y_valid;
  logic                weight_z_valid;
  logic                scale_valid;
  logic                pass_valid;

  chf_delay #(
      .T      (logic [7:0]),
      .LATENCY(LERP_Y_AT)
  ) u_weight_y_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .data_i (lane_i.weight_y),
      .valid_o(weight_y_valid),
      .data_o (weight_y)
  );

  chf_delay #(
      .T      (logic [7:0]),
      .LATENCY(LERP_Z_AT)
  ) u_weight_z_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .data_i (lane_i.weight_z),
      .valid_o(weight_z_valid),
      .data_o (weight_z)
  );

  chf_delay #(
      .T      (dscale_t),
      .LATENCY(SCALE_AT)
  ) u_scale_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .data_i (lane_i.dist_scale),
      .valid_o(scale_valid),
      .data_o (dist_scale)
  );

  chf_delay #(
      .T      (pass_through_t),
      .LATENCY(PASS_DELAY)
  ) u_pass_delay (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(valid_i),
      .data_i(
      '{valid: lane_i.valid, cand: lane_i.cand, outcome: lane_i.outcome, value: lane_i.value}
      ),
      .valid_o(pass_valid),
      .data_o(pass_through)
  );

  // ==========================================================================
  // Interpolation along x
  // ==========================================================================

  // Sample s(a, b, c) sits in bank {z ^ c, y ^ b, x ^ a} of the base parity.
  // Each lerp is s0 * (256 - W) + s1 * W, with the two products registered
  // before their sum.
  logic        [ 2:0] near_bank       [2][2];
  logic signed [ 7:0] near_x          [2][2];
  logic signed [ 7:0] far_x           [2][2];
  logic        [ 8:0] rest_x;
  logic signed [16:0] near_product_x_q[2][2];
  logic signed [16:0] far_product_x_q [2][2];
  logic signed [16:0] lerp_x_sum      [2][2];
  logic signed [15:0] lerp_x_q        [2][2];

  assign rest_x = 9'd256 - 9'(lane_i.weight_x);

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      for (int c = 0; c < 2; c++) begin
        near_bank[b][c] = lane_i.parity ^ {c[0], b[0], 1'b0};
        near_x[b][c] = lane_i.sample[near_bank[b][c]];
        far_x[b][c] = lane_i.sample[near_bank[b][c]^3'b001];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < 2; b++) begin
      for (int c = 0; c < 2; c++) begin
        near_product_x_q[b][c] <= 17'(near_x[b][c] * $signed({1'b0, rest_x}));
        far_product_x_q[b][c]  <= 17'(far_x[b][c] * $signed({1'b0, lane_i.weight_x}));
      end
    end
  end

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      for (int c = 0; c < 2; c++) begin
        lerp_x_sum[b][c] = near_product_x_q[b][c] + far_product_x_q[b][c];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < 2; b++) begin
      for (int c = 0; c < 2; c++) begin
        lerp_x_q[b][c] <= lerp_x_sum[b][c][15:0];
      end
    end
  end

  // ==========================================================================
  // Interpolation along y
  // ==========================================================================

  logic        [ 8:0] rest_y;
  logic signed [24:0] near_product_y_q[2];
  logic signed [24:0] far_product_y_q [2];
  logic signed [24:0] lerp_y_sum      [2];
  logic signed [23:0] lerp_y_q        [2];

  assign rest_y = 9'd256 - 9'(weight_y);

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < 2; c++) begin
      near_product_y_q[c] <= 25'(lerp_x_q[0][c] * $signed({1'b0, rest_y}));
      far_product_y_q[c]  <= 25'(lerp_x_q[1][c] * $signed({1'b0, weight_y}));
    end
  end

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      lerp_y_sum[c] = near_product_y_q[c] + far_product_y_q[c];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < 2; c++) begin
      lerp_y_q[c] <= lerp_y_sum[c][23:0];
    end
  end

  // ==========================================================================
  // Interpolation along z
  // ==========================================================================

  // Y is 24 bits, so it is split at bit 16 to keep every product within
  // 16x16. The two halves are summed separately and joined in the next stage.
  logic        [ 8:0] rest_z;
  logic        [24:0] lerp_z_low_sum;
  logic signed [17:0] lerp_z_high_sum;
  logic        [23:0] lerp_z_low_q;
  logic signed [15:0] lerp_z_high_q;
  logic signed [23:0] interpolated_q;

  assign rest_z = 9'd256 - 9'(weight_z);

  assign lerp_z_low_sum = lerp_y_q[0][15:0] * rest_z + lerp_y_q[1][15:0] * weight_z;
  assign lerp_z_high_sum = $signed(
      lerp_y_q[0][23:16]
  ) * $signed(
      {1'b0, rest_z}
  ) + $signed(
      lerp_y_q[1][23:16]
  ) * $signed(
      {1'b0, weight_z}
  );

  always_ff @(posedge clk_i) begin
    lerp_z_low_q  <= lerp_z_low_sum[23:0];
    lerp_z_high_q <= lerp_z_high_sum[15:0];
  end

  // V = floor((high * 2^16 + low) / 2^8), with low unsigned
  always_ff @(posedge clk_i) begin
    interpolated_q <= {lerp_z_high_q, 8'b0} + {8'b0, lerp_z_low_q[23:8]};
  end

  // ==========================================================================
  // Distance scale
  // ==========================================================================

  // V * DSCALE as two 16x16 partial products on the halves of V
  logic        [31:0] scale_low_q;
  logic signed [23:0] scale_high_q;
  logic signed [27:0] distance;

  always_ff @(posedge clk_i) begin
    scale_low_q  <= interpolated_q[15:0] * dist_scale;
    scale_high_q <= $signed(interpolated_q[23:16]) * $signed({1'b0, dist_scale});
  end

  assign distance = {scale_high_q, 4'b0} + {8'b0, scale_low_q[31:12]};

  // ==========================================================================
  // Output
  // ==========================================================================

  logic [LATENCY-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= LATENCY'({valid_q, valid_i});
    end
  end

  assign valid_o = valid_q[LATENCY-1];

  always_ff @(posedge clk_i) begin
    lane_o.valid <= pass_through.valid;
    lane_o.cand  <= pass_through.cand;
    if (pass_through.outcome == LANE_SAMPLE) begin
      lane_o.outcome <= LANE_VALUE;
      lane_o.value   <= {{4{distance[27]}}, distance};
    end else begin
      lane_o.outcome <= pass_through.outcome;
      lane_o.value   <= pass_through.value;
    end
  end

  logic unused_bits;
  assign unused_bits = ^{scale_low_q[11:0], lerp_x_sum[0][0][16], lerp_x_sum[0][1][16],
                         lerp_x_sum[1][0][16], lerp_x_sum[1][1][16], lerp_y_sum[0][24],
                         lerp_y_sum[1][24], lerp_z_low_sum[24], lerp_z_high_sum[17:16], lerp_z_low_q[7:0]};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_side_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      weight_y_valid == valid_q[LERP_Y_AT-1] && weight_z_valid == valid_q[LERP_Z_AT-1] &&
      scale_valid == valid_q[SCALE_AT-1] && pass_valid == valid_q[PASS_DELAY-1]);

  a_no_sample_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && lane_o.valid |-> lane_o.outcome != LANE_SAMPLE)
  else $error("chf_trilin_lane: a SAMPLE lane left without a value");

  // |V| <= 2^23 and DSCALE < 2^16, so |D| stays below 2^27
  a_distance_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o && lane_o.valid && $past(
      pass_through.outcome
  ) == LANE_SAMPLE |-> lane_o.value >= -(32'sd1 <<< 27) && lane_o.value < (32'sd1 <<< 27));
`endif

endmodule
