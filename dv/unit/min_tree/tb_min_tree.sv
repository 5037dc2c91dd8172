// ============================================================================
// tb_min_tree.sv : min and min2 tree testbench over several sizes
// ============================================================================

module tb_min_tree;

  localparam int unsigned CHECKERS = 8;

  logic clk;
  int   errors[CHECKERS];
  logic done  [CHECKERS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  min_tree_checker #(
      .N(1)
  ) u_n1 (
      .clk_i(clk),
      .errors_o(errors[0]),
      .done_o(done[0])
  );
  min_tree_checker #(
      .N(2)
  ) u_n2 (
      .clk_i(clk),
      .errors_o(errors[1]),
      .done_o(done[1])
  );
  min_tree_checker #(
      .N(3)
  ) u_n3 (
      .clk_i(clk),
      .errors_o(errors[2]),
      .done_o(done[2])
  );
  min_tree_checker #(
      .N(5)
  ) u_n5 (
      .clk_i(clk),
      .errors_o(errors[3]),
      .done_o(done[3])
  );
  min_tree_checker #(
      .N(8)
  ) u_n8 (
      .clk_i(clk),
      .errors_o(errors[4]),
      .done_o(done[4])
  );
  min_tree_checker #(
      .N(7),
      .WIDTH(8)
  ) u_n7_w8 (
      .clk_i(clk),
      .errors_o(errors[5]),
      .done_o(done[5])
  );
  min_tree_checker #(
      .N(9),
      .WIDTH(16)
  ) u_n9_w16 (
      .clk_i(clk),
      .errors_o(errors[6]),
      .done_o(done[6])
  );
  min_tree_checker #(
      .N(5),
      .WIDTH(4)
  ) u_n5_w4 (
      .clk_i(clk),
      .errors_o(errors[7]),
      .done_o(done[7])
  );

  // Verdict
  initial begin
    int unsigned total;
    int          seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // The checkers clear their done flags at time zero
    #1;
    for (int unsigned i = 0; i < CHECKERS; i++) begin
      wait (done[i] === 1'b1);
    end

    total = 0;
    for (int unsigned i = 0; i < CHECKERS; i++) total += errors[i];
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", total);
    end
    $finish;
  end

endmodule
