// ============================================================================
// tb_fifo.sv : FIFO testbench over several depths
// ============================================================================

module tb_fifo;

  localparam int unsigned CHECKERS = 5;

  logic clk;
  int   errors[CHECKERS];
  logic done  [CHECKERS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  fifo_checker #(
      .DEPTH(1)
  ) u_depth_1 (
      .clk_i(clk),
      .errors_o(errors[0]),
      .done_o(done[0])
  );
  fifo_checker #(
      .DEPTH(2)
  ) u_depth_2 (
      .clk_i(clk),
      .errors_o(errors[1]),
      .done_o(done[1])
  );
  fifo_checker #(
      .DEPTH(4)
  ) u_depth_4 (
      .clk_i(clk),
      .errors_o(errors[2]),
      .done_o(done[2])
  );
  fifo_checker #(
      .DEPTH(5)
  ) u_depth_5 (
      .clk_i(clk),
      .errors_o(errors[3]),
      .done_o(done[3])
  );
  fifo_checker #(
      .DEPTH(16)
  ) u_depth_16 (
      .clk_i(clk),
      .errors_o(errors[4]),
      .done_o(done[4])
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
