// ============================================================================
// chf_mul.sv : pipelined unsigned multiply from 16x16 parts
// ============================================================================

module chf_mul #(
    parameter int unsigned A_W     = 32,
    parameter int unsigned B_W     = 16,
    parameter int unsigned LATENCY = 2
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               valid_i,
    input  logic [    A_W-1:0] a_i,
    input  logic [    B_W-1:0] b_i,
    output logic               valid_o,
    output logic [A_W+B_W-1:0] product_o
);

  // ==========================================================================
  // Shape
  // ==========================================================================

  // Up to 32x16 the two partial products are summed in one stage. Up to
  // 32x32 the four are gathered in two columns and the carry added last, and
  // up to 32x48 the six are gathered in three columns, then two. Every part
  // and sum is as wide as its operands allow, so no register holds a bit
  // that is zero by construction.
  localparam int unsigned SHAPE_NARROW = 0;
  localparam int unsigned SHAPE_WIDE = 1;
  localparam int unsigned SHAPE_LONG = 2;
  localparam int unsigned SHAPE = (B_W <= 16) ? SHAPE_NARROW : (B_W <= 32) ? SHAPE_WIDE : SHAPE_LONG;
  localparam int unsigned STAGES = SHAPE + 2;
  localparam int unsigned PRODUCT_W = A_W + B_W;

  // Operand slices above the low 16 bits
  localparam int unsigned A_HIGH_W = A_W - 16;
  localparam int unsigned B_HIGH_W = (SHAPE == SHAPE_WIDE) ? B_W - 16 : 16;
  localparam int unsigned B_TOP_W = (SHAPE == SHAPE_LONG) ? B_W - 32 : 1;

  if (LATENCY != STAGES) begin : g_latency_check
    $error("chf_mul: latency is %0d, caller expects %0d", STAGES, LATENCY);
  end

  if (A_W < 17 || A_W > 32 || B_W < 16 || B_W > 48) begin : g_width_check
    $error("chf_mul: operands of %0d and %0d bits", A_W, B_W);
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

  logic [        15:0] a_low;
  logic [A_HIGH_W-1:0] a_high;

  assign a_low  = a_i[15:0];
  assign a_high = a_i[A_W-1:16];

  // ==========================================================================
  // 32x16
  // ==========================================================================

  if (SHAPE == SHAPE_NARROW) begin : g_narrow
    logic [      16+B_W-1:0] low_q;
    logic [A_HIGH_W+B_W-1:0] high_q;
    logic [A_HIGH_W+B_W-1:0] upper;

    always_ff @(posedge clk_i) begin
      low_q  <= a_low * b_i;
      high_q <= a_high * b_i;
    end

    // The product above 2^16 fits the width of the high part
    assign upper = high_q + (A_HIGH_W + B_W)'(low_q[16+B_W-1:16]);

    always_ff @(posedge clk_i) begin
      product_o <= {upper, low_q[15:0]};
    end

    // ==========================================================================
    // 32x32
    // ==========================================================================

  end else if (SHAPE == SHAPE_WIDE) begin : g_wide
    logic [                 15:0] b_low;
    logic [         B_HIGH_W-1:0] b_high;
    logic [                 31:0] part_00_q;
    logic [      16+B_HIGH_W-1:0] part_01_q;
    logic [      A_HIGH_W+16-1:0] part_10_q;
    logic [A_HIGH_W+B_HIGH_W-1:0] part_11_q;

    assign b_low  = b_i[15:0];
    assign b_high = b_i[B_W-1:16];

    always_ff @(posedge clk_i) begin
      part_00_q <= a_low * b_low;
      part_01_q <= a_low * b_high;
      part_10_q <= a_high * b_low;
      part_11_q <= a_high * b_high;
    end

    // Columns at 2^16 and 2^32. The upper column holds the product above
    // 2^32 less a carry, so it fits the width of the high parts.
    logic [                 17:0] middle_q;
    logic [A_HIGH_W+B_HIGH_W-1:0] upper_q;
    logic [                 15:0] bottom_q;

    always_ff @(posedge clk_i) begin
      middle_q <= 18'(part_00_q[31:16]) + 18'(part_01_q[15:0]) + 18'(part_10_q[15:0]);
      upper_q <= part_11_q + (A_HIGH_W + B_HIGH_W)'(part_01_q[16+B_HIGH_W-1:16]) +
          (A_HIGH_W + B_HIGH_W)'(part_10_q[A_HIGH_W+16-1:16]);
      bottom_q <= part_00_q[15:0];
    end

    logic [A_HIGH_W+B_HIGH_W-1:0] top;

    assign top = upper_q + (A_HIGH_W + B_HIGH_W)'(middle_q[17:16]);

    always_ff @(posedge clk_i) begin
      product_o <= PRODUCT_W'({top, middle_q[15:0], bottom_q});
    end

    // ==========================================================================
    // 32x48
    // ==========================================================================

  end else begin : g_long
    logic [                15:0] b_low;
    logic [                15:0] b_high;
    logic [         B_TOP_W-1:0] b_top;
    logic [                31:0] part_00_q;
    logic [                31:0] part_01_q;
    logic [     A_HIGH_W+16-1:0] part_10_q;
    logic [     A_HIGH_W+16-1:0] part_11_q;
    logic [      16+B_TOP_W-1:0] part_02_q;
    logic [A_HIGH_W+B_TOP_W-1:0] part_12_q;

    assign b_low  = b_i[15:0];
    assign b_high = b_i[31:16];
    assign b_top  = b_i[B_W-1:32];

    always_ff @(posedge clk_i) begin
      part_00_q <= a_low * b_low;
      part_01_q <= a_low * b_high;
      part_10_q <= a_high * b_low;
      part_11_q <= a_high * b_high;
      part_02_q <= a_low * b_top;
      part_12_q <= a_high * b_top;
    end

    // Columns at 2^16, 2^32 and 2^48
    logic [                33:0] sum_16_q;
    logic [                32:0] sum_32_q;
    logic [A_HIGH_W+B_TOP_W-1:0] sum_48_q;
    logic [                15:0] bottom_q;

    always_ff @(posedge clk_i) begin
      sum_16_q <= 34'(part_00_q[31:16]) + 34'(part_01_q) + 34'(part_10_q);
      sum_32_q <= 33'(part_11_q) + 33'(part_02_q);
      sum_48_q <= part_12_q;
      bottom_q <= part_00_q[15:0];
    end

    // Columns at 2^32 and 2^48, the upper one as wide as the product above
    // 2^48 less a carry
    localparam int unsigned TOP_W = PRODUCT_W - 48;

    logic [     18:0] gather_low_q;
    logic [TOP_W-1:0] gather_high_q;
    logic [     15:0] gather_16_q;
    logic [     15:0] gather_0_q;

    always_ff @(posedge clk_i) begin
      gather_low_q  <= 19'(sum_16_q[33:16]) + 19'(sum_32_q[15:0]);
      gather_high_q <= TOP_W'(sum_32_q[32:16]) + TOP_W'(sum_48_q);
      gather_16_q   <= sum_16_q[15:0];
      gather_0_q    <= bottom_q;
    end

    logic [TOP_W-1:0] top;

    assign top = gather_high_q + TOP_W'(gather_low_q[18:16]);

    always_ff @(posedge clk_i) begin
      product_o <= {top, gather_low_q[15:0], gather_16_q, gather_0_q};
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> product_o == PRODUCT_W'($past(
      a_i, STAGES
  )) * PRODUCT_W'($past(
      b_i, STAGES
  )))
  else $error("chf_mul: product differs from a * b");
`endif

endmodule
