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
  bit error_done;
  int error_errors;
  bit finish_done;
  int finish_errors;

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

  bcache_owner_case #(
      .CFG (CFG),
      .CASE(11)
  ) u_error_owner (
      .done_o  (error_done),
      .errors_o(error_errors)
  );

  bcache_owner_case #(
      .CFG (CFG),
      .CASE(12)
  ) u_finish_owner (
      .done_o  (finish_done),
      .errors_o(finish_errors)
  );

  int total;

  initial begin
    wait (done && other_done && error_done && finish_done);
    total = errors + other_errors + error_errors + finish_errors;
    if (total == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", total);
    $finish;
  end

endmodule
