// ============================================================================
// tb_recip.sv : divider and square root against integer arithmetic
// ============================================================================

module tb_recip;

  localparam int unsigned RECIP_LATENCY = 16;
  localparam int unsigned RECIP_NUMERATOR_LATENCY = 7;
  localparam int unsigned NUMERATOR_LEAD = RECIP_LATENCY - RECIP_NUMERATOR_LATENCY;
  localparam int unsigned SQRT_LATENCY = 22;

  // Exhaustive ranges of the small instances
  localparam int unsigned SMALL_NUM_W = 12;
  localparam int unsigned SMALL_DEN_W = 9;
  localparam int unsigned SMALL_QUO_W = 8;
  localparam int unsigned SMALL_ARG_W = 20;
  localparam longint unsigned SMALL_RECIP_CASES = 64'd1 << (SMALL_NUM_W + SMALL_DEN_W);
  localparam longint unsigned SMALL_SQRT_CASES = 64'd1 << SMALL_ARG_W;

  localparam longint unsigned RANDOM_CASES = 1_200_000;
  localparam longint unsigned CYCLES = SMALL_RECIP_CASES + 64;

  logic clk;
  logic rst_n;
  int   errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // Reference
  // ==========================================================================

  function automatic longint unsigned divide(longint unsigned numerator, longint unsigned divisor,
                                             int unsigned width);
    longint unsigned limit;
    limit = (64'd1 << width) - 1;
    if (divisor == 0) return limit;
    return (numerator / divisor > limit) ? limit : numerator / divisor;
  endfunction

  function automatic longint unsigned root(longint unsigned value);
    longint unsigned guess;
    guess = longint'($sqrt(real'(value)));
    while (guess * guess > value) guess--;
    while ((guess + 1) * (guess + 1) <= value) guess++;
    return guess;
  endfunction

  function automatic longint unsigned random_bits(int unsigned width);
    longint unsigned value;
    value = {$urandom(), $urandom()};
    if (width == 0) return 0;
    return width >= 64 ? value : value & ((64'd1 << width) - 1);
  endfunction

  // Divisors that sit on seed-table edges, powers of two and the range ends
  function automatic longint unsigned pick_divisor(int unsigned width);
    longint unsigned divisor;
    case ($urandom_range(
        7
    ))
      0: divisor = 1;
      1: divisor = (64'd1 << $urandom_range(width - 1)) + longint'($urandom_range(2)) - 1;
      2: divisor = (64'd1 << width) - 1 - longint'($urandom_range(3));
      3: divisor = (64'(256 + $urandom_range(255)) << 23) + longint'($urandom_range(4)) - 2;
      default: divisor = random_bits($urandom_range(width - 1) + 1);
    endcase
    divisor &= (64'd1 << width) - 1;
    return divisor == 0 ? 1 : divisor;
  endfunction

  // Numerators just below, at and above multiples of the divisor
  function automatic longint unsigned pick_numerator(longint unsigned divisor, int unsigned num_w,
                                                     int unsigned quo_w);
    longint unsigned quotient;
    longint unsigned remainder;
    longint unsigned numerator;
    case ($urandom_range(
        5
    ))
      0: quotient = (64'd1 << quo_w) - 1 - longint'($urandom_range(2));
      1: quotient = (64'd1 << quo_w) + longint'($urandom_range(1));
      default: quotient = random_bits($urandom_range(quo_w));
    endcase
    case ($urandom_range(
        3
    ))
      0: remainder = 0;
      1: remainder = divisor - 1;
      default: remainder = random_bits(32) % divisor;
    endcase
    numerator = quotient * divisor + remainder;
    if ($urandom_range(15) == 0) numerator = random_bits(num_w);
    return numerator & ((64'd1 << num_w) - 1);
  endfunction

  function automatic longint unsigned pick_radicand();
    longint unsigned base;
    case ($urandom_range(
        7
    ))
      0: base = (64'd1 << 31) - 1 - longint'($urandom_range(7));
      1: base = longint'($urandom_range(65535));
      default: base = random_bits($urandom_range(31));
    endcase
    case ($urandom_range(
        5
    ))
      0: return base * base;
      1: return base * base - 1;
      2: return base * base + 2 * base;
      3: return random_bits($urandom_range(62));
      default: return base * base + random_bits(32) % (2 * base + 1);
    endcase
  endfunction

  // ==========================================================================
  // Instances
  // ==========================================================================

  // Full width, as for y in the cone
  logic        full_valid;
  logic [31:0] full_divisor;
  logic [61:0] full_numerator;
  logic        full_valid_out;
  logic [30:0] full_quotient;

  chf_recip #(
      .NUM_W            (62),
      .DEN_W            (32),
      .QUO_W            (31),
      .LATENCY          (RECIP_LATENCY),
      .NUMERATOR_LATENCY(RECIP_NUMERATOR_LATENCY)
  ) u_recip_full (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .valid_i    (full_valid),
      .divisor_i  (full_divisor),
      .numerator_i(full_numerator),
      .valid_o    (full_valid_out),
      .quotient_o (full_quotient)
  );

  // Saturating, as for the aperture
  logic        sat_valid;
  logic [31:0] sat_divisor;
  logic [54:0] sat_numerator;
  logic        sat_valid_out;
  logic [16:0] sat_quotient;

  chf_recip #(
      .NUM_W            (55),
      .DEN_W            (32),
      .QUO_W            (17),
      .LATENCY          (RECIP_LATENCY),
      .NUMERATOR_LATENCY(RECIP_NUMERATOR_LATENCY)
  ) u_recip_saturating (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .valid_i    (sat_valid),
      .divisor_i  (sat_divisor),
      .numerator_i(sat_numerator),
      .valid_o    (sat_valid_out),
      .quotient_o (sat_quotient)
  );

  // Low divisor bits marked zero, as the caller guarantees
  localparam logic [31:0] ZEROS_MASK = 32'h3;

  logic        zeros_valid;
  logic [31:0] zeros_divisor;
  logic [54:0] zeros_numerator;
  logic        zeros_valid_out;
  logic [16:0] zeros_quotient;

  chf_recip #(
      .NUM_W            (55),
      .DEN_W            (32),
      .QUO_W            (17),
      .LATENCY          (RECIP_LATENCY),
      .NUMERATOR_LATENCY(RECIP_NUMERATOR_LATENCY),
      .DEN_ZEROS        (ZEROS_MASK)
  ) u_recip_zeros (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .valid_i    (zeros_valid),
      .divisor_i  (zeros_divisor),
      .numerator_i(zeros_numerator),
      .valid_o    (zeros_valid_out),
      .quotient_o (zeros_quotient)
  );

  // Small, every numerator against every divisor
  logic                   small_valid;
  logic [SMALL_DEN_W-1:0] small_divisor;
  logic [SMALL_NUM_W-1:0] small_numerator;
  logic                   small_valid_out;
  logic [SMALL_QUO_W-1:0] small_quotient;

  chf_recip #(
      .NUM_W            (SMALL_NUM_W),
      .DEN_W            (SMALL_DEN_W),
      .QUO_W            (SMALL_QUO_W),
      .LATENCY          (RECIP_LATENCY),
      .NUMERATOR_LATENCY(RECIP_NUMERATOR_LATENCY)
  ) u_recip_small (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .valid_i    (small_valid),
      .divisor_i  (small_divisor),
      .numerator_i(small_numerator),
      .valid_o    (small_valid_out),
      .quotient_o (small_quotient)
  );

  // Square roots, full width and exhaustive small
  logic        root_valid;
  logic [61:0] root_radicand;
  logic        root_valid_out;
  logic [30:0] root_result;

  chf_sqrt #(
      .ARG_W  (62),
      .LATENCY(SQRT_LATENCY)
  ) u_sqrt_full (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .valid_i   (root_valid),
      .radicand_i(root_radicand),
      .valid_o   (root_valid_out),
      .root_o    (root_result)
  );

  logic                         small_root_valid;
  logic [      SMALL_ARG_W-1:0] small_root_radicand;
  logic                         small_root_valid_out;
  logic [(SMALL_ARG_W+1)/2-1:0] small_root_result;

  chf_sqrt #(
      .ARG_W  (SMALL_ARG_W),
      .LATENCY(SQRT_LATENCY)
  ) u_sqrt_small (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .valid_i   (small_root_valid),
      .radicand_i(small_root_radicand),
      .valid_o   (small_root_valid_out),
      .root_o    (small_root_result)
  );

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  // Numerators wait NUMERATOR_LEAD cycles behind their divisors
  localparam int unsigned RING = 16;

  longint unsigned full_ring         [RING];
  longint unsigned sat_ring          [RING];
  longint unsigned zeros_ring        [RING];
  longint unsigned small_ring        [RING];
  longint unsigned full_expect       [   $];
  longint unsigned sat_expect        [   $];
  longint unsigned zeros_expect      [   $];
  longint unsigned small_expect      [   $];
  longint unsigned root_expect       [   $];
  longint unsigned small_root_expect [   $];
  longint unsigned cycle;

  // Directed divisor and numerator pairs for the full instance
  longint unsigned directed_divisor  [   $];
  longint unsigned directed_numerator[   $];

  initial begin
    longint unsigned maximum;
    maximum = (64'd1 << 62) - 1;
    // D = 1, D = FIX_MAX against DP = 1 and D = 2 DP - 1, as the cone feeds them
    directed_divisor.push_back(2);
    directed_numerator.push_back(1);
    directed_divisor.push_back(64'hFFFF_FFFE);
    directed_numerator.push_back(64'h7FFF_FFFF * 64'h7FFF_FFFF);
    directed_divisor.push_back(64'h8000_0000);
    directed_numerator.push_back(64'h7FFF_FFFF * 64'h7FFF_FFFF);
    directed_divisor.push_back(1);
    directed_numerator.push_back(64'h7FFF_FFFF);
    directed_divisor.push_back(1);
    directed_numerator.push_back(64'h8000_0000);
    directed_divisor.push_back(64'hFFFF_FFFF);
    directed_numerator.push_back(maximum);
    directed_divisor.push_back(0);
    directed_numerator.push_back(12345);
    for (longint unsigned dp = 1; dp < 200; dp++) begin
      directed_divisor.push_back(2 * dp);
      directed_numerator.push_back((2 * dp - 1) * (2 * dp - 1));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    longint unsigned divisor;
    longint unsigned numerator;
    longint unsigned radicand;
    int unsigned     slot;
    int unsigned     lead;

    if (!rst_n) begin
      cycle            <= 0;
      full_valid       <= 1'b0;
      sat_valid        <= 1'b0;
      zeros_valid      <= 1'b0;
      small_valid      <= 1'b0;
      root_valid       <= 1'b0;
      small_root_valid <= 1'b0;
    end else begin
      cycle <= cycle + 1;
      slot = int'(cycle % 64'(RING));
      lead = int'((cycle + 64'(RING - NUMERATOR_LEAD)) % 64'(RING));

      // Full width
      if (directed_divisor.size() > 0) begin
        divisor   = directed_divisor.pop_front();
        numerator = directed_numerator.pop_front();
      end else begin
        divisor   = pick_divisor(32);
        numerator = pick_numerator(divisor, 62, 31);
      end
      full_valid   <= cycle < RANDOM_CASES;
      full_divisor <= 32'(divisor);
      full_ring[slot] = numerator;
      full_numerator <= 62'(full_ring[lead]);
      if (cycle < RANDOM_CASES) full_expect.push_back(divide(numerator, divisor, 31));

      // Saturating
      divisor   = pick_divisor(32);
      numerator = pick_numerator(divisor, 55, 17);
      sat_valid   <= cycle < RANDOM_CASES;
      sat_divisor <= 32'(divisor);
      sat_ring[slot] = numerator;
      sat_numerator <= 55'(sat_ring[lead]);
      if (cycle < RANDOM_CASES) sat_expect.push_back(divide(numerator, divisor, 17));

      // Marked zero bits
      divisor = pick_divisor(32) & ~64'(ZEROS_MASK);
      if (divisor == 0) divisor = 64'(ZEROS_MASK) + 1;
      numerator = pick_numerator(divisor, 55, 17);
      zeros_valid   <= cycle < RANDOM_CASES;
      zeros_divisor <= 32'(divisor);
      zeros_ring[slot] = numerator;
      zeros_numerator <= 55'(zeros_ring[lead]);
      if (cycle < RANDOM_CASES) zeros_expect.push_back(divide(numerator, divisor, 17));

      // Small, every pair once
      divisor   = cycle & ((64'd1 << SMALL_DEN_W) - 1);
      numerator = (cycle >> SMALL_DEN_W) & ((64'd1 << SMALL_NUM_W) - 1);
      small_valid   <= cycle < SMALL_RECIP_CASES;
      small_divisor <= SMALL_DEN_W'(divisor);
      small_ring[slot] = numerator;
      small_numerator <= SMALL_NUM_W'(small_ring[lead]);
      if (cycle < SMALL_RECIP_CASES)
        small_expect.push_back(divide(numerator, divisor, SMALL_QUO_W));

      // Square roots
      radicand = pick_radicand() & ((64'd1 << 62) - 1);
      if (cycle < 8) radicand = cycle;
      if (cycle == 8) radicand = (64'd1 << 62) - 1;
      if (cycle == 9) radicand = 64'h7FFF_FFFF * 64'h7FFF_FFFF;
      root_valid    <= cycle < RANDOM_CASES;
      root_radicand <= 62'(radicand);
      if (cycle < RANDOM_CASES) root_expect.push_back(root(radicand));

      radicand = cycle & ((64'd1 << SMALL_ARG_W) - 1);
      small_root_valid    <= cycle < SMALL_SQRT_CASES;
      small_root_radicand <= SMALL_ARG_W'(radicand);
      if (cycle < SMALL_SQRT_CASES) small_root_expect.push_back(root(radicand));
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  longint unsigned checked[6];
  longint unsigned corrections[3];
  longint unsigned root_decrements;
  longint unsigned root_increments;

  task automatic compare(int unsigned index, string name, longint unsigned actual,
                         ref longint unsigned expected[$]);
    longint unsigned wanted;
    if (expected.size() == 0) begin
      errors++;
      if (errors < 10) $display("ERROR %s: result with nothing expected", name);
      return;
    end
    wanted = expected.pop_front();
    checked[index]++;
    if (actual != wanted) begin
      errors++;
      if (errors < 10) $display("ERROR %s: got %0d expected %0d", name, actual, wanted);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (full_valid_out) compare(0, "recip full", 64'(full_quotient), full_expect);
      if (sat_valid_out) compare(1, "recip saturating", 64'(sat_quotient), sat_expect);
      if (small_valid_out) compare(2, "recip small", 64'(small_quotient), small_expect);
      if (root_valid_out) compare(3, "sqrt full", 64'(root_result), root_expect);
      if (small_root_valid_out) compare(4, "sqrt small", 64'(small_root_result), small_root_expect);
      if (zeros_valid_out) compare(5, "recip zeros", 64'(zeros_quotient), zeros_expect);

      // Correction coverage in the full instance, from its last stage
      if (u_recip_full.u_quotient.valid_q[5] && !u_recip_full.u_quotient.check_1_q.saturate) begin
        if (!u_recip_full.u_quotient.excess_2[33]) corrections[2]++;
        else if (!u_recip_full.u_quotient.excess_1[33]) corrections[1]++;
        else corrections[0]++;
      end
      if (u_sqrt_full.valid_q[20] && u_sqrt_full.excess[33]) root_decrements++;
      if (u_sqrt_full.valid_q[20] && !u_sqrt_full.excess[33] && !u_sqrt_full.excess_next[33])
        root_increments++;
    end
  end

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    int seed;
    errors = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    wait (cycle == CYCLES);
    repeat (SQRT_LATENCY + 4) @(posedge clk);

    $display(
        "checked: recip full %0d, saturating %0d, zeros %0d, small %0d, sqrt full %0d, small %0d",
        checked[0], checked[1], checked[5], checked[2], checked[3], checked[4]);
    $display("corrections: +0 %0d, +1 %0d, +2 %0d; root decrements %0d, increments %0d",
             corrections[0], corrections[1], corrections[2], root_decrements, root_increments);

    if (full_expect.size() + sat_expect.size() + zeros_expect.size() + small_expect.size() +
        root_expect.size() + small_root_expect.size() != 0) begin
      errors++;
      $display("ERROR results missing");
    end
    if (checked[2] != SMALL_RECIP_CASES || checked[4] != SMALL_SQRT_CASES) begin
      errors++;
      $display("ERROR exhaustive ranges incomplete");
    end
    if (corrections[1] == 0 || corrections[2] == 0 || root_decrements == 0 ||
        root_increments == 0) begin
      errors++;
      $display("ERROR a correction path was never taken");
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
