// ============================================================================
// chf_netlist_tb.v : reset from unknown state on the chf_top netlist
// ============================================================================

`timescale 1ns / 1ps

module chf_netlist_tb;

  localparam integer CONTROLS = 11;
  localparam integer IDLE_CYCLES = 4;
  localparam integer RESET_CYCLES = 16;
  localparam integer CHECK_CYCLES = 64;

  reg                       clk;
  reg                       rst_n;
  wire [`AXIL_REQ_W-1:0]    axil_req;
  wire [`AXIL_RESP_W-1:0]   axil_resp;
  wire [`AXI_REQ_W-1:0]     axi_req;
  wire [`AXI_RESP_W-1:0]    axi_resp;
  wire                      irq;
  wire [CONTROLS-1:0]       controls;

  integer                   cycle;
  integer                   failures;

  chf_top u_top (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .axil_req_i (axil_req),
      .axil_resp_o(axil_resp),
      .axi_req_o  (axi_req),
      .axi_resp_i (axi_resp),
      .irq_o      (irq)
  );

  chf_netlist_ports u_ports (
      .axil_resp_i(axil_resp),
      .axi_req_i  (axi_req),
      .irq_i      (irq),
      .axil_req_o (axil_req),
      .axi_resp_o (axi_resp),
      .controls_o (controls)
  );

  // 2.5 ns clock
  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  // Every flop starts unknown, reset is applied after a few idle cycles
  initial begin
    failures = 0;
    rst_n = 1'b1;
    repeat (IDLE_CYCLES) @(posedge clk);
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;

    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (^controls === 1'bx) begin
        failures = failures + 1;
        if (failures <= 8) begin
          $display("cycle %0d after reset: control outputs %b", cycle, controls);
        end
      end
    end

    $display("unknown bits at the end: axil_resp %0d, axi_req %0d, irq %0d",
             unknown(axil_resp), unknown(axi_req), unknown(irq));
    if (failures == 0) begin
      $display("PASS: control outputs %b known for %0d cycles after reset", controls,
               CHECK_CYCLES);
    end else begin
      $display("FAIL: control outputs unknown in %0d of %0d cycles after reset", failures,
               CHECK_CYCLES);
    end
    $finish;
  end

  function integer unknown;
    input [4095:0] value;
    integer i;
    begin
      unknown = 0;
      for (i = 0; i < 4096; i = i + 1) begin
        if (value[i] === 1'bx || value[i] === 1'bz) unknown = unknown + 1;
      end
    end
  endfunction

endmodule
