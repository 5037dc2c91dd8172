// ============================================================================
// tb_owner.sv : full-file way owner case on its own
// ============================================================================

module tb_owner;
  import chf_pkg::*;

  localparam chf_cfg_t CFG = CHF_CFG;

  bit done;
  int errors;

  bcache_owner_case #(
      .CFG (CFG),
      .CASE(9)
  ) u_full_owner (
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
