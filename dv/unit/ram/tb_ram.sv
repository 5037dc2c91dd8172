// ============================================================================
// tb_ram.sv : RAM wrapper testbench, flop and macro mappings
// ============================================================================

module tb_ram;

  localparam int unsigned CHECKERS = 18;

  // Macro kinds as numbered in the wrappers
  localparam int unsigned SP_128X64 = 0;
  localparam int unsigned SP_64X256 = 1;
  localparam int unsigned SP_256X256 = 2;
  localparam int unsigned RF_128X64 = 0;
  localparam int unsigned RF_64X64 = 1;

  logic clk;
  int   errors[CHECKERS];
  logic done  [CHECKERS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Single port, flops
  ram_sp_checker #(
      .DEPTH(16),
      .WIDTH(8)
  ) u_sp_16x8 (
      .clk_i(clk),
      .errors_o(errors[0]),
      .done_o(done[0])
  );
  ram_sp_checker #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_sp_64x64 (
      .clk_i(clk),
      .errors_o(errors[1]),
      .done_o(done[1])
  );
  ram_sp_checker #(
      .DEPTH(48),
      .WIDTH(20)
  ) u_sp_48x20 (
      .clk_i(clk),
      .errors_o(errors[2]),
      .done_o(done[2])
  );

  // Single port, macros
  ram_sp_checker #(
      .DEPTH(128),
      .WIDTH(64),
      .EXPECT_FLOPS(0),
      .EXPECT_KIND(SP_128X64)
  ) u_sp_128x64 (
      .clk_i(clk),
      .errors_o(errors[3]),
      .done_o(done[3])
  );
  ram_sp_checker #(
      .DEPTH(256),
      .WIDTH(64),
      .EXPECT_FLOPS(0),
      .EXPECT_KIND(SP_128X64)
  ) u_sp_256x64 (
      .clk_i(clk),
      .errors_o(errors[4]),
      .done_o(done[4])
  );
  ram_sp_checker #(
      .DEPTH(64),
      .WIDTH(256),
      .EXPECT_FLOPS(0),
      .EXPECT_KIND(SP_64X256)
  ) u_sp_64x256 (
      .clk_i(clk),
      .errors_o(errors[5]),
      .done_o(done[5])
  );
  ram_sp_checker #(
      .DEPTH(200),
      .WIDTH(130),
      .EXPECT_FLOPS(0),
      .EXPECT_KIND(SP_128X64)
  ) u_sp_200x130 (
      .clk_i(clk),
      .errors_o(errors[6]),
      .done_o(done[6])
  );
  ram_sp_checker #(
      .DEPTH(512),
      .WIDTH(256),
      .EXPECT_FLOPS(0),
      .EXPECT_KIND(SP_256X256)
  ) u_sp_512x256 (
      .clk_i(clk),
      .errors_o(errors[7]),
      .done_o(done[7])
  );

  // Single port, macros for 256 rows and four rows of flops
  ram_sp_checker #(
      .DEPTH(260),
      .WIDTH(256),
      .EXPECT_FLOPS(0),
      .EXPECT_KIND(SP_256X256),
      .EXPECT_SPARE(4)
  ) u_sp_260x256 (
      .clk_i(clk),
      .errors_o(errors[14]),
      .done_o(done[14])
  );
  ram_sp_checker #(
      .DEPTH(68),
      .WIDTH(200),
      .EXPECT_FLOPS(0),
      .EXPECT_KIND(SP_64X256),
      .EXPECT_SPARE(4)
  ) u_sp_68x200 (
      .clk_i(clk),
      .errors_o(errors[15]),
      .done_o(done[15])
  );

  // One read one write, flops
  ram_1r1w_checker #(
      .DEPTH(32),
      .WIDTH(16)
  ) u_rf_32x16 (
      .clk_i(clk),
      .errors_o(errors[8]),
      .done_o(done[8])
  );
  ram_1r1w_checker #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_rf_64x64 (
      .clk_i(clk),
      .errors_o(errors[9]),
      .done_o(done[9])
  );

  // One read one write, macros
  ram_1r1w_checker #(
      .DEPTH(128),
      .WIDTH(64),
      .EXPECT_FLOPS(0),
      .EXPECT_KIND(RF_128X64)
  ) u_rf_128x64 (
      .clk_i(clk),
      .errors_o(errors[10]),
      .done_o(done[10])
  );
  ram_1r1w_checker #(
      .DEPTH(40),
      .WIDTH(128),
      .EXPECT_FLOPS(0),
      .EXPECT_KIND(RF_64X64)
  ) u_rf_40x128 (
      .clk_i(clk),
      .errors_o(errors[11]),
      .done_o(done[11])
  );
  ram_1r1w_checker #(
      .DEPTH(96),
      .WIDTH(64),
      .EXPECT_FLOPS(0),
      .EXPECT_KIND(RF_128X64)
  ) u_rf_96x64 (
      .clk_i(clk),
      .errors_o(errors[12]),
      .done_o(done[12])
  );
  ram_1r1w_checker #(
      .DEPTH(300),
      .WIDTH(70),
      .EXPECT_FLOPS(0),
      .EXPECT_KIND(RF_128X64)
  ) u_rf_300x70 (
      .clk_i(clk),
      .errors_o(errors[13]),
      .done_o(done[13])
  );

  // One read one write, macros for the power-of-two rows and flops above
  ram_1r1w_checker #(
      .DEPTH(260),
      .WIDTH(252),
      .EXPECT_FLOPS(0),
      .EXPECT_KIND(RF_128X64),
      .EXPECT_SPARE(4)
  ) u_rf_260x252 (
      .clk_i(clk),
      .errors_o(errors[16]),
      .done_o(done[16])
  );
  ram_1r1w_checker #(
      .DEPTH(68),
      .WIDTH(105),
      .EXPECT_FLOPS(0),
      .EXPECT_KIND(RF_64X64),
      .EXPECT_SPARE(4)
  ) u_rf_68x105 (
      .clk_i(clk),
      .errors_o(errors[17]),
      .done_o(done[17])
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
