// ============================================================================
// tb_delay.sv : delay line and reset synchronizer testbench
// ============================================================================

module tb_delay;

  localparam int unsigned CHECKERS = 8;
  localparam int unsigned SYNC = CHECKERS - 1;

  logic clk;
  int   errors[CHECKERS];
  logic done  [CHECKERS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  delay_checker #(
      .LATENCY(0)
  ) u_latency_0 (
      .clk_i(clk),
      .errors_o(errors[0]),
      .done_o(done[0])
  );
  delay_checker #(
      .LATENCY(1)
  ) u_latency_1 (
      .clk_i(clk),
      .errors_o(errors[1]),
      .done_o(done[1])
  );
  delay_checker #(
      .LATENCY(3)
  ) u_latency_3 (
      .clk_i(clk),
      .errors_o(errors[2]),
      .done_o(done[2])
  );
  delay_checker #(
      .LATENCY(12)
  ) u_latency_12 (
      .clk_i(clk),
      .errors_o(errors[3]),
      .done_o(done[3])
  );

  // On a RAM: the shortest lag, a flop-array RAM and a macro RAM
  delay_checker #(
      .LATENCY(3),
      .ON_RAM (1'b1)
  ) u_ram_3 (
      .clk_i(clk),
      .errors_o(errors[4]),
      .done_o(done[4])
  );
  delay_checker #(
      .LATENCY(12),
      .ON_RAM (1'b1)
  ) u_ram_12 (
      .clk_i(clk),
      .errors_o(errors[5]),
      .done_o(done[5])
  );
  delay_checker #(
      .LATENCY  (29),
      .ON_RAM   (1'b1),
      .PAYLOAD_W(152)
  ) u_ram_29 (
      .clk_i(clk),
      .errors_o(errors[6]),
      .done_o(done[6])
  );

  // ==========================================================================
  // Reset synchronizer
  // ==========================================================================

  logic reset_in_n;
  logic reset_out_n;

  chf_reset_sync u_reset_sync (
      .clk_i (clk),
      .rst_ni(reset_in_n),
      .rst_no(reset_out_n)
  );

  // Assertion is immediate, release takes exactly two rising edges
  initial begin
    errors[SYNC] = 0;
    done[SYNC]   = 1'b0;
    reset_in_n   = 1'b0;
    repeat (2) @(negedge clk);

    for (int unsigned trial = 0; trial < 50; trial++) begin
      if (reset_out_n !== 1'b0) begin
        $display("ERROR: chf_reset_sync output high in reset");
        errors[SYNC]++;
      end

      // Release at a random point of the cycle, never on the rising edge
      repeat (($urandom_range(1) != 0) ? $urandom_range(4, 1) : $urandom_range(9, 6)) #1;
      reset_in_n = 1'b1;
      @(posedge clk);
      #1;
      if (reset_out_n !== 1'b0) begin
        $display("ERROR: chf_reset_sync released after one edge");
        errors[SYNC]++;
      end
      @(posedge clk);
      #1;
      if (reset_out_n !== 1'b1) begin
        $display("ERROR: chf_reset_sync not released after two edges");
        errors[SYNC]++;
      end

      // Assert between edges
      repeat ($urandom_range(6, 1)) @(negedge clk);
      repeat ($urandom_range(4, 1)) #1;
      reset_in_n = 1'b0;
      #1;
      if (reset_out_n !== 1'b0) begin
        $display("ERROR: chf_reset_sync did not follow the reset at once");
        errors[SYNC]++;
      end
      @(negedge clk);
    end
    done[SYNC] = 1'b1;
  end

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
