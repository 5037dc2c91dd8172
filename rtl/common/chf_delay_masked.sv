// ============================================================================
// chf_delay_masked.sv : delay line that leaves out known zero bits
// ============================================================================

module chf_delay_masked #(
    parameter type                        T       = logic,
    parameter int unsigned                LATENCY = 1,
    parameter logic        [$bits(T)-1:0] ZEROS   = '0
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic valid_i,
    input  T     data_i,
    output logic valid_o,
    output T     data_o
);

  localparam int unsigned WIDTH = $bits(T);
  localparam int unsigned KEPT = WIDTH - $countones(ZEROS);

  if (KEPT < 1) begin : g_zeros_check
    $error("chf_delay_masked: every bit is marked zero");
  end

  // ==========================================================================
  // Kept bits
  // ==========================================================================

  // The bits marked in ZEROS are left out of the line and put back as zeros
  // at its end. A constant bit carried through the line would otherwise be
  // removed by synthesis one stage per optimisation pass.
  function automatic logic [KEPT-1:0] pack_kept(logic [WIDTH-1:0] value);
    logic        [KEPT-1:0] kept;
    int unsigned            position;
    kept     = '0;
    position = 0;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
      if (!ZEROS[bit_index]) begin
        kept[position] = value[bit_index];
        position++;
      end
    end
    return kept;
  endfunction

  function automatic logic [WIDTH-1:0] unpack_kept(logic [KEPT-1:0] kept);
    logic        [WIDTH-1:0] value;
    int unsigned             position;
    value    = '0;
    position = 0;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
      if (!ZEROS[bit_index]) begin
        value[bit_index] = kept[position];
        position++;
      end
    end
    return value;
  endfunction

  logic [WIDTH-1:0] data_bits;
  logic [ KEPT-1:0] kept_in;
  logic [ KEPT-1:0] kept_out;

  assign data_bits = data_i;
  assign kept_in   = pack_kept(data_bits);

  chf_delay #(
      .T      (logic [KEPT-1:0]),
      .LATENCY(LATENCY)
  ) u_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .data_i (kept_in),
      .valid_o(valid_o),
      .data_o (kept_out)
  );

  assign data_o = T'(unpack_kept(kept_out));

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_zeros_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> (data_bits & ZEROS) == '0)
  else $error("chf_delay_masked: a bit marked zero is set");
`endif

endmodule
