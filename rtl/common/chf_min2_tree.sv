// ============================================================================
// chf_min2_tree.sv : pipelined tree of the two smallest values
// ============================================================================

module chf_min2_tree #(
    parameter int unsigned N      = 8,
    parameter int unsigned WIDTH  = 32,
    parameter bit          SECOND = 1'b1
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    valid_i,
    input  logic signed [WIDTH-1:0] values_i[N],
    output logic                    valid_o,
    output logic signed [WIDTH-1:0] min_o,
    output logic signed [WIDTH-1:0] second_o
);

  // ==========================================================================
  // Tree shape
  // ==========================================================================

  localparam int unsigned LATENCY = chf_pkg::tree_latency(N);
  localparam int unsigned NODES = chf_pkg::tree_level_offset(N, LATENCY + 1);

  // A lone input has no second value, so it is paired with the largest one.
  // Without SECOND no second value is built and second_o is held at LARGEST.
  localparam logic signed [WIDTH-1:0] LARGEST = {1'b0, {(WIDTH - 1) {1'b1}}};

  if (N < 1) begin : g_size_check
    $error("chf_min2_tree needs at least one input");
  end

  // ==========================================================================
  // Levels
  // ==========================================================================

  logic signed [WIDTH-1:0] node_min   [    NODES];
  logic signed [WIDTH-1:0] node_second[    NODES];
  logic                    valid_q    [LATENCY+1];

  for (genvar i = 0; i < N; i++) begin : g_leaf
    assign node_min[i]    = values_i[i];
    assign node_second[i] = LARGEST;
  end

  assign valid_q[0] = valid_i;

  for (genvar l = 0; l < LATENCY; l++) begin : g_level
    localparam int unsigned IN_BASE = chf_pkg::tree_level_offset(N, l);
    localparam int unsigned OUT_BASE = chf_pkg::tree_level_offset(N, l + 1);
    localparam int unsigned ODD = chf_pkg::tree_level_size(N, l) & 1;
    localparam int unsigned PAIRS = chf_pkg::tree_level_size(N, l) >> 1;

    if (ODD != 0) begin : g_pass
      always_ff @(posedge clk_i) begin
        node_min[OUT_BASE] <= node_min[IN_BASE];
      end

      if (SECOND) begin : g_second
        always_ff @(posedge clk_i) begin
          node_second[OUT_BASE] <= node_second[IN_BASE];
        end
      end else begin : g_no_second
        assign node_second[OUT_BASE] = LARGEST;
      end
    end

    for (genvar p = 0; p < PAIRS; p++) begin : g_pair
      localparam int unsigned A = IN_BASE + ODD + 2 * p;
      localparam int unsigned B = A + 1;
      localparam int unsigned OUT = OUT_BASE + ODD + p;

      logic a_first;

      assign a_first = node_min[A] <= node_min[B];

      always_ff @(posedge clk_i) begin
        node_min[OUT] <= a_first ? node_min[A] : node_min[B];
      end

      // Three compares in parallel, then a two-level mux
      if (SECOND) begin : g_second
        logic a_second_below_b;
        logic b_second_below_a;

        assign a_second_below_b = node_second[A] <= node_min[B];
        assign b_second_below_a = node_second[B] <= node_min[A];

        always_ff @(posedge clk_i) begin
          if (a_first) begin
            node_second[OUT] <= a_second_below_b ? node_second[A] : node_min[B];
          end else begin
            node_second[OUT] <= b_second_below_a ? node_second[B] : node_min[A];
          end
        end
      end else begin : g_no_second
        assign node_second[OUT] = LARGEST;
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

  assign valid_o  = valid_q[LATENCY];
  assign min_o    = node_min[NODES-1];
  assign second_o = node_second[NODES-1];

  if (LATENCY == 0) begin : g_wire
    logic unused_clock;
    assign unused_clock = clk_i ^ rst_ni;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> min_o <= second_o)
  else $error("chf_min2_tree second value below the minimum");

  if (LATENCY > 0) begin : g_checks
    a_valid_follows :
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> ##LATENCY valid_o)
    else $error("chf_min2_tree lost a valid");

    a_no_extra_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_i |-> ##LATENCY !valid_o)
    else $error("chf_min2_tree produced an extra valid");

    for (genvar i = 0; i < N; i++) begin : g_bound
      logic signed [WIDTH-1:0] value;
      assign value = values_i[i];

      a_min_bound :
      assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> ##LATENCY min_o <= $past(
          value, LATENCY
      ))
      else $error("chf_min2_tree minimum above input %0d", i);
    end
  end
`endif

endmodule
