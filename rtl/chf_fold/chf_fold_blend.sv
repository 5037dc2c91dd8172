// ============================================================================
// chf_fold_blend.sv : smooth-minimum blend of the two smallest values
// ============================================================================

module chf_fold_blend
  import chf_pkg::*;
#(
    parameter int unsigned LATENCY = 7
) (
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input fix_t minimum_i,
    input fix_t second_i,
    input logic [19:0] radius_i,
    input fix_t factor_i,
    output logic valid_o,
    output fix_t distance_o
);

  // ==========================================================================
  // Stages
  // ==========================================================================

  // D = m1 - floor(Z * Z * Q / 2^32) with Z = max(R - (m2 - m1), 0). R is
  // the radius modulo 2^20, below which the specification keeps it. A result
  // below -2^31 is given as -2^31, which is a shadow step just as the exact
  // value would be.
  localparam int unsigned STAGES = 7;

  if (LATENCY != STAGES) begin : g_latency_check
    $error("chf_fold_blend: latency is %0d, caller expects %0d", STAGES, LATENCY);
  end

  logic [STAGES-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[STAGES-1];

  // ==========================================================================
  // Overlap
  // ==========================================================================

  logic signed [33:0] overlap;
  logic        [19:0] overlap_q;
  logic        [31:0] factor_q;

  assign overlap = 34'(radius_i) + 34'(minimum_i) - 34'(second_i);

  always_ff @(posedge clk_i) begin
    overlap_q <= overlap[33] ? '0 : overlap[19:0];
    factor_q  <= factor_i;
  end

  // ==========================================================================
  // Z * Z
  // ==========================================================================

  logic [31:0] square_low_q;
  logic [19:0] square_cross_q;
  logic [ 7:0] square_high_q;
  logic [31:0] factor_square_q;

  always_ff @(posedge clk_i) begin
    square_low_q    <= overlap_q[15:0] * overlap_q[15:0];
    square_cross_q  <= overlap_q[15:0] * overlap_q[19:16];
    square_high_q   <= overlap_q[19:16] * overlap_q[19:16];
    factor_square_q <= factor_q;
  end

  logic [22:0] square_upper;
  logic [39:0] square_q;
  logic [31:0] factor_product_q;

  assign square_upper = 23'(square_low_q[31:17]) + 23'(square_cross_q) + {square_high_q, 15'd0};

  always_ff @(posedge clk_i) begin
    square_q         <= {square_upper, square_low_q[16:0]};
    factor_product_q <= factor_square_q;
  end

  // ==========================================================================
  // Z * Z * Q / 2^32
  // ==========================================================================

  logic [31:0] part_00_q;
  logic [31:0] part_01_q;
  logic [31:0] part_10_q;
  logic [31:0] part_11_q;
  logic [23:0] part_20_q;
  logic [23:0] part_21_q;

  always_ff @(posedge clk_i) begin
    part_00_q <= square_q[15:0] * factor_product_q[15:0];
    part_01_q <= square_q[15:0] * factor_product_q[31:16];
    part_10_q <= square_q[31:16] * factor_product_q[15:0];
    part_11_q <= square_q[31:16] * factor_product_q[31:16];
    part_20_q <= square_q[39:32] * factor_product_q[15:0];
    part_21_q <= square_q[39:32] * factor_product_q[31:16];
  end

  logic [33:0] sum_16_q;
  logic [32:0] sum_32_q;
  logic [23:0] sum_48_q;

  always_ff @(posedge clk_i) begin
    sum_16_q <= 34'(part_00_q[31:16]) + 34'(part_01_q) + 34'(part_10_q);
    sum_32_q <= 33'(part_11_q) + 33'(part_20_q);
    sum_48_q <= part_21_q;
  end

  // Only the low 32 bits of the subtrahend matter unless it reaches 2^32
  logic [33:0] lower;
  logic [31:0] subtrahend_q;
  logic        huge_q;

  assign lower = 34'(sum_16_q[33:16]) + 34'(sum_32_q[31:0]) + {2'b0, sum_48_q[15:0], 16'd0};

  always_ff @(posedge clk_i) begin
    subtrahend_q <= lower[31:0];
    huge_q       <= lower[33:32] != '0 || sum_32_q[32] || sum_48_q[23:16] != '0;
  end

  // ==========================================================================
  // Blend
  // ==========================================================================

  fix_t minimum_late;
  logic minimum_valid;

  chf_delay #(
      .T      (fix_t),
      .LATENCY(STAGES - 1)
  ) u_minimum_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .data_i (minimum_i),
      .valid_o(minimum_valid),
      .data_o (minimum_late)
  );

  logic signed [33:0] blended;

  assign blended = 34'(minimum_late) - 34'(subtrahend_q);

  always_ff @(posedge clk_i) begin
    distance_o <= (huge_q || blended < -34'sh8000_0000) ? 32'sh8000_0000 : blended[31:0];
  end

  logic unused_bits;
  assign unused_bits = ^{overlap[32:20], part_00_q[15:0], sum_16_q[15:0]};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> minimum_i <= second_i)
  else $error("chf_fold_blend: second value below the minimum");

  a_minimum_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) minimum_valid == valid_q[STAGES-2])
  else $error("chf_fold_blend: minimum out of step");

  // Blending never raises the distance
  a_not_above :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> distance_o <= $past(
      minimum_late
  ))
  else $error("chf_fold_blend: blend above the minimum");
`endif

endmodule
