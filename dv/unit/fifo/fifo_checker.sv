// ============================================================================
// fifo_checker.sv : random traffic and model for chf_fifo
// ============================================================================

module fifo_checker #(
    parameter int unsigned DEPTH  = 4,
    parameter int unsigned CYCLES = 20000
) (
    input  logic clk_i,
    output int   errors_o,
    output logic done_o
);

  typedef struct packed {
    logic [11:0] tag;
    logic [3:0]  kind;
  } entry_t;

  localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1);

  logic                     rst_n;
  logic                     in_valid;
  logic                     in_ready;
  entry_t                   in_data;
  logic                     out_valid;
  logic                     out_ready;
  entry_t                   out_data;
  logic   [COUNT_WIDTH-1:0] count;

  chf_fifo #(
      .T    (entry_t),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .count_o    (count)
  );

  // Reference
  entry_t      model       [$];
  int unsigned pushes;
  int unsigned pops;
  int unsigned full_cycles;
  int unsigned both_cycles;

  task automatic fail(string message);
    errors_o++;
    if (errors_o <= 10) $display("ERROR: chf_fifo depth %0d at %0t: %s", DEPTH, $time, message);
  endtask

  task automatic check_outputs();
    if (out_valid !== (model.size() > 0)) fail($sformatf("out_valid %b", out_valid));
    if (in_ready !== (model.size() < DEPTH)) fail($sformatf("in_ready %b", in_ready));
    if (count !== COUNT_WIDTH'(model.size()))
      fail($sformatf("count %0d, model %0d", count, model.size()));
    if (out_valid && model.size() > 0 && out_data !== model[0]) begin
      fail($sformatf("out_data %h expected %h", out_data, model[0]));
    end
  endtask

  initial begin
    int unsigned push_percent;
    int unsigned pop_percent;
    bit          push;
    bit          pop;

    errors_o    = 0;
    done_o      = 1'b0;
    pushes      = 0;
    pops        = 0;
    full_cycles = 0;
    both_cycles = 0;
    rst_n       = 1'b0;
    in_valid    = 1'b0;
    out_ready   = 1'b0;
    in_data     = '0;

    // Random draws start after time zero, once the seed is set
    repeat (3) @(negedge clk_i);
    rst_n        = 1'b1;
    push_percent = 50;
    pop_percent  = 50;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk_i);
      check_outputs();
      if (model.size() == DEPTH) full_cycles++;

      // Traffic phases that fill, drain and stream
      if (cycle % 500 == 0) begin
        case ($urandom_range(
            3
        ))
          0: begin
            push_percent = 90;
            pop_percent  = 20;
          end
          1: begin
            push_percent = 20;
            pop_percent  = 90;
          end
          2: begin
            push_percent = 100;
            pop_percent  = 100;
          end
          default: begin
            push_percent = $urandom_range(100);
            pop_percent  = $urandom_range(100);
          end
        endcase
      end

      in_valid = $urandom_range(99) < push_percent;
      in_data = entry_t'($urandom);
      out_ready = $urandom_range(99) < pop_percent;

      // Model of the coming edge
      push = in_valid && in_ready;
      pop = out_valid && out_ready;
      if (push && pop) both_cycles++;
      if (pop) begin
        void'(model.pop_front());
        pops++;
      end
      if (push) begin
        model.push_back(in_data);
        pushes++;
      end

      // Reset in mid-traffic, asserted between edges
      if (cycle % 3000 == 2999) begin
        #2;
        rst_n = 1'b0;
        model.delete();
        #1;
        check_outputs();
        repeat ($urandom_range(
            3, 1
        )) begin
          @(negedge clk_i);
          in_valid  = 1'($urandom_range(1));
          in_data   = entry_t'($urandom);
          out_ready = 1'($urandom_range(1));
          check_outputs();
        end
        @(negedge clk_i);
        rst_n    = 1'b1;
        in_valid = 1'b0;
      end
    end

    @(negedge clk_i);
    in_valid  = 1'b0;
    out_ready = 1'b0;
    if (full_cycles == 0) fail("never full");
    if (DEPTH > 1 && both_cycles == 0) fail("never pushed and popped in one cycle");
    if (pops < CYCLES / 10) fail($sformatf("only %0d pops", pops));
    done_o = 1'b1;
  end

endmodule
