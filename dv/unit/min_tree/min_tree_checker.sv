// ============================================================================
// min_tree_checker.sv : random operands and model for the min trees
// ============================================================================

module min_tree_checker #(
    parameter int unsigned N      = 8,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned CYCLES = 20000
) (
    input  logic clk_i,
    output int   errors_o,
    output logic done_o
);

  typedef logic signed [WIDTH-1:0] value_t;

  localparam value_t SMALLEST = {1'b1, {(WIDTH - 1) {1'b0}}};
  localparam value_t LARGEST = {1'b0, {(WIDTH - 1) {1'b1}}};

  // Expected latency, counted here rather than taken from the package
  function automatic int unsigned expected_latency();
    int unsigned levels;
    levels = 0;
    while ((1 << levels) < N) levels++;
    return levels;
  endfunction

  localparam int unsigned LATENCY = expected_latency();

  logic   rst_n;
  logic   valid;
  value_t values      [N];
  logic   min_valid;
  value_t min_value;
  logic   pair_valid;
  value_t pair_min;
  value_t pair_second;

  chf_min_tree #(
      .N    (N),
      .WIDTH(WIDTH)
  ) u_min (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .valid_i (valid),
      .values_i(values),
      .valid_o (min_valid),
      .min_o   (min_value)
  );

  chf_min2_tree #(
      .N    (N),
      .WIDTH(WIDTH)
  ) u_min2 (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .valid_i (valid),
      .values_i(values),
      .valid_o (pair_valid),
      .min_o   (pair_min),
      .second_o(pair_second)
  );

  // Reference, one entry per cycle of latency
  bit          history_valid [LATENCY+1];
  value_t      history_min   [LATENCY+1];
  value_t      history_second[LATENCY+1];
  int unsigned results;

  task automatic fail(string message);
    errors_o++;
    if (errors_o <= 10) $display("ERROR: min trees N=%0d at %0t: %s", N, $time, message);
  endtask

  function automatic value_t random_value(int unsigned mode);
    case (mode)
      0: return value_t'($urandom);
      1: begin
        case ($urandom_range(
            5
        ))
          0: return SMALLEST;
          1: return SMALLEST + 1;
          2: return LARGEST;
          3: return LARGEST - 1;
          4: return '0;
          default: return '1;
        endcase
      end
      default: return value_t'($signed($urandom_range(8)) - 4);
    endcase
  endfunction

  task automatic check_outputs();
    bit     want_valid;
    value_t want_min;
    value_t want_second;

    want_valid  = history_valid[LATENCY];
    want_min    = history_min[LATENCY];
    want_second = history_second[LATENCY];
    if (min_valid !== want_valid)
      fail($sformatf("min valid %b expected %b", min_valid, want_valid));
    if (pair_valid !== want_valid)
      fail($sformatf("min2 valid %b expected %b", pair_valid, want_valid));
    if (want_valid) begin
      results++;
      if (min_value !== want_min) fail($sformatf("min %0d expected %0d", min_value, want_min));
      if (pair_min !== want_min) fail($sformatf("min2 min %0d expected %0d", pair_min, want_min));
      if (pair_second !== want_second) begin
        fail($sformatf("min2 second %0d expected %0d", pair_second, want_second));
      end
    end
  endtask

  task automatic clear_history();
    for (int unsigned stage = 0; stage <= LATENCY; stage++) history_valid[stage] = 1'b0;
  endtask

  initial begin
    int unsigned valid_percent;
    int unsigned mode;
    int unsigned first;
    value_t      second;

    errors_o = 0;
    done_o   = 1'b0;
    results  = 0;
    rst_n    = 1'b0;
    valid    = 1'b0;
    for (int unsigned i = 0; i < N; i++) values[i] = '0;
    clear_history();

    if (u_min.LATENCY != LATENCY || u_min2.LATENCY != LATENCY) begin
      fail($sformatf(
           "declared latency %0d and %0d, expected %0d", u_min.LATENCY, u_min2.LATENCY, LATENCY));
    end

    // Random draws start after time zero, once the seed is set
    repeat (3) @(negedge clk_i);
    rst_n         = 1'b1;
    valid_percent = 100;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk_i);

      // Outputs follow the operands of LATENCY cycles ago
      for (int unsigned stage = LATENCY; stage > 0; stage--) begin
        history_valid[stage]  = history_valid[stage-1];
        history_min[stage]    = history_min[stage-1];
        history_second[stage] = history_second[stage-1];
      end
      if (LATENCY > 0) check_outputs();

      // Back-to-back, random and sparse phases
      if (cycle % 400 == 0 && cycle > 0) begin
        case ($urandom_range(
            2
        ))
          0:       valid_percent = 100;
          1:       valid_percent = 50;
          default: valid_percent = 10;
        endcase
      end

      mode  = $urandom_range(3);
      valid = $urandom_range(99) < valid_percent;
      for (int unsigned i = 0; i < N; i++) begin
        values[i] = random_value(mode == 3 ? $urandom_range(2) : mode);
      end

      // Smallest by scan, then the smallest of the others
      first = 0;
      for (int unsigned i = 1; i < N; i++) begin
        if (values[i] < values[first]) first = i;
      end
      second = LARGEST;
      for (int unsigned i = 0; i < N; i++) begin
        if (i != first && values[i] < second) second = values[i];
      end

      history_valid[0]  = valid;
      history_min[0]    = values[first];
      history_second[0] = second;

      if (LATENCY == 0) begin
        #1;
        check_outputs();
      end

      // Reset in mid-stream clears the valid pipeline
      if (cycle % 5000 == 4999) begin
        #2;
        rst_n = 1'b0;
        #1;
        if (min_valid !== 1'b0 && LATENCY > 0) fail("min valid during reset");
        @(negedge clk_i);
        valid = 1'b0;
        clear_history();
        rst_n = 1'b1;
      end
    end

    @(negedge clk_i);
    valid = 1'b0;
    if (results < CYCLES / 10) fail($sformatf("only %0d results checked", results));
    done_o = 1'b1;
  end

endmodule
