// ============================================================================
// tb_trilin.sv : chf_trilin testbench with exact interpolation model
// ============================================================================

module tb_trilin;
  import chf_pkg::*;

  localparam chf_cfg_t CFG = CHF_CFG;
  localparam int unsigned PASSES = 100000;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic         clk;
  logic         rst_n;
  logic         sample_valid;
  sample_pass_t sample;
  logic         dist_valid;
  dist_pass_t   result_pass;

  chf_trilin #(
      .CFG(CFG)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .sample_valid_i(sample_valid),
      .sample_i      (sample),
      .dist_valid_o  (dist_valid),
      .dist_o        (result_pass)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // Reference model
  // ==========================================================================

  typedef struct {
    dist_pass_t  pass;
    int unsigned cycle;
  } expect_t;

  int unsigned sample_lanes;
  int unsigned extreme_lanes;
  longint      lowest;
  longint      highest;

  // Cell c with base parity p: brick positions C + a, C + b, C + c
  function automatic longint ref_distance(sample_lane_t lane, int cell_x, int cell_y, int cell_z);
    longint s    [2] [2] [2];
    longint x    [2] [2];
    longint y    [2];
    longint v;
    longint wx;
    longint wy;
    longint wz;
    int     bank;

    for (int a = 0; a < 2; a++) begin
      for (int b = 0; b < 2; b++) begin
        for (int c = 0; c < 2; c++) begin
          bank = ((cell_x + a) & 1) + 2 * ((cell_y + b) & 1) + 4 * ((cell_z + c) & 1);
          s[a][b][c] = longint'($signed(lane.sample[bank]));
        end
      end
    end
    wx = longint'(lane.weight_x);
    wy = longint'(lane.weight_y);
    wz = longint'(lane.weight_z);
    for (int b = 0; b < 2; b++) begin
      for (int c = 0; c < 2; c++) x[b][c] = s[0][b][c] * (256 - wx) + s[1][b][c] * wx;
    end
    for (int c = 0; c < 2; c++) y[c] = x[0][c] * (256 - wy) + x[1][c] * wy;
    v = (y[0] * (256 - wz) + y[1] * wz) >>> 8;
    return (v * longint'(lane.dist_scale)) >>> 12;
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  function automatic logic [7:0] random_weight();
    case ($urandom_range(
        0, 5
    ))
      0: return 8'd0;
      1: return 8'd255;
      default: return 8'($urandom());
    endcase
  endfunction

  task automatic random_pass(output sample_pass_t result, output dist_pass_t want);
    logic   [1023:0] bits;
    int              corner   [3];
    longint          distance;

    for (int w = 0; w < 32; w++) bits[32*w+:32] = $urandom();
    result = sample_pass_t'(bits[$bits(sample_pass_t)-1:0]);
    want.side = result.side;
    want.floor = result.floor;
    want.park = result.park;

    for (int j = 0; j < LANES; j++) begin
      sample_lane_t lane;
      lane = result.lane[j];
      lane.valid = $urandom_range(0, 4) != 0;
      case ($urandom_range(
          0, 9
      ))
        0, 1:    lane.outcome = LANE_VALUE;
        2:       lane.outcome = LANE_PENDING;
        3:       lane.outcome = LANE_ERROR;
        default: lane.outcome = LANE_SAMPLE;
      endcase

      case ($urandom_range(
          0, 7
      ))
        0: for (int b = 0; b < 8; b++) lane.sample[b] = 8'h80;
        1: for (int b = 0; b < 8; b++) lane.sample[b] = 8'h7f;
        2: for (int b = 0; b < 8; b++) lane.sample[b] = ($urandom_range(0, 1) == 1) ? 8'h80 : 8'h7f;
        default: ;
      endcase
      lane.weight_x = random_weight();
      lane.weight_y = random_weight();
      lane.weight_z = random_weight();
      case ($urandom_range(
          0, 5
      ))
        0: lane.dist_scale = 16'hffff;
        1: lane.dist_scale = 16'h0000;
        2: lane.dist_scale = 16'h1000;
        default: ;
      endcase

      for (int a = 0; a < 3; a++) corner[a] = $urandom_range(0, 6);
      lane.parity = {corner[2][0], corner[1][0], corner[0][0]};
      result.lane[j] = lane;

      want.lane[j].valid = lane.valid;
      want.lane[j].cand = lane.cand;
      if (lane.outcome == LANE_SAMPLE) begin
        distance = ref_distance(lane, corner[0], corner[1], corner[2]);
        want.lane[j].outcome = LANE_VALUE;
        want.lane[j].value = fix_t'(distance);
        if (lane.valid) begin
          sample_lanes++;
          if (distance < lowest) lowest = distance;
          if (distance > highest) highest = distance;
          if (lane.dist_scale == 16'hffff && (lane.sample[0] == 8'h80 || lane.sample[0] == 8'h7f))
            extreme_lanes++;
        end
      end else begin
        want.lane[j].outcome = lane.outcome;
        want.lane[j].value   = lane.value;
      end
    end
  endtask

  // ==========================================================================
  // Checker
  // ==========================================================================

  int unsigned errors;

  task automatic report(string what);
    errors++;
    if (errors <= 20) $display("ERROR %0t: %s", $time, what);
  endtask

  task automatic check_pass(dist_pass_t got, dist_pass_t want);
    if (got.side != want.side || got.floor != want.floor || got.park != want.park) begin
      report("side, floor or park differs");
    end
    for (int j = 0; j < LANES; j++) begin
      if (got.lane[j].valid != want.lane[j].valid) begin
        report($sformatf("lane %0d: valid %b, want %b", j, got.lane[j].valid, want.lane[j].valid));
      end else if (want.lane[j].valid && got.lane[j] != want.lane[j]) begin
        report($sformatf(
               "lane %0d: cand %0d outcome %0d value %h, want cand %0d outcome %0d value %h",
               j,
               got.lane[j].cand,
               got.lane[j].outcome,
               got.lane[j].value,
               want.lane[j].cand,
               want.lane[j].outcome,
               want.lane[j].value
               ));
      end
    end
  endtask

  expect_t     expected[$];
  int unsigned sent;
  int unsigned cycles;
  int          latency;
  int unsigned rate;

  initial begin
    int           seed;
    sample_pass_t stimulus;
    dist_pass_t   want;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    errors = 0;
    sent = 0;
    cycles = 0;
    latency = -1;
    rate = 100;
    sample_lanes = 0;
    extreme_lanes = 0;
    lowest = 0;
    highest = 0;

    sample_valid = 1'b0;
    sample = '0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    while (sent < PASSES || expected.size() != 0) begin
      @(negedge clk);
      cycles++;

      if (dist_valid) begin
        if (expected.size() == 0) begin
          report("pass with none expected");
        end else begin
          check_pass(result_pass, expected[0].pass);
          if (latency < 0) latency = int'(cycles - expected[0].cycle);
          else if (int'(cycles - expected[0].cycle) != latency) report("latency changed");
          void'(expected.pop_front());
        end
      end

      // Mid-run reset
      if (sent == PASSES / 2) begin
        sample_valid = 1'b0;
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        expected.delete();
        sent++;
        continue;
      end

      if (cycles % 300 == 0) rate = ($urandom_range(0, 1) == 1) ? 100 : $urandom_range(5, 95);

      sample_valid = 1'b0;
      if (sent < PASSES && $urandom_range(1, 100) <= rate) begin
        random_pass(stimulus, want);
        sample_valid = 1'b1;
        sample = stimulus;
        expected.push_back('{pass: want, cycle: cycles});
        sent++;
      end
    end

    repeat (20) @(negedge clk);
    if (dist_valid) report("pass after the last expected one");

    $display("tb_trilin: %0d passes in %0d cycles, latency %0d", sent, cycles, latency);
    $display("tb_trilin: %0d sampled lanes, %0d at extreme scale, distance %0d to %0d",
             sample_lanes, extreme_lanes, lowest, highest);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "tb_trilin failed");
    end
  end

endmodule
