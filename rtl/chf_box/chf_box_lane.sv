// ============================================================================
// chf_box_lane.sv : conservative box distance bound, one candidate
// ============================================================================

module chf_box_lane
  import chf_pkg::*;
#(
    parameter int unsigned LATENCY = 6
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic valid_i,
    input  fix_t position_i[3],
    input  fix_t box_min_i [3],
    input  fix_t box_max_i [3],
    output logic valid_o,
    output fix_t bound_o
);

  // ==========================================================================
  // Latencies
  // ==========================================================================

  localparam int unsigned EXCESS_LATENCY = 2;
  localparam int unsigned SUM_LATENCY = 2;
  localparam int unsigned BLEND_LATENCY = 2;
  localparam int unsigned STAGES = EXCESS_LATENCY + SUM_LATENCY + BLEND_LATENCY;

  if (STAGES != LATENCY) begin : g_latency_check
    $error("chf_box_lane: stages add up to %0d, parent expects %0d", STAGES, LATENCY);
  end

  // ==========================================================================
  // Excess per axis
  // ==========================================================================

  logic signed [32:0] below_q [3];
  logic signed [32:0] above_q [3];
  logic signed [32:0] larger  [3];
  logic        [31:0] excess_q[3];

  always_ff @(posedge clk_i) begin
    for (int a = 0; a < 3; a++) begin
      below_q[a] <= $signed(
          {box_min_i[a][31], box_min_i[a]}
      ) - $signed(
          {position_i[a][31], position_i[a]}
      );
      above_q[a] <= $signed(
          {position_i[a][31], position_i[a]}
      ) - $signed(
          {box_max_i[a][31], box_max_i[a]}
      );
    end
  end

  // MIN - P and P - MAX each reach 2^32 - 1, so the excess is 32 bits unsigned
  always_comb begin
    for (int a = 0; a < 3; a++) begin
      larger[a] = (below_q[a] > above_q[a]) ? below_q[a] : above_q[a];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int a = 0; a < 3; a++) begin
      excess_q[a] <= larger[a][32] ? '0 : larger[a][31:0];
    end
  end

  // ==========================================================================
  // Sum and peak of the excesses
  // ==========================================================================

  logic [32:0] pair_sum_q;
  logic [31:0] pair_peak_q;
  logic [31:0] last_q;
  logic [33:0] sum_q;
  logic [31:0] peak_q;

  always_ff @(posedge clk_i) begin
    pair_sum_q  <= {1'b0, excess_q[0]} + {1'b0, excess_q[1]};
    pair_peak_q <= (excess_q[0] > excess_q[1]) ? excess_q[0] : excess_q[1];
    last_q      <= excess_q[2];
  end

  always_ff @(posedge clk_i) begin
    sum_q  <= {1'b0, pair_sum_q} + {2'b0, last_q};
    peak_q <= (pair_peak_q > last_q) ? pair_peak_q : last_q;
  end

  // ==========================================================================
  // Scaled L1 term and clamp
  // ==========================================================================

  // floor(9 * S / 16) is taken as (S + (S >> 3)) >> 1, which is exact and
  // keeps the add at the width of S.
  logic [34:0] blend_wide;
  logic [33:0] blend;
  logic [30:0] blend_clamped_q;
  logic [30:0] peak_clamped_q;
  logic [31:0] bound_q;

  logic        unused_blend_fraction;

  assign blend_wide            = {1'b0, sum_q} + {4'b0, sum_q[33:3]};
  assign blend                 = blend_wide[34:1];
  assign unused_blend_fraction = blend_wide[0];

  // Both operands are clamped to FIX_MAX before the max, which is the same as
  // clamping the max
  always_ff @(posedge clk_i) begin
    blend_clamped_q <= (|blend[33:31]) ? '1 : blend[30:0];
    peak_clamped_q  <= peak_q[31] ? '1 : peak_q[30:0];
  end

  always_ff @(posedge clk_i) begin
    bound_q <= {1'b0, (peak_clamped_q > blend_clamped_q) ? peak_clamped_q : blend_clamped_q};
  end

  assign bound_o = bound_q;

  // ==========================================================================
  // Valid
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

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The bound lies between the largest excess and the L1 distance, both
  // clamped to FIX_MAX
  localparam int unsigned EXCESS_TO_BOUND = SUM_LATENCY + BLEND_LATENCY;

  logic [33:0] excess_total;
  logic [31:0] excess_total_clamped;

  assign excess_total = {2'b0, excess_q[0]} + {2'b0, excess_q[1]} + {2'b0, excess_q[2]};
  assign excess_total_clamped = (|excess_total[33:31]) ? FIX_MAX : excess_total[31:0];

  for (genvar a = 0; a < 3; a++) begin : g_axis_checks
    logic [31:0] excess_clamped;
    assign excess_clamped = excess_q[a][31] ? FIX_MAX : excess_q[a];

    a_bound_above_excess :
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> $unsigned(
        bound_o
    ) >= $past(
        excess_clamped, EXCESS_TO_BOUND
    ))
    else $error("chf_box_lane: bound below the excess of axis %0d", a);
  end

  a_bound_below_l1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> $unsigned(
      bound_o
  ) <= $past(
      excess_total_clamped, EXCESS_TO_BOUND
  ))
  else $error("chf_box_lane: bound above the L1 distance");

  a_bound_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_o || bound_o >= 0);
`endif

endmodule
