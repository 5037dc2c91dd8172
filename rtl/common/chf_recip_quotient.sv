// ============================================================================
// chf_recip_quotient.sv : exact integer quotient from a divisor reciprocal
// ============================================================================

module chf_recip_quotient #(
    parameter int unsigned NUM_W = 62,
    parameter int unsigned DEN_W = 32,
    parameter int unsigned QUO_W = 31,
    parameter int unsigned LATENCY = 7,
    parameter logic [NUM_W-1:0] NUM_ZEROS = '0,
    parameter logic [DEN_W-1:0] DEN_ZEROS = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             valid_i,
    input  logic [NUM_W-1:0] numerator_i,
    input  logic [DEN_W-1:0] divisor_i,
    input  logic [     34:0] recip_i,
    input  logic [      4:0] shift_i,
    input  logic             zero_i,
    output logic             valid_o,
    output logic [QUO_W-1:0] quotient_o
);

  // ==========================================================================
  // Stages
  // ==========================================================================

  // The result is min(floor(N / D), 2^QUO_W - 1), and all ones for D = 0.
  // recip_i, shift_i and zero_i are those of chf_recip_seed for the same
  // divisor. NUM_ZEROS and DEN_ZEROS mark operand bits that the caller
  // guarantees to be zero.
  //
  // Error bound: with 0 <= 1 - x*y < 2^-31.3, the numerator cut below the
  // divisor's leading bit and the floor, the estimate lies in [q - 2, q], so
  // the remainder is in [0, 3D) and two compares against D and 2D finish it.
  localparam int unsigned STAGES = 7;
  localparam int unsigned ESTIMATE_LATENCY = 4;
  localparam int unsigned ESTIMATE_STAGE = 1 + ESTIMATE_LATENCY;
  localparam int unsigned CHECK_STAGE = ESTIMATE_STAGE + 1;

  if (LATENCY != STAGES) begin : g_latency_check
    $error("chf_recip_quotient: latency is %0d, caller expects %0d", STAGES, LATENCY);
  end

  if (CHECK_STAGE + 1 != STAGES) begin : g_stage_check
    $error("chf_recip_quotient: stages add up to %0d, not %0d", CHECK_STAGE + 1, STAGES);
  end

  if (DEN_W < 1 || DEN_W > 32 || QUO_W < 1 || QUO_W > 31 || NUM_W < 1 || NUM_W > 64)
  begin : g_width_check
    $error("chf_recip_quotient: unsupported widths %0d / %0d -> %0d", NUM_W, DEN_W, QUO_W);
  end

  // ==========================================================================
  // Valid pipeline
  // ==========================================================================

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
  // Numerator
  // ==========================================================================

  // Known zero bits of the numerator and divisor are left out of the check
  // side-band.
  localparam logic [33:0] LOW_ZEROS = 34'(64'(NUM_ZEROS));
  localparam logic [31:0] DIVISOR_ZEROS = 32'(DEN_ZEROS) | ~32'((64'd1 << DEN_W) - 64'd1);

  if ($countones(LOW_ZEROS) == 34 || $countones(DIVISOR_ZEROS) == 32) begin : g_zeros_check
    $error("chf_recip_quotient: no numerator or divisor bit left to check");
  end

  typedef struct packed {
    logic        saturate;
    logic [33:0] numerator;
    logic [31:0] divisor;
  } check_t;

  localparam check_t CHECK_ZEROS = '{
      saturate: 1'b0,
      numerator: LOW_ZEROS,
      divisor: DIVISOR_ZEROS
  };

  logic   [NUM_W-1:0] numerator_kept;
  logic   [DEN_W-1:0] divisor_kept;
  logic   [     63:0] numerator;
  logic   [     31:0] divisor;
  logic               saturate;
  check_t             check_entry;
  logic   [     31:0] head_q;
  logic   [     34:0] recip_q;

  assign numerator_kept = numerator_i & ~NUM_ZEROS;
  assign divisor_kept   = divisor_i & ~DEN_ZEROS;
  assign numerator      = 64'(numerator_kept);
  assign divisor        = 32'(divisor_kept);
  assign saturate       = zero_i || ((numerator >> QUO_W) >= 64'(divisor));
  assign check_entry    = '{saturate: saturate, numerator: numerator[33:0], divisor: divisor};

  always_ff @(posedge clk_i) begin
    head_q  <= 32'(numerator >> shift_i);
    recip_q <= recip_i;
  end

  // ==========================================================================
  // Quotient estimate
  // ==========================================================================

  // floor(head * y / 2^35). The product is below 2^67.
  logic [66:0] product;
  logic        product_valid;
  logic [31:0] estimate_q;

  chf_mul #(
      .A_W    (32),
      .B_W    (35),
      .LATENCY(ESTIMATE_LATENCY)
  ) u_estimate_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (valid_q[0]),
      .a_i      (head_q),
      .b_i      (recip_q),
      .valid_o  (product_valid),
      .product_o(product)
  );

  assign estimate_q = product[66:35];

  // ==========================================================================
  // Remainder and correction
  // ==========================================================================

  check_t        check_late;
  logic   [31:0] check_divisor;
  logic          check_valid;

  chf_delay_masked #(
      .T      (check_t),
      .LATENCY(ESTIMATE_STAGE),
      .ZEROS  (CHECK_ZEROS)
  ) u_check_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .data_i (check_entry),
      .valid_o(check_valid),
      .data_o (check_late)
  );

  assign check_divisor = check_late.divisor;

  // Low 34 bits of estimate * divisor
  logic   [31:0] rem_00_q;
  logic   [17:0] rem_01_q;
  logic   [17:0] rem_10_q;
  logic   [ 1:0] rem_11_q;
  logic   [31:0] estimate_1_q;
  logic   [31:0] estimate_plus_1_q;
  logic   [31:0] estimate_plus_2_q;
  check_t        check_1_q;
  logic          check_1_valid;

  always_ff @(posedge clk_i) begin
    rem_00_q          <= estimate_q[15:0] * check_divisor[15:0];
    rem_01_q          <= 18'(estimate_q[15:0] * check_divisor[31:16]);
    rem_10_q          <= 18'(estimate_q[31:16] * check_divisor[15:0]);
    rem_11_q          <= 2'(estimate_q[17:16] * check_divisor[17:16]);
    estimate_1_q      <= estimate_q;
    estimate_plus_1_q <= estimate_q + 32'd1;
    estimate_plus_2_q <= estimate_q + 32'd2;
  end

  chf_delay_masked #(
      .T      (check_t),
      .LATENCY(1),
      .ZEROS  (CHECK_ZEROS)
  ) u_check_stage (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(check_valid),
      .data_i (check_late),
      .valid_o(check_1_valid),
      .data_o (check_1_q)
  );

  // remainder - D and remainder - 2D, mod 2^34, signed. Each is one sum of
  // the partial products, so the remainder never goes through a carry chain
  // of its own.
  logic [33:0] excess_1;
  logic [33:0] excess_2;
  logic [31:0] quotient;

  assign excess_1 = check_1_q.numerator - 34'(rem_00_q) - {rem_01_q, 16'd0} - {rem_10_q, 16'd0}
                  - {rem_11_q, 32'd0} - 34'(check_1_q.divisor);
  assign excess_2 = check_1_q.numerator - 34'(rem_00_q) - {rem_01_q, 16'd0} - {rem_10_q, 16'd0}
                  - {rem_11_q, 32'd0} - {1'b0, check_1_q.divisor, 1'b0};

  always_comb begin
    if (!excess_2[33]) quotient = estimate_plus_2_q;
    else if (!excess_1[33]) quotient = estimate_plus_1_q;
    else quotient = estimate_1_q;
  end

  always_ff @(posedge clk_i) begin
    quotient_o <= check_1_q.saturate ? '1 : quotient[QUO_W-1:0];
  end

  // Product bits below the kept window, and the sign-only differences
  logic unused_bits;
  assign unused_bits = ^{product[34:0], excess_1[32:0], excess_2[32:0], quotient[31:QUO_W]};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_zeros_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> (numerator_i & NUM_ZEROS) == '0 && (divisor_i & DEN_ZEROS) == '0)
  else $error("chf_recip_quotient: an operand bit marked zero is set");

  logic [33:0] remainder;
  assign remainder = check_1_q.numerator - 34'(rem_00_q) - {rem_01_q, 16'd0} - {rem_10_q, 16'd0}
                   - {rem_11_q, 32'd0};

  a_estimate_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      product_valid == valid_q[ESTIMATE_STAGE-1] && check_valid == product_valid &&
      check_1_valid == valid_q[CHECK_STAGE-1])
  else $error("chf_recip_quotient: estimate and side-band out of step");

  // The estimate is never above the quotient and at most two below it
  a_error_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(valid_q[CHECK_STAGE-1] && !check_1_q.saturate &&
        (remainder >= 34'(3) * 34'(check_1_q.divisor))))
  else $error("chf_recip_quotient: estimate outside its error bound");
`endif

endmodule
