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

  // Known zero bits are left out of the check side-band and put back after
  // it. A constant bit carried through the delay would otherwise be
  // removed by synthesis one stage per optimisation pass.
  localparam logic [33:0] LOW_ZEROS = 34'(64'(NUM_ZEROS));
  localparam logic [31:0] DIVISOR_ZEROS = 32'(DEN_ZEROS) | ~32'((64'd1 << DEN_W) - 64'd1);
  localparam int unsigned LOW_KEPT = 34 - $countones(LOW_ZEROS);
  localparam int unsigned DIVISOR_KEPT = 32 - $countones(DIVISOR_ZEROS);

  if (LOW_KEPT < 1 || DIVISOR_KEPT < 1) begin : g_zeros_check
    $error("chf_recip_quotient: no numerator or divisor bit left to check");
  end

  typedef struct packed {
    logic                    saturate;
    logic [LOW_KEPT-1:0]     numerator;
    logic [DIVISOR_KEPT-1:0] divisor;
  } check_side_t;

  typedef struct packed {
    logic        saturate;
    logic [33:0] numerator;
    logic [31:0] divisor;
  } check_t;

  function automatic logic [LOW_KEPT-1:0] pack_low(logic [33:0] value);
    logic        [LOW_KEPT-1:0] packed_bits;
    int unsigned                position;
    packed_bits = '0;
    position    = 0;
    for (int unsigned bit_index = 0; bit_index < 34; bit_index++) begin
      if (!LOW_ZEROS[bit_index]) begin
        packed_bits[position] = value[bit_index];
        position++;
      end
    end
    return packed_bits;
  endfunction

  function automatic logic [33:0] unpack_low(logic [LOW_KEPT-1:0] packed_bits);
    logic [33:0] value;
    int unsigned position;
    value    = '0;
    position = 0;
    for (int unsigned bit_index = 0; bit_index < 34; bit_index++) begin
      if (!LOW_ZEROS[bit_index]) begin
        value[bit_index] = packed_bits[position];
        position++;
      end
    end
    return value;
  endfunction

  function automatic logic [DIVISOR_KEPT-1:0] pack_divisor(logic [31:0] value);
    logic        [DIVISOR_KEPT-1:0] packed_bits;
    int unsigned                    position;
    packed_bits = '0;
    position    = 0;
    for (int unsigned bit_index = 0; bit_index < 32; bit_index++) begin
      if (!DIVISOR_ZEROS[bit_index]) begin
        packed_bits[position] = value[bit_index];
        position++;
      end
    end
    return packed_bits;
  endfunction

  function automatic logic [31:0] unpack_divisor(logic [DIVISOR_KEPT-1:0] packed_bits);
    logic [31:0] value;
    int unsigned position;
    value    = '0;
    position = 0;
    for (int unsigned bit_index = 0; bit_index < 32; bit_index++) begin
      if (!DIVISOR_ZEROS[bit_index]) begin
        value[bit_index] = packed_bits[position];
        position++;
      end
    end
    return value;
  endfunction

  function automatic check_t unpack_check(check_side_t side);
    check_t check;
    check.saturate  = side.saturate;
    check.numerator = unpack_low(side.numerator);
    check.divisor   = unpack_divisor(side.divisor);
    return check;
  endfunction

  logic        [NUM_W-1:0] numerator_kept;
  logic        [DEN_W-1:0] divisor_kept;
  logic        [     63:0] numerator;
  logic        [     31:0] divisor;
  logic                    saturate;
  logic        [     31:0] head_q;
  logic        [     34:0] recip_q;
  check_side_t             check_entry_q;

  assign numerator_kept = numerator_i & ~NUM_ZEROS;
  assign divisor_kept   = divisor_i & ~DEN_ZEROS;
  assign numerator      = 64'(numerator_kept);
  assign divisor        = 32'(divisor_kept);
  assign saturate       = zero_i || ((numerator >> QUO_W) >= 64'(divisor));

  always_ff @(posedge clk_i) begin
    head_q <= 32'(numerator >> shift_i);
    recip_q <= recip_i;
    check_entry_q <= '{
        saturate: saturate,
        numerator: pack_low(numerator[33:0]),
        divisor: pack_divisor(divisor)
    };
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

  check_side_t        check_late;
  logic        [31:0] check_divisor;
  logic               check_valid;

  chf_delay #(
      .T      (check_side_t),
      .LATENCY(ESTIMATE_LATENCY)
  ) u_check_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_q[0]),
      .data_i (check_entry_q),
      .valid_o(check_valid),
      .data_o (check_late)
  );

  assign check_divisor = unpack_divisor(check_late.divisor);

  // Low 34 bits of estimate * divisor
  logic        [31:0] rem_00_q;
  logic        [17:0] rem_01_q;
  logic        [17:0] rem_10_q;
  logic        [ 1:0] rem_11_q;
  logic        [31:0] estimate_1_q;
  logic        [31:0] estimate_plus_1_q;
  logic        [31:0] estimate_plus_2_q;
  check_side_t        check_1_late_q;
  check_t             check_1_q;

  always_ff @(posedge clk_i) begin
    rem_00_q          <= estimate_q[15:0] * check_divisor[15:0];
    rem_01_q          <= 18'(estimate_q[15:0] * check_divisor[31:16]);
    rem_10_q          <= 18'(estimate_q[31:16] * check_divisor[15:0]);
    rem_11_q          <= 2'(estimate_q[17:16] * check_divisor[17:16]);
    estimate_1_q      <= estimate_q;
    estimate_plus_1_q <= estimate_q + 32'd1;
    estimate_plus_2_q <= estimate_q + 32'd2;
    check_1_late_q    <= check_late;
  end

  assign check_1_q = unpack_check(check_1_late_q);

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
      product_valid == valid_q[ESTIMATE_STAGE-1] && check_valid == product_valid)
  else $error("chf_recip_quotient: estimate and side-band out of step");

  // The estimate is never above the quotient and at most two below it
  a_error_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(valid_q[CHECK_STAGE-1] && !check_1_q.saturate &&
        (remainder >= 34'(3) * 34'(check_1_q.divisor))))
  else $error("chf_recip_quotient: estimate outside its error bound");
`endif

endmodule
