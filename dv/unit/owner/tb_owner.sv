// ============================================================================
// tb_owner.sv : full-file and other-line way owner cases
// ============================================================================

module tb_owner;
  import chf_pkg::*;

  localparam chf_cfg_t CFG = CHF_CFG;

  bit done;
  int errors;
  bit other_done;
  int other_errors;

  bcache_owner_case #(
      .CFG (CFG),
      .CASE(9)
  ) u_full_owner (
      .done_o  (done),
      .errors_o(errors)
  );

  bcache_owner_case #(
      .CFG (CFG),
      .CASE(10)
  ) u_other_line (
      .done_o  (other_done),
      .errors_o(other_errors)
  );

  initial begin
    wait (done && other_done);
    if (errors + other_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors + other_errors);
    $finish;
  end

endmodule
