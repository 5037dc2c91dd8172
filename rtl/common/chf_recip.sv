// ============================================================================
// chf_recip.sv : exact integer quotient by table and Newton
// ============================================================================

module chf_recip #(
    parameter int unsigned             NUM_W             = 62,
    parameter int unsigned             DEN_W             = 32,
    parameter int unsigned             QUO_W             = 31,
    parameter int unsigned             LATENCY           = 16,
    parameter int unsigned             NUMERATOR_LATENCY = 7,
    parameter logic        [NUM_W-1:0] NUM_ZEROS         = '0,
    parameter logic        [DEN_W-1:0] DEN_ZEROS         = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             valid_i,
    input  logic [DEN_W-1:0] divisor_i,
    input  logic [NUM_W-1:0] numerator_i,
    output logic             valid_o,
    output logic [QUO_W-1:0] quotient_o
);

  // ==========================================================================
  // Stages
  // ==========================================================================

  // The result is min(floor(N / D), 2^QUO_W - 1), and all ones for D = 0.
  //
  // The numerator is sampled SEED_LATENCY cycles after its divisor, when the
  // reciprocal is ready, so a caller whose numerator is late loses nothing.
  // Callers pass the latencies they were built for and elaboration checks
  // them. NUM_ZEROS and DEN_ZEROS mark operand bits that are always zero.
  localparam int unsigned SEED_LATENCY = 9;
  localparam int unsigned QUOTIENT_LATENCY = 7;
  localparam int unsigned STAGES = SEED_LATENCY + QUOTIENT_LATENCY;

  if (LATENCY != STAGES) begin : g_latency_check
    $error("chf_recip: latency is %0d, caller expects %0d", STAGES, LATENCY);
  end

  if (NUMERATOR_LATENCY != QUOTIENT_LATENCY) begin : g_numerator_check
    $error(
        "chf_recip: numerator latency is %0d, caller expects %0d",
        QUOTIENT_LATENCY,
        NUMERATOR_LATENCY
    );
  end

  // ==========================================================================
  // Reciprocal
  // ==========================================================================

  logic             seed_valid;
  logic [     34:0] recip;
  logic [      4:0] shift;
  logic             zero;
  logic [DEN_W-1:0] divisor;
  logic [DEN_W-1:0] divisor_late;
  logic             divisor_valid;

  assign divisor = divisor_i & ~DEN_ZEROS;

  chf_recip_seed #(
      .DEN_W  (DEN_W),
      .LATENCY(SEED_LATENCY)
  ) u_seed (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (valid_i),
      .divisor_i(divisor),
      .valid_o  (seed_valid),
      .recip_o  (recip),
      .shift_o  (shift),
      .zero_o   (zero)
  );

  chf_delay_masked #(
      .T      (logic [DEN_W-1:0]),
      .LATENCY(SEED_LATENCY),
      .ZEROS  (DEN_ZEROS)
  ) u_divisor_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .data_i (divisor),
      .valid_o(divisor_valid),
      .data_o (divisor_late)
  );

  // ==========================================================================
  // Quotient
  // ==========================================================================

  chf_recip_quotient #(
      .NUM_W    (NUM_W),
      .DEN_W    (DEN_W),
      .QUO_W    (QUO_W),
      .LATENCY  (QUOTIENT_LATENCY),
      .NUM_ZEROS(NUM_ZEROS),
      .DEN_ZEROS(DEN_ZEROS)
  ) u_quotient (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (seed_valid),
      .numerator_i(numerator_i),
      .divisor_i  (divisor_late),
      .recip_i    (recip),
      .shift_i    (shift),
      .zero_i     (zero),
      .valid_o    (valid_o),
      .quotient_o (quotient_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_divisor_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) divisor_valid == seed_valid)
  else $error("chf_recip: divisor out of step with its reciprocal");
`endif

endmodule
