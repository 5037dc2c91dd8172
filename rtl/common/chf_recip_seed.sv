// ============================================================================
// chf_recip_seed.sv : divisor reciprocal by table and Newton
// ============================================================================

module chf_recip_seed #(
    parameter int unsigned DEN_W = 32,
    parameter int unsigned LATENCY = 9,
    parameter int unsigned LOW_ZEROS = 0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             valid_i,
    input  logic [DEN_W-1:0] divisor_i,
    output logic             valid_o,
    output logic [     34:0] recip_o,
    output logic [      4:0] shift_o,
    output logic             zero_o
);

  // ==========================================================================
  // Stages
  // ==========================================================================

  // recip_o is y, 1.34, with 0 <= 1 - x * y < 2^-31.3 for the divisor
  // normalized to x in [1/2, 1). shift_o is the position of the divisor's
  // leading one, and zero_o flags a zero divisor. The caller guarantees
  // that the LOW_ZEROS lowest divisor bits are zero.
  //
  // Error bound: the seed table keeps |1 - x*y0| <= 2^-9, and the truncated
  // series y = y0*(1+e)*(1+e*e), with every rounding downwards, gives the
  // bound above.
  localparam int unsigned STAGES = 9;

  if (LATENCY != STAGES) begin : g_latency_check
    $error("chf_recip_seed: latency is %0d, caller expects %0d", STAGES, LATENCY);
  end

  if (DEN_W < 1 || DEN_W > 32 || LOW_ZEROS >= DEN_W || LOW_ZEROS > 7) begin : g_width_check
    $error("chf_recip_seed: unsupported divisor width %0d with %0d zeros", DEN_W, LOW_ZEROS);
  end

  // ==========================================================================
  // Seed table
  // ==========================================================================

  // Entry i covers x in [(256 + i) / 512, (257 + i) / 512) and holds
  // round(2^16 * 2 / (a + b)) - 2^16, the best constant 1.16 reciprocal
  // with its leading one dropped.
  function automatic logic [255:0][15:0] seed_table();
    logic [255:0][15:0] table_value;
    logic [31:0] twice;
    for (int unsigned index = 0; index < 256; index++) begin
      twice = (32'd1 << 27) / (32'd513 + 32'(2 * index));
      table_value[index] = 16'(((twice + 32'd1) >> 1) - 32'd65536);
    end
    return table_value;
  endfunction

  localparam logic [255:0][15:0] SEED = seed_table();

  function automatic logic [5:0] leading_zeros(logic [31:0] value);
    logic [5:0] count;
    count = 6'd32;
    for (int unsigned position = 0; position < 32; position++) begin
      if (value[position]) count = 6'(31 - position);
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
  // Normalize the divisor
  // ==========================================================================

  // The normalized divisor keeps the caller's low zeros, so they are left
  // out of its registers rather than carried as constants.
  localparam int unsigned NORM_W = 32 - LOW_ZEROS;

  logic [      31:0] divisor;
  logic [      31:0] divisor_norm;
  logic [       5:0] divisor_zeros;
  logic [NORM_W-1:0] norm_high_q;
  logic [       4:0] shift_q;
  logic              zero_q;

  assign divisor       = 32'(divisor_i) & ~32'((64'd1 << LOW_ZEROS) - 64'd1);
  assign divisor_zeros = leading_zeros(divisor);
  assign divisor_norm  = divisor << divisor_zeros;

  always_ff @(posedge clk_i) begin
    norm_high_q <= NORM_W'(divisor_norm >> LOW_ZEROS);
    shift_q     <= 5'(6'd31 - divisor_zeros);
    zero_q      <= divisor == '0;
  end


  // ==========================================================================
  // Seed
  // ==========================================================================

  logic [NORM_W-1:0] norm_seed_high_q;
  logic [      31:0] norm_seed_q;
  logic [      15:0] seed_q;

  always_ff @(posedge clk_i) begin
    norm_seed_high_q <= norm_high_q;
    seed_q           <= SEED[norm_high_q[30-LOW_ZEROS:23-LOW_ZEROS]];
  end

  assign norm_seed_q = 32'(norm_seed_high_q) << LOW_ZEROS;

  // ==========================================================================
  // First error term
  // ==========================================================================

  // x * y0 = (m * 2^16 + m * seed) / 2^48, needed mod 2^41 only, because
  // 1 - x * y0 is below 2^-9 in magnitude.
  logic [          31:0] seed_low_q;
  logic [          31:0] seed_high_q;
  logic [24-LOW_ZEROS:0] norm_error_high_q;
  logic [          24:0] norm_error_q;
  logic [          15:0] seed_error_q;

  always_ff @(posedge clk_i) begin
    seed_low_q        <= norm_seed_q[15:0] * seed_q;
    seed_high_q       <= norm_seed_q[31:16] * seed_q;
    norm_error_high_q <= norm_seed_q[24:LOW_ZEROS];
    seed_error_q      <= seed_q;
  end

  assign norm_error_q = 25'(norm_error_high_q) << LOW_ZEROS;

  // Bits 40:14 of the product. Its complement is floor((2^48 - P - 1) / 2^14),
  // the error rounded down, and the complement on the sign is the magnitude
  // rounded towards zero.
  logic        [24:0] product_middle;
  logic        [26:0] product_window;
  logic signed [26:0] error_q;
  logic        [25:0] magnitude_q;
  logic        [15:0] seed_step_q;

  assign product_middle = norm_error_q + 25'(seed_low_q[31:16]) + seed_high_q[24:0];
  assign product_window = {product_middle, seed_low_q[15:14]};

  always_ff @(posedge clk_i) begin
    error_q     <= ~product_window;
    magnitude_q <= product_window[25:0] ^ {26{product_window[26]}};
    seed_step_q <= seed_error_q;
  end

  // ==========================================================================
  // Newton step and square of the error
  // ==========================================================================

  logic        [31:0] step_low_q;
  logic signed [27:0] step_high_q;
  logic signed [26:0] error_step_q;
  logic        [31:0] square_low_q;
  logic        [17:0] square_cross_q;
  logic        [ 2:0] square_high_q;
  logic        [15:0] seed_sum_q;

  logic        [17:0] magnitude_26;
  logic signed [10:0] error_high;

  assign magnitude_26 = magnitude_q[25:8];
  assign error_high   = error_q[26:16];

  always_ff @(posedge clk_i) begin
    step_low_q     <= seed_step_q * error_q[15:0];
    step_high_q    <= $signed({1'b0, seed_step_q}) * error_high;
    error_step_q   <= error_q;
    square_low_q   <= magnitude_26[15:0] * magnitude_26[15:0];
    square_cross_q <= magnitude_26[17:16] * magnitude_26[15:0];
    square_high_q  <= 3'(magnitude_26[17:16] * magnitude_26[17:16]);
    seed_sum_q     <= seed_step_q;
  end

  // delta = floor(y0 * e / 2^16) at 2^-34, s = floor(u^2 / 2^18) at 2^-34
  logic signed [28:0] delta;
  logic        [34:0] error_square;
  logic signed [28:0] delta_q;
  logic        [16:0] square_q;
  logic        [15:0] seed_first_q;

  assign delta = 29'(error_step_q) + 29'(step_high_q) + 29'($signed({1'b0, step_low_q[31:16]}));
  assign error_square = 35'(square_low_q) + {square_cross_q, 17'd0} + {square_high_q, 32'd0};

  always_ff @(posedge clk_i) begin
    delta_q      <= delta;
    square_q     <= error_square[34:18];
    seed_first_q <= seed_sum_q;
  end

  // y1 = y0 + delta, 1.34
  logic [16:0] first_high;
  logic [34:0] first_q;
  logic [16:0] square_first_q;

  assign first_high = {1'b1, seed_first_q} + 17'(delta_q >>> 18);

  always_ff @(posedge clk_i) begin
    first_q        <= {first_high, delta_q[17:0]};
    square_first_q <= square_q;
  end

  // ==========================================================================
  // Second correction
  // ==========================================================================

  // t = floor(y1' * s) with y1' the 1.16 truncation of y1
  logic [31:0] tail_product_q;
  logic [34:0] first_tail_q;
  logic [16:0] first_high_inc_q;
  logic [16:0] square_tail_q;

  always_ff @(posedge clk_i) begin
    tail_product_q   <= first_q[33:18] * square_first_q[15:0];
    first_tail_q     <= first_q;
    first_high_inc_q <= first_q[34:18] + 17'd1;
    square_tail_q    <= square_first_q;
  end

  logic [18:0] tail;
  logic [18:0] tail_q;
  logic [34:0] first_sum_q;
  logic [16:0] first_sum_inc_q;

  assign tail = 19'(tail_product_q[31:16])
              + (square_tail_q[16] ? 19'(first_tail_q[33:18]) : 19'd0)
              + (first_tail_q[34] ? 19'(square_tail_q) : 19'd0);

  always_ff @(posedge clk_i) begin
    tail_q          <= tail;
    first_sum_q     <= first_tail_q;
    first_sum_inc_q <= first_high_inc_q;
  end

  // The tail is below 2^17.1, so at most one carry reaches bit 18. The sum
  // leaves unregistered, because the quotient stage registers it beside the
  // shifted numerator.
  logic [19:0] recip_low;

  assign recip_low = 20'(first_sum_q[17:0]) + 20'(tail_q);
  assign recip_o   = {recip_low[18] ? first_sum_inc_q : first_sum_q[34:18], recip_low[17:0]};

  // ==========================================================================
  // Divisor side-band
  // ==========================================================================

  typedef struct packed {
    logic       zero;
    logic [4:0] shift;
  } divisor_side_t;

  divisor_side_t divisor_entry;
  divisor_side_t divisor_late;
  logic          divisor_valid;

  assign divisor_entry = '{zero: zero_q, shift: shift_q};

  chf_delay #(
      .T      (divisor_side_t),
      .LATENCY(STAGES - 1)
  ) u_divisor_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_q[0]),
      .data_i (divisor_entry),
      .valid_o(divisor_valid),
      .data_o (divisor_late)
  );

  assign shift_o = divisor_late.shift;
  assign zero_o  = divisor_late.zero;

  // Product bits below the kept window
  logic unused_bits;
  assign unused_bits = ^{seed_low_q[13:0], seed_high_q[31:25], magnitude_q[7:0], step_low_q[15:0],
                         error_square[17:0], tail_product_q[15:0]};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  if (LOW_ZEROS > 0) begin : g_zeros_held
    a_zeros_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_i |-> divisor_i[LOW_ZEROS-1:0] == '0)
    else $error("chf_recip_seed: a divisor bit marked zero is set");
  end

  a_divisor_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) divisor_valid == valid_o)
  else $error("chf_recip_seed: divisor side-band out of step");

  a_single_carry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(valid_o && recip_low[19]))
  else $error("chf_recip_seed: reciprocal tail overflow");
`endif

endmodule
