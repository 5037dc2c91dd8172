// ============================================================================
// tb_bcache_turn.sv : priority turn cases of the brick cache
// ============================================================================

module tb_bcache_turn;
  import chf_pkg::*;

  bit done;
  int errors;

  bcache_progress #(
      .CFG(CHF_CFG)
  ) u_progress (
      .done_o  (done),
      .errors_o(errors)
  );

  initial begin
    wait (done);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
