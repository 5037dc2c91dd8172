// ============================================================================
// chf_min_tree.sv : pipelined minimum tree, one register per level
// ============================================================================

module chf_min_tree #(
    parameter int unsigned N     = 8,
    parameter int unsigned WIDTH = 32
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    valid_i,
    input  logic signed [WIDTH-1:0] values_i[N],
    output logic                    valid_o,
    output logic signed [WIDTH-1:0] min_o
);

  // ==========================================================================
  // Tree
  // ==========================================================================

  // The pair tree without its second values is exactly the minimum tree
  localparam int unsigned LATENCY = chf_pkg::tree_latency(N);
  localparam logic signed [WIDTH-1:0] LARGEST = {1'b0, {(WIDTH - 1) {1'b1}}};

  logic signed [WIDTH-1:0] second;

  chf_min2_tree #(
      .N     (N),
      .WIDTH (WIDTH),
      .SECOND(1'b0)
  ) u_tree (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (valid_i),
      .values_i(values_i),
      .valid_o (valid_o),
      .min_o   (min_o),
      .second_o(second)
  );

  // ==========================================================================
  // Unused
  // ==========================================================================

  logic unused_second;
  assign unused_second = ^second;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_no_second :
  assert property (@(posedge clk_i) disable iff (!rst_ni) second == LARGEST)
  else $error("chf_min_tree built a second value");

  // The latency that callers read from this module is that of the tree
  if (LATENCY > 0) begin : g_checks
    a_latency :
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> ##LATENCY valid_o)
    else $error("chf_min_tree valid away from its declared latency");
  end
`endif

endmodule
