// ============================================================================
// chf_sqrt.sv : exact integer square root by table and Newton
// ============================================================================

module chf_sqrt #(
    parameter int unsigned ARG_W   = 62,
    parameter int unsigned LATENCY = 26
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       valid_i,
    input  logic [          ARG_W-1:0] radicand_i,
    output logic                       valid_o,
    output logic [(ARG_W + 1)/2 - 1:0] root_o
);

  // ==========================================================================
  // Stages
  // ==========================================================================

  // The result is floor(sqrt(X)). A tangent-line table gives an estimate H0
  // with sqrt(X) <= H0 < sqrt(X) + 1 + sqrt(1 + 2 sqrt(X)), and one Heron step
  // H1 = floor((H0 + floor(X / H0)) / 2) lands on floor(sqrt(X)) or one above
  // it. The quotient is taken from the reciprocal of H0 without its remainder
  // correction, which leaves it up to two low and H1 up to one low, so the
  // signs of X - H1^2 and X - (H1 + 1)^2 pick among three roots.
  //
  // Error bound: the tangent, its rounded-up entries and the truncated offset
  // leave the table value at most 66,563 above 2^32 sqrt(z) for z in [1/4, 1);
  // after the shift by at least one bit pair this is below 2^(16 + pairs / 2),
  // which keeps H0 - sqrt(X) under 1 + sqrt(1 + 2 sqrt(X)) and so the Heron
  // excess (H0 - s)^2 / (2 H0) under 1.
  localparam int unsigned ROOT_W = (ARG_W + 1) / 2;
  localparam int unsigned SEED_LATENCY = 9;
  localparam int unsigned PRODUCT_LATENCY = 4;
  localparam int unsigned ESTIMATE_STAGE = 5;
  localparam int unsigned NUMERATOR_STAGE = ESTIMATE_STAGE + SEED_LATENCY;
  localparam int unsigned QUOTIENT_STAGE = NUMERATOR_STAGE + 1 + PRODUCT_LATENCY;
  localparam int unsigned STAGES = QUOTIENT_STAGE + 3;

  if (LATENCY != STAGES) begin : g_latency_check
    $error("chf_sqrt: latency is %0d, caller expects %0d", STAGES, LATENCY);
  end

  // Below 2^62 the radicand always has a leading zero pair, which the bound needs
  if (ARG_W < 2 || ARG_W > 62) begin : g_width_check
    $error("chf_sqrt: radicand width %0d outside 2 to 62", ARG_W);
  end

  // ==========================================================================
  // Tangent table
  // ==========================================================================

  // Entry i covers z in [i / 128, (i + 1) / 128) for i = 32 to 127. It holds
  // the tangent of sqrt at the interval middle: BASE = ceil(2^32 L(i / 128))
  // and SLOPE = ceil(2^16 L'), both rounded up so the line stays above sqrt.
  function automatic logic [127:0] ceil_root(logic [127:0] value);
    logic [127:0] root;
    logic [127:0] trial;
    root = '0;
    for (int position = 63; position >= 0; position--) begin
      trial = root | (128'd1 << position);
      if (trial * trial <= value) root = trial;
    end
    if (root * root < value) root = root + 128'd1;
    return root;
  endfunction

  function automatic logic [127:0][31:0] base_table();
    logic [127:0][31:0] table_value;
    logic [127:0] scaled;
    logic [127:0] odd;
    table_value = '0;
    for (int unsigned index = 32; index < 128; index++) begin
      scaled = (128'd1 << 27) * 128'(4 * index + 1);
      odd = 128'(2 * index + 1);
      table_value[index] = 32'(ceil_root((scaled * scaled + odd - 128'd1) / odd));
    end
    return table_value;
  endfunction

  function automatic logic [127:0][15:0] slope_table();
    logic [127:0][15:0] table_value;
    logic [127:0] odd;
    table_value = '0;
    for (int unsigned index = 32; index < 128; index++) begin
      odd = 128'(2 * index + 1);
      table_value[index] = 16'(ceil_root(((128'd1 << 38) + odd - 128'd1) / odd));
    end
    return table_value;
  endfunction

  localparam logic [127:0][31:0] BASE = base_table();
  localparam logic [127:0][15:0] SLOPE = slope_table();

  function automatic logic [6:0] leading_zeros(logic [63:0] value);
    logic [6:0] count;
    count = 7'd64;
    for (int unsigned position = 0; position < 64; position++) begin
      if (value[position]) count = 7'(63 - position);
    end
    return count;
  endfunction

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
  // Estimate
  // ==========================================================================

  // Even normalization into [2^62, 2^64), then z = Xn / 2^64
  logic [63:0] radicand;
  logic [ 5:0] pairs;
  logic [63:0] normalized;
  logic [22:0] head_q;
  logic [ 5:0] pairs_q;

  assign radicand   = 64'(radicand_i);
  assign pairs      = 6'(leading_zeros(radicand) >> 1);
  assign normalized = radicand << {pairs, 1'b0};

  always_ff @(posedge clk_i) begin
    head_q  <= normalized[63:41];
    pairs_q <= pairs;
  end

  // Table lookup, the offset is taken at its upper end
  logic [31:0] base_q;
  logic [15:0] slope_q;
  logic [15:0] offset_q;
  logic [ 5:0] pairs_table_q;

  always_ff @(posedge clk_i) begin
    base_q        <= BASE[head_q[22:16]];
    slope_q       <= SLOPE[head_q[22:16]];
    offset_q      <= head_q[15:0];
    pairs_table_q <= pairs_q;
  end

  logic [31:0] rise_q;
  logic [31:0] base_rise_q;
  logic [15:0] slope_rise_q;
  logic [ 5:0] pairs_rise_q;

  always_ff @(posedge clk_i) begin
    rise_q       <= slope_q * offset_q;
    base_rise_q  <= base_q;
    slope_rise_q <= slope_q;
    pairs_rise_q <= pairs_table_q;
  end

  // ceil(slope * (offset + 1) / 2^7)
  logic [32:0] lift_q;
  logic [31:0] base_lift_q;
  logic [ 5:0] pairs_lift_q;

  always_ff @(posedge clk_i) begin
    lift_q       <= 33'(rise_q) + 33'(slope_rise_q) + 33'd127;
    base_lift_q  <= base_rise_q;
    pairs_lift_q <= pairs_rise_q;
  end

  // Adding 2^pairs before the shift makes H0 = floor(S0 / 2^pairs) + 1
  logic [    33:0] scaled_sum;
  logic [ROOT_W:0] estimate_q;

  assign scaled_sum = 34'(base_lift_q) + 34'(lift_q[32:7]) + (34'd1 << pairs_lift_q);

  always_ff @(posedge clk_i) begin
    estimate_q <= (ROOT_W + 1)'(scaled_sum >> pairs_lift_q);
  end

  // ==========================================================================
  // Reciprocal of the estimate
  // ==========================================================================

  logic        seed_valid;
  logic [34:0] recip;
  logic [ 4:0] shift;
  logic        zero;

  chf_recip_seed #(
      .DEN_W  (ROOT_W + 1),
      .LATENCY(SEED_LATENCY)
  ) u_seed (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (valid_q[ESTIMATE_STAGE-1]),
      .divisor_i(estimate_q),
      .valid_o  (seed_valid),
      .recip_o  (recip),
      .shift_o  (shift),
      .zero_o   (zero)
  );

  logic [ARG_W-1:0] radicand_late;
  logic             radicand_valid;

  chf_delay #(
      .T      (logic [ARG_W-1:0]),
      .LATENCY(NUMERATOR_STAGE)
  ) u_radicand_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .data_i (radicand_i),
      .valid_o(radicand_valid),
      .data_o (radicand_late)
  );

  // ==========================================================================
  // Quotient estimate
  // ==========================================================================

  // floor(head * y / 2^35) with head = X cut below the leading bit of H0.
  // It lies in [q - 2, q] for q = floor(X / H0) < 2^31, so head fits 32 bits.
  logic [31:0] quotient_head_q;
  logic [34:0] quotient_recip_q;
  logic [66:0] product;
  logic        product_valid;

  always_ff @(posedge clk_i) begin
    quotient_head_q  <= 32'(64'(radicand_late) >> shift);
    quotient_recip_q <= recip;
  end

  chf_mul #(
      .A_W    (32),
      .B_W    (35),
      .LATENCY(PRODUCT_LATENCY)
  ) u_quotient_mul (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (valid_q[NUMERATOR_STAGE]),
      .a_i      (quotient_head_q),
      .b_i      (quotient_recip_q),
      .valid_o  (product_valid),
      .product_o(product)
  );

  // ==========================================================================
  // Heron step
  // ==========================================================================

  logic [  ROOT_W:0] estimate_late;
  logic              estimate_valid;
  logic [ROOT_W-1:0] quotient;

  assign quotient = product[ROOT_W+34:35];

  chf_delay #(
      .T      (logic [ROOT_W:0]),
      .LATENCY(QUOTIENT_STAGE - ESTIMATE_STAGE)
  ) u_estimate_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_q[ESTIMATE_STAGE-1]),
      .data_i (estimate_q),
      .valid_o(estimate_valid),
      .data_o (estimate_late)
  );

  logic [ARG_W-1:0] radicand_quotient;
  logic             radicand_quotient_valid;
  logic [ARG_W-1:0] radicand_check;
  logic             radicand_check_valid;

  chf_delay #(
      .T      (logic [ARG_W-1:0]),
      .LATENCY(QUOTIENT_STAGE - NUMERATOR_STAGE)
  ) u_quotient_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(radicand_valid),
      .data_i (radicand_late),
      .valid_o(radicand_quotient_valid),
      .data_o (radicand_quotient)
  );

  chf_delay #(
      .T      (logic [ARG_W-1:0]),
      .LATENCY(STAGES - 1 - QUOTIENT_STAGE)
  ) u_check_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(radicand_quotient_valid),
      .data_i (radicand_quotient),
      .valid_o(radicand_check_valid),
      .data_o (radicand_check)
  );

  logic [ROOT_W+1:0] heron_sum;
  logic [  ROOT_W:0] heron_q;

  assign heron_sum = (ROOT_W + 2)'(estimate_late) + (ROOT_W + 2)'(quotient);

  always_ff @(posedge clk_i) begin
    heron_q <= heron_sum[ROOT_W+1:1];
  end

  // ==========================================================================
  // Correction
  // ==========================================================================

  // Low 34 bits of H1^2 from three partial products, and 2 H1 + 1
  logic [    31:0] heron_wide;
  logic [    31:0] square_low_q;
  logic [    16:0] square_cross_q;
  logic [     1:0] square_high_q;
  logic [    33:0] step_q;
  logic [ROOT_W:0] root_q;
  logic [ROOT_W:0] root_less_q;
  logic [ROOT_W:0] root_more_q;

  assign heron_wide = 32'(heron_q);

  always_ff @(posedge clk_i) begin
    square_low_q   <= heron_wide[15:0] * heron_wide[15:0];
    square_cross_q <= 17'(heron_wide[15:0] * heron_wide[31:16]);
    square_high_q  <= 2'(heron_wide[17:16] * heron_wide[17:16]);
    step_q         <= {1'b0, heron_wide, 1'b1};
    root_q         <= heron_q;
    root_less_q    <= heron_q - 1'b1;
    root_more_q    <= heron_q + 1'b1;
  end

  // X - H1^2 and X - (H1 + 1)^2, mod 2^34, signed
  logic [33:0] excess;
  logic [33:0] excess_next;

  assign excess = 34'(radicand_check) - 34'(square_low_q) - {square_cross_q, 17'd0}
                - {square_high_q, 32'd0};
  assign excess_next = 34'(radicand_check) - 34'(square_low_q) - {square_cross_q, 17'd0}
                     - {square_high_q, 32'd0} - step_q;

  always_ff @(posedge clk_i) begin
    if (excess[33]) root_o <= ROOT_W'(root_less_q);
    else if (!excess_next[33]) root_o <= ROOT_W'(root_more_q);
    else root_o <= ROOT_W'(root_q);
  end

  // Bits below the table index and offset, the product below the quotient,
  // and the sign-only differences. H0 is never zero.
  logic unused_bits;
  assign unused_bits = ^{
    normalized[40:0],
    lift_q[6:0],
    heron_sum[0],
    excess[32:0],
    excess_next[32:0],
    product[34:0],
    product[66:ROOT_W+35],
    zero,
    seed_valid,
    product_valid
  };

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_seed_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seed_valid == valid_q[NUMERATOR_STAGE-1] && product_valid == valid_q[QUOTIENT_STAGE-1] &&
      estimate_valid == product_valid)
  else $error("chf_sqrt: reciprocal, quotient and estimate out of step");

  a_radicand_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      radicand_valid == valid_q[NUMERATOR_STAGE-1] &&
      radicand_quotient_valid == valid_q[QUOTIENT_STAGE-1] &&
      radicand_check_valid == valid_q[STAGES-2])
  else $error("chf_sqrt: radicand side-band out of step");

  // H0 never falls below the root, so the quotient stays below 2^31
  a_estimate_above :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(valid_q[ESTIMATE_STAGE-1] &&
        128'(estimate_q) * 128'(estimate_q) < 128'($past(
      radicand_i, ESTIMATE_STAGE
  ))))
  else $error("chf_sqrt: estimate below the root");

  // The quotient estimate is at most two below floor(X / H0)
  logic [127:0] quotient_taken;
  assign quotient_taken = 128'(quotient) * 128'(estimate_late);

  a_quotient_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[QUOTIENT_STAGE-1] |->
      quotient_taken <= 128'(radicand_quotient) &&
      128'(radicand_quotient) < quotient_taken + 128'(3) * 128'(estimate_late))
  else $error("chf_sqrt: quotient estimate outside its error bound");

  // One correction either way is enough: (H1 - 1)^2 <= X < (H1 + 2)^2
  a_one_correction :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(valid_q[STAGES-2] &&
        ((root_q != '0 && 128'(root_less_q) * 128'(root_less_q) > 128'(radicand_check)) ||
         128'(root_more_q + 1'b1) * 128'(root_more_q + 1'b1) <= 128'(radicand_check))))
  else $error("chf_sqrt: Heron step more than one from the root");
`endif

endmodule
