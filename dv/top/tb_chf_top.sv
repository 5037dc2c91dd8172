// ============================================================================
// tb_chf_top.sv : top-level testbench harness for chf_top
// ============================================================================

module tb_chf_top;
  import chf_pkg::*;
  import chf_tb_pkg::*;

  // ==========================================================================
  // Clock, interfaces and unit
  // ==========================================================================

  logic clk;

  chf_tb_if tb_if (.clk_i(clk));

  chf_axi_if axi_if (
      .clk_i (clk),
      .rst_ni(tb_if.rst_n)
  );

  chf_axil_if axil_if (
      .clk_i (clk),
      .rst_ni(tb_if.rst_n)
  );

  chf_top u_dut (
      .clk_i      (clk),
      .rst_ni     (tb_if.rst_n),
      .axil_req_i (axil_if.req),
      .axil_resp_o(axil_if.resp),
      .axi_req_o  (axi_if.req),
      .axi_resp_i (axi_if.resp),
      .irq_o      (tb_if.irq)
  );

  logic reset_armed;

  chf_axi_checker u_axi_checker (
      .clk_i  (clk),
      .rst_ni (tb_if.rst_n),
      .armed_i(reset_armed),
      .req_i  (axi_if.req),
      .resp_i (axi_if.resp)
  );

  chf_axil_checker u_axil_checker (
      .clk_i (clk),
      .rst_ni(tb_if.rst_n),
      .req_i (axil_if.req),
      .resp_i(axil_if.resp)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    reset_armed = 1'b0;
    repeat (3) @(posedge clk);
    reset_armed = 1'b1;
  end

  initial begin
    tb_if.cycle = 0;
    forever begin
      @(posedge clk);
      tb_if.cycle = tb_if.cycle + 1;
      now_cycle   = tb_if.cycle;
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  int cover_kind;
  int cover_a;
  int cover_b;

  covergroup cg_ray;
    cp_status: coverpoint cover_a {bins status[] = {[0 : 6]};}
    cp_count: coverpoint cover_b {bins count[] = {[0 : 8]}; bins over = {9};}
    cp_ended: coverpoint cover_a {bins lit = {0}; bins shadow = {1}; bins step_limit = {2};}
    cp_listed: coverpoint cover_b {bins count[] = {[1 : 8]};}
    x_ended_listed: cross cp_ended, cp_listed;
  endgroup

  covergroup cg_step;
    cp_selected: coverpoint cover_a {bins selected[] = {[0 : 8]};}
    cp_passes: coverpoint cover_a {bins one = {[0 : 4]}; bins two = {[5 : 8]};}
  endgroup

  covergroup cg_job;
    cp_code: coverpoint cover_a {bins code[] = {[0 : 4]};}
  endgroup

  covergroup cg_epochs;
    cp_live: coverpoint cover_a {bins live[] = {[1 : 4]}; bins pending = {[5 : 8]};}
  endgroup

  covergroup cg_abort;
    cp_timing: coverpoint cover_a {
      bins unfetched = {ABORT_AT_UNFETCHED};
      bins running = {ABORT_AT_RUNNING};
      bins draining = {ABORT_AT_DRAINING};
      bins completed = {ABORT_AT_COMPLETED};
    }
  endgroup

  covergroup cg_error;
    cp_bit: coverpoint cover_a {bins error[] = {[0 : 9]};}
  endgroup

  covergroup cg_backpressure;
    cp_mode: coverpoint cover_a {bins mode[] = {[BP_READY : BP_LATENCY]};}
  endgroup

  covergroup cg_numeric;
    cp_case: coverpoint cover_a {
      bins grazing = {NUMERIC_GRAZING};
      bins wide = {NUMERIC_WIDE};
      bins inside_start = {NUMERIC_INSIDE};
      bins blend = {NUMERIC_BLEND};
      bins outside = {NUMERIC_OUTSIDE};
      bins absent = {NUMERIC_ABSENT};
    }
  endgroup

  cg_ray          u_cg_ray = new();
  cg_step         u_cg_step = new();
  cg_job          u_cg_job = new();
  cg_epochs       u_cg_epochs = new();
  cg_abort        u_cg_abort = new();
  cg_error        u_cg_error = new();
  cg_backpressure u_cg_backpressure = new();
  cg_numeric      u_cg_numeric = new();

  initial begin
    forever begin
      @(negedge clk);
      while (cover_queue.size() > 0) begin
        cover_sample_t sample;
        sample     = cover_queue.pop_front();
        cover_kind = sample.kind;
        cover_a    = sample.a;
        cover_b    = sample.b;
        case (sample.kind)
          COVER_RAY:       u_cg_ray.sample();
          COVER_STEP:      u_cg_step.sample();
          COVER_JOB:       u_cg_job.sample();
          COVER_EPOCHS:    u_cg_epochs.sample();
          COVER_ABORT:     u_cg_abort.sample();
          COVER_ERROR:     u_cg_error.sample();
          COVER_BACKPRESS: u_cg_backpressure.sample();
          COVER_NUMERIC:   u_cg_numeric.sample();
          default:         ;
        endcase
      end
    end
  end

  // ==========================================================================
  // Test
  // ==========================================================================

  task automatic conclude();
    if (error_count == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", error_count);
    end
  endtask

  // Watchdog and error limit
  initial begin
    forever begin
      @(posedge clk);
      if (tb_if.cycle > cycle_budget) begin
        tb_error($sformatf("watchdog: test did not finish within %0d cycles", cycle_budget));
        conclude();
      end
      if (error_count >= error_limit) begin
        tb_info($sformatf("stopping after %0d errors", error_count));
        conclude();
      end
    end
  end

  chf_env env;

  initial begin
    string   test_name;
    int      seed;
    longint  budget;
    chf_test test;

    // Reset starts high and falls before the first edge, so that flops with an
    // asynchronous reset see an edge whatever their random initial state
    tb_if.rst_n = 1'b1;
    #1;
    tb_if.rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "single_job";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    void'($value$plusargs("error_limit=%d", error_limit));

    env  = new(tb_if, axi_if, axil_if, 64'(seed));
    test = create_test(test_name);
    if (test == null) begin
      tb_error($sformatf("unknown test %s", test_name));
      conclude();
    end
    test.env        = env;
    env.model.trace = $test$plusargs("trace");
    cycle_budget    = test.budget;
    if ($value$plusargs("budget=%d", budget)) cycle_budget = budget;
    tb_info($sformatf("test %s seed %0d budget %0d cycles", test_name, seed, cycle_budget));

    env.start();
    env.reset_dut();
    test.run();
    env.finish();
    tb_metric("turns", real'(chf_turn_log::turns));
    conclude();
  end

endmodule
