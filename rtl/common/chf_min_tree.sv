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
  // Tree shape
  // ==========================================================================

  // Shape shared with every min tree, from the package
  localparam int unsigned LATENCY = chf_pkg::tree_level_count(N);
  localparam int unsigned NODES = chf_pkg::tree_level_offset(N, LATENCY + 1);

  if (LATENCY != chf_pkg::tree_latency(N)) begin : g_latency_check
    $error("chf_min_tree latency %0d differs from tree_latency(%0d)", LATENCY, N);
  end

  if (N < 1) begin : g_size_check
    $error("chf_min_tree needs at least one input");
  end

  // ==========================================================================
  // Levels
  // ==========================================================================

  logic signed [WIDTH-1:0] node   [    NODES];
  logic                    valid_q[LATENCY+1];

  for (genvar i = 0; i < N; i++) begin : g_leaf
    assign node[i] = values_i[i];
  end

  assign valid_q[0] = valid_i;

  for (genvar l = 0; l < LATENCY; l++) begin : g_level
    localparam int unsigned IN_BASE = chf_pkg::tree_level_offset(N, l);
    localparam int unsigned OUT_BASE = chf_pkg::tree_level_offset(N, l + 1);
    localparam int unsigned ODD = chf_pkg::tree_level_size(N, l) & 1;
    localparam int unsigned PAIRS = chf_pkg::tree_level_size(N, l) >> 1;

    if (ODD != 0) begin : g_pass
      always_ff @(posedge clk_i) begin
        node[OUT_BASE] <= node[IN_BASE];
      end
    end

    for (genvar p = 0; p < PAIRS; p++) begin : g_pair
      localparam int unsigned A = IN_BASE + ODD + 2 * p;

      always_ff @(posedge clk_i) begin
        node[OUT_BASE+ODD+p] <= (node[A] <= node[A+1]) ? node[A] : node[A+1];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[l+1] <= 1'b0;
      end else begin
        valid_q[l+1] <= valid_q[l];
      end
    end
  end

  assign valid_o = valid_q[LATENCY];
  assign min_o   = node[NODES-1];

  if (LATENCY == 0) begin : g_wire
    logic unused_clock;
    assign unused_clock = clk_i ^ rst_ni;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  if (LATENCY > 0) begin : g_checks
    a_valid_follows :
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> ##LATENCY valid_o)
    else $error("chf_min_tree lost a valid");

    a_no_extra_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_i |-> ##LATENCY !valid_o)
    else $error("chf_min_tree produced an extra valid");

    for (genvar i = 0; i < N; i++) begin : g_bound
      logic signed [WIDTH-1:0] value;
      assign value = values_i[i];

      a_min_bound :
      assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> ##LATENCY min_o <= $past(
          value, LATENCY
      ))
      else $error("chf_min_tree result above input %0d", i);
    end
  end
`endif

endmodule
