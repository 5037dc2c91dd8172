// ============================================================================
// chf_delay.sv : fixed-latency delay line with valid
// ============================================================================

module chf_delay #(
    parameter type         T       = logic,
    parameter int unsigned LATENCY = 1
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic valid_i,
    input  T     data_i,
    output logic valid_o,
    output T     data_o
);

  if (LATENCY == 0) begin : g_wire
    assign valid_o = valid_i;
    assign data_o  = data_i;

    logic unused_reset;
    assign unused_reset = clk_i ^ rst_ni;
  end else begin : g_stages
    logic valid_q[LATENCY];
    T     data_q [LATENCY];

    // Valid is reset, data is not
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int unsigned stage = 0; stage < LATENCY; stage++) begin
          valid_q[stage] <= 1'b0;
        end
      end else begin
        valid_q[0] <= valid_i;
        for (int unsigned stage = 1; stage < LATENCY; stage++) begin
          valid_q[stage] <= valid_q[stage-1];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      data_q[0] <= data_i;
      for (int unsigned stage = 1; stage < LATENCY; stage++) begin
        data_q[stage] <= data_q[stage-1];
      end
    end

    assign valid_o = valid_q[LATENCY-1];
    assign data_o  = data_q[LATENCY-1];
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  if (LATENCY > 0) begin : g_checks
    a_valid_follows :
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> ##LATENCY valid_o)
    else $error("chf_delay lost a valid");

    a_no_extra_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_i |-> ##LATENCY !valid_o)
    else $error("chf_delay produced an extra valid");
  end
`endif

endmodule
