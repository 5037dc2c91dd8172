// ============================================================================
// chf_fifo.sv : synchronous FIFO with valid/ready ports
// ============================================================================

module chf_fifo #(
    parameter type         T     = logic [7:0],
    parameter int unsigned DEPTH = 4
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       in_valid_i,
    output logic                       in_ready_o,
    input  T                           in_data_i,
    output logic                       out_valid_o,
    input  logic                       out_ready_i,
    output T                           out_data_o,
    output logic [$clog2(DEPTH+1)-1:0] count_o
);

  localparam int unsigned POINTER_WIDTH = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam logic [POINTER_WIDTH-1:0] LAST = POINTER_WIDTH'(DEPTH - 1);

  T                         storage     [DEPTH];
  logic [POINTER_WIDTH-1:0] read_ptr_q;
  logic [POINTER_WIDTH-1:0] write_ptr_q;
  logic [  COUNT_WIDTH-1:0] count_q;
  logic                     push;
  logic                     pop;

  if (DEPTH < 1) begin : g_depth_check
    $error("chf_fifo needs a depth of at least 1");
  end

  // Handshakes
  assign in_ready_o  = count_q != COUNT_WIDTH'(DEPTH);
  assign out_valid_o = count_q != '0;
  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;
  assign out_data_o  = storage[read_ptr_q];
  assign count_o     = count_q;

  // Pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == LAST) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == LAST) ? '0 : read_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      storage[write_ptr_q] <= in_data_i;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  if ((1 << COUNT_WIDTH) - 1 > DEPTH) begin : g_count_range
    a_count_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= COUNT_WIDTH'(DEPTH))
    else $error("chf_fifo count %0d above depth", count_q);
  end

  a_no_push_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(push && count_q == COUNT_WIDTH'(DEPTH)))
  else $error("chf_fifo push while full");

  a_no_pop_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pop && count_q == '0))
  else $error("chf_fifo pop while empty");

  a_count_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 count_q == $past(
      count_q
  ) + COUNT_WIDTH'($past(
      push
  )) - COUNT_WIDTH'($past(
      pop
  )))
  else $error("chf_fifo count does not follow push and pop");

  a_output_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ))
  else $error("chf_fifo output changed while stalled");
`endif

endmodule
