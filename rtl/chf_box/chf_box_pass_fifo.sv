// ============================================================================
// chf_box_pass_fifo.sv : pass FIFO, two pushes and one pop
// ============================================================================

module chf_box_pass_fifo
  import chf_pkg::*;
#(
    parameter int unsigned DEPTH = 16
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        first_valid_i,
    input  pass_t                       first_i,
    input  logic                        second_valid_i,
    input  pass_t                       second_i,
    output logic                        out_valid_o,
    output pass_t                       out_o,
    output logic  [$clog2(DEPTH+1)-1:0] count_o
);

  localparam int unsigned POINTER_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  if (DEPTH < 2) begin : g_depth_check
    $error("chf_box_pass_fifo: a group of two passes needs a depth of at least 2");
  end

  // ==========================================================================
  // Pointers and count
  // ==========================================================================

  logic [POINTER_W-1:0] read_ptr_q;
  logic [POINTER_W-1:0] write_ptr_q;
  logic [POINTER_W-1:0] write_next_ptr;
  logic [  COUNT_W-1:0] count_q;
  logic [          1:0] pushes;
  logic                 pop;

  function automatic logic [POINTER_W-1:0] advance(logic [POINTER_W-1:0] pointer, logic [1:0] step);
    logic [POINTER_W:0] sum;
    sum = {1'b0, pointer} + (POINTER_W + 1)'(step);
    if (sum >= (POINTER_W + 1)'(DEPTH)) sum = sum - (POINTER_W + 1)'(DEPTH);
    return sum[POINTER_W-1:0];
  endfunction

  assign pushes         = {1'b0, first_valid_i} + {1'b0, second_valid_i};
  assign pop            = count_q != '0;
  assign write_next_ptr = advance(write_ptr_q, 2'd1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else begin
      read_ptr_q  <= advance(read_ptr_q, {1'b0, pop});
      write_ptr_q <= advance(write_ptr_q, pushes);
      count_q     <= count_q + COUNT_W'(pushes) - COUNT_W'(pop);
    end
  end

  // ==========================================================================
  // Storage
  // ==========================================================================

  // Flops rather than a RAM wrapper: two writes and a fall-through read in one
  // cycle need more ports than the wrappers offer.
  pass_t storage_q[DEPTH];

  always_ff @(posedge clk_i) begin
    if (first_valid_i) storage_q[write_ptr_q] <= first_i;
    if (second_valid_i) storage_q[write_next_ptr] <= second_i;
  end

  assign out_valid_o = pop;
  assign out_o       = storage_q[read_ptr_q];
  assign count_o     = count_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (COUNT_W + 1)'(count_q) + (COUNT_W + 1)'(pushes) <= (COUNT_W + 1)'(DEPTH) + (COUNT_W + 1)'(pop))
  else $error("chf_box_pass_fifo: overflow, count %0d with %0d pushes", count_q, pushes);

  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= COUNT_W'(DEPTH));

  a_second_needs_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(second_valid_i && !first_valid_i))
  else $error("chf_box_pass_fifo: second pass pushed without a first");

  a_count_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 count_q == $past(
      count_q
  ) + COUNT_W'($past(
      pushes
  )) - COUNT_W'($past(
      pop
  )));

  // The write pointer leads the read pointer by the count
  function automatic logic [POINTER_W-1:0] occupied_end();
    logic [COUNT_W:0] sum;
    sum = (COUNT_W + 1)'(read_ptr_q) + (COUNT_W + 1)'(count_q);
    if (sum >= (COUNT_W + 1)'(DEPTH)) sum = sum - (COUNT_W + 1)'(DEPTH);
    return POINTER_W'(sum);
  endfunction

  a_pointers_follow_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) occupied_end() == write_ptr_q);

  if (DEPTH != (1 << POINTER_W)) begin : g_pointer_range
    a_pointers_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        read_ptr_q <= POINTER_W'(DEPTH - 1) && write_ptr_q <= POINTER_W'(DEPTH - 1));
  end
`endif

endmodule
