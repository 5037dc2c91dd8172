// ============================================================================
// delay_checker.sv : random traffic and model for chf_delay
// ============================================================================

module delay_checker #(
    parameter int unsigned LATENCY   = 1,
    parameter bit          ON_RAM    = 1'b0,
    parameter int unsigned PAYLOAD_W = 1,
    parameter int unsigned CYCLES    = 20000
) (
    input  logic clk_i,
    output int   errors_o,
    output logic done_o
);

  typedef struct packed {
    logic [PAYLOAD_W-1:0] payload;
    logic [7:0]           slot;
    logic [2:0]           lane;
    logic                 last;
  } side_t;

  logic  rst_n;
  logic  valid_in;
  side_t data_in;
  logic  valid_out;
  side_t data_out;

  chf_delay #(
      .T      (side_t),
      .LATENCY(LATENCY),
      .ON_RAM (ON_RAM)
  ) u_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .valid_i(valid_in),
      .data_i (data_in),
      .valid_o(valid_out),
      .data_o (data_out)
  );

  // Reference, one entry per cycle of latency
  bit          history_valid[LATENCY+1];
  side_t       history_data [LATENCY+1];
  int unsigned results;

  task automatic fail(string message);
    errors_o++;
    if (errors_o <= 10)
      $display(
          "ERROR: chf_delay latency %0d (RAM %0d) at %0t: %s", LATENCY, ON_RAM, $time, message
      );
  endtask

  task automatic check_outputs();
    if (valid_out !== history_valid[LATENCY]) begin
      fail($sformatf("valid %b expected %b", valid_out, history_valid[LATENCY]));
    end
    if (history_valid[LATENCY]) begin
      results++;
      if (data_out !== history_data[LATENCY]) begin
        fail($sformatf("data %h expected %h", data_out, history_data[LATENCY]));
      end
    end
  endtask

  task automatic clear_history();
    for (int unsigned stage = 0; stage <= LATENCY; stage++) history_valid[stage] = 1'b0;
  endtask

  initial begin
    int unsigned valid_percent;

    errors_o = 0;
    done_o   = 1'b0;
    results  = 0;
    rst_n    = 1'b0;
    valid_in = 1'b0;
    data_in  = '0;
    clear_history();

    // Random draws start after time zero, once the seed is set
    repeat (3) @(negedge clk_i);
    rst_n         = 1'b1;
    valid_percent = 50;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk_i);

      // Outputs follow the inputs of LATENCY cycles ago
      for (int unsigned stage = LATENCY; stage > 0; stage--) begin
        history_valid[stage] = history_valid[stage-1];
        history_data[stage]  = history_data[stage-1];
      end
      if (LATENCY > 0) check_outputs();

      if (cycle % 400 == 0) valid_percent = $urandom_range(100);
      valid_in = $urandom_range(99) < valid_percent;
      for (int unsigned bit_index = 0; bit_index < $bits(side_t); bit_index += 32) begin
        data_in = {data_in, 32'($urandom)};
      end
      history_valid[0] = valid_in;
      history_data[0]  = data_in;

      if (LATENCY == 0) begin
        #1;
        check_outputs();
      end

      // Reset in mid-stream clears every valid
      if (cycle % 3000 == 2999) begin
        #2;
        rst_n = 1'b0;
        #1;
        if (LATENCY > 0 && valid_out !== 1'b0) fail("valid during reset");
        repeat ($urandom_range(3, 1)) @(negedge clk_i);
        valid_in = 1'b0;
        clear_history();
        rst_n = 1'b1;
      end
    end

    @(negedge clk_i);
    valid_in = 1'b0;
    if (results < CYCLES / 10) fail($sformatf("only %0d results checked", results));
    done_o = 1'b1;
  end

endmodule
