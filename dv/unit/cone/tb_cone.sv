// ============================================================================
// tb_cone.sv : cone unit against a model of the cone step
// ============================================================================

module tb_cone;
  import chf_pkg::*;

  localparam chf_cfg_t CFG = CHF_CFG;
  localparam int unsigned RECORDS = 400_000;
  localparam longint FIX_MAXIMUM = 64'h7FFF_FFFF;

  logic clk;
  logic rst_n;
  int   errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // Device
  // ==========================================================================

  logic                          fold_valid;
  fold_t                         fold;
  cone_params_t [MAX_EPOCHS-1:0] params;
  logic                          writeback_valid;
  writeback_t                    writeback;
  logic                          finish_valid;
  finish_t                       finish;
  cone_stat_t                    stat;

  chf_cone #(
      .CFG(CFG)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .fold_valid_i     (fold_valid),
      .fold_i           (fold),
      .params_i         (params),
      .writeback_valid_o(writeback_valid),
      .writeback_o      (writeback),
      .finish_valid_o   (finish_valid),
      .finish_o         (finish),
      .stat_o           (stat)
  );

  // ==========================================================================
  // Model
  // ==========================================================================

  typedef struct {
    bit              busy;
    bit              live;
    bit              first_step;
    int unsigned     epoch;
    longint unsigned t;
    longint unsigned tmax;
    longint unsigned aperture;
    longint unsigned previous;
    longint unsigned steps;
  } ray_t;

  // The aperture, previous distance and step count that a READY step stores
  typedef struct {
    writeback_t      wb;
    bit              finish;
    result_t         result;
    bit              step;
    longint unsigned aperture;
    longint unsigned previous;
    longint unsigned steps;
  } expect_t;

  ray_t    rays  [ray_slots(CFG)];
  expect_t queue [$];

  // Coverage of the cases the step rules single out
  typedef enum int {
    COVER_FIRST,
    COVER_DOUBLE,
    COVER_ABOVE_DOUBLE,
    COVER_BELOW_DOUBLE,
    COVER_PREVIOUS_ONE,
    COVER_GRAZING,
    COVER_GAP_ONE,
    COVER_SHADOW,
    COVER_INSIDE,
    COVER_LIT,
    COVER_STEP_LIMIT,
    COVER_LIMIT_ZERO,
    COVER_READY,
    COVER_REPLAY,
    COVER_PARK,
    COVER_ERROR,
    COVER_EMPTY,
    COVER_ABORTED_FIRST,
    COVER_ABORTED_LATER,
    COVER_APERTURE_CUT,
    COVER_DISTANCE_MAX,
    COVER_COUNT
  } cover_e;

  longint unsigned covered[COVER_COUNT];

  function automatic longint unsigned exact_root(longint unsigned value);
    longint unsigned low;
    longint unsigned high;
    longint unsigned middle;
    low  = 0;
    high = 64'd1 << 31;
    while (high - low > 1) begin
      middle = (low + high) / 2;
      if (middle * middle <= value) low = middle;
      else high = middle;
    end
    return low;
  endfunction

  function automatic longint unsigned y_of(longint unsigned d, longint unsigned previous);
    return d * d / (2 * previous);
  endfunction

  // One fold record through the rules of the cone step
  function automatic expect_t model(input fold_t record, inout ray_t ray);
    expect_t         result;
    cone_params_t    scalars;
    longint          d;
    longint unsigned t;
    longint unsigned steps;
    longint unsigned aperture;
    longint unsigned threshold;
    longint unsigned y;
    longint unsigned h;
    longint unsigned ratio;
    longint unsigned t_next;
    longint unsigned limit;

    scalars = params[record.side.epoch];
    d = longint'(record.distance);
    t = 64'(record.side.t);
    steps = ray.first_step ? 0 : ray.steps;
    aperture = ray.first_step ? 65536 : ray.aperture;

    result = '{default: '0};
    result.wb.slot = record.side.slot;
    result.wb.t = record.side.t;
    result.result.exit_t = record.side.t;

    if (record.side.kind == PASS_FINISH) begin
      result.wb.action = WB_DONE;
      result.finish = 1;
      result.result.status = record.side.finish_status;
      result.result.visibility = (record.side.finish_status == RAY_EMPTY) ? 8'd255 : 8'd0;
      result.result.steps = (record.side.finish_status == RAY_ABORTED) ? STEP_W'(steps) : '0;
      if (record.side.finish_status == RAY_EMPTY) covered[COVER_EMPTY]++;
      if (record.side.finish_status == RAY_ABORTED) begin
        if (ray.first_step) covered[COVER_ABORTED_FIRST]++;
        else covered[COVER_ABORTED_LATER]++;
      end
      return result;
    end

    if (!record.complete) begin
      result.wb.action  = record.park ? WB_PARK : WB_REPLAY;
      result.wb.pending = record.pending;
      covered[record.park?COVER_PARK : COVER_REPLAY]++;
      return result;
    end

    if (record.error) begin
      result.wb.action = WB_DONE;
      result.finish = 1;
      result.result.status = RAY_MEM_ERROR;
      result.result.steps = STEP_W'(steps);
      covered[COVER_ERROR]++;
      return result;
    end

    // A completed step
    result.step = 1;
    result.wb.step_done = 1;
    result.result.steps = STEP_W'(steps + 1);
    threshold = (64'(scalars.epsilon) * t) >> 16;
    if (steps == 0) covered[COVER_FIRST]++;

    if (d < longint'(threshold)) begin
      result.wb.action = WB_DONE;
      result.finish = 1;
      result.result.status = RAY_SHADOW;
      covered[COVER_SHADOW]++;
      if (d < 0) covered[COVER_INSIDE]++;
      return result;
    end

    if (steps == 0 || d >= longint'(2 * ray.previous)) begin
      y = 0;
      h = d;
      if (steps != 0 && d == longint'(2 * ray.previous)) covered[COVER_DOUBLE]++;
      if (steps != 0 && d > longint'(2 * ray.previous)) covered[COVER_ABOVE_DOUBLE]++;
    end else begin
      y = y_of(d, ray.previous);
      h = exact_root(d * d - y * y);
      if (d == longint'(2 * ray.previous - 1)) covered[COVER_BELOW_DOUBLE]++;
      if (ray.previous == 1) covered[COVER_PREVIOUS_ONE]++;
    end
    if (d == FIX_MAXIMUM) covered[COVER_DISTANCE_MAX]++;

    if (longint'(t) - longint'(y) > 0) begin
      ratio = (64'(scalars.k) * h * 256) / (t - y);
      if (t - y == 1) covered[COVER_GAP_ONE]++;
      if (ratio < aperture) begin
        aperture = ratio;
        covered[COVER_APERTURE_CUT]++;
      end
    end else begin
      covered[COVER_GRAZING]++;
    end

    t_next = t + ((64'(scalars.step_scale) * longint'(d)) >> 15);
    limit  = (scalars.step_limit == 0) ? 1 : 64'(scalars.step_limit);

    if (t_next > 64'(record.side.tmax)) begin
      result.wb.action = WB_DONE;
      result.finish = 1;
      result.result.status = RAY_LIT;
      result.result.exit_t = record.side.tmax;
      result.result.visibility = VIS_W'((aperture * 255 + 32768) >> 16);
      covered[COVER_LIT]++;
    end else if (steps + 1 >= limit) begin
      result.wb.action = WB_DONE;
      result.finish = 1;
      result.result.status = RAY_STEP_LIMIT;
      result.result.exit_t = tpar_t'(t_next);
      result.result.visibility = VIS_W'((aperture * 255 + 32768) >> 16);
      covered[COVER_STEP_LIMIT]++;
      if (scalars.step_limit == 0) covered[COVER_LIMIT_ZERO]++;
    end else begin
      result.wb.action = WB_READY;
      result.wb.t = tpar_t'(t_next);
      ray.aperture = aperture;
      ray.previous = longint'(d);
      ray.steps = steps + 1;
      ray.first_step = 0;
      ray.t = t_next;
      result.aperture = aperture;
      result.previous = longint'(d);
      result.steps = steps + 1;
      covered[COVER_READY]++;
    end
    return result;
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  function automatic longint unsigned random_bits(int unsigned width);
    longint unsigned value;
    value = {$urandom(), $urandom()};
    if (width == 0) return 0;
    return width >= 64 ? value : value & ((64'd1 << width) - 1);
  endfunction

  function automatic void new_ray(int unsigned slot);
    rays[slot].live = 1;
    rays[slot].first_step = 1;
    rays[slot].epoch = $urandom_range(CFG.epoch_slots - 1);
    case ($urandom_range(
        4
    ))
      0: rays[slot].t = random_bits($urandom_range(32));
      1: rays[slot].t = 64'hFFFF_FFFF - random_bits(20);
      2: rays[slot].t = random_bits(14);
      default: rays[slot].t = random_bits(24);
    endcase
    case ($urandom_range(
        3
    ))
      0: rays[slot].tmax = rays[slot].t + random_bits($urandom_range(28));
      default: rays[slot].tmax = 64'hFFFF_FFFF;
    endcase
    if (rays[slot].tmax > 64'hFFFF_FFFF) rays[slot].tmax = 64'hFFFF_FFFF;
    // Whatever the RAM held before must not matter
    rays[slot].aperture = random_bits(17);
    rays[slot].previous = random_bits(31);
    rays[slot].steps = random_bits(16);
  endfunction

  // The step distance, often placed on a boundary of the rules
  function automatic longint pick_distance(input ray_t ray, inout longint unsigned t);
    longint          d;
    longint unsigned dp;
    longint unsigned threshold;
    cone_params_t    scalars;
    scalars = params[ray.epoch];
    dp = ray.previous;
    case ($urandom_range(
        17
    ))
      16, 17: d = longint'(random_bits(10)) + 1;
      0: d = 2 * dp;
      1: d = 2 * dp - 1;
      2: d = 2 * dp + longint'(random_bits(8));
      3: d = longint'(dp);
      4: d = longint'(random_bits($urandom_range(31)));
      5: d = FIX_MAXIMUM - longint'(random_bits(2));
      6: d = longint'($urandom_range(3));
      7: d = -longint'(random_bits($urandom_range(31))) - 1;
      8: begin
        threshold = (64'(scalars.epsilon) * t) >> 16;
        d = longint'(threshold) - longint'($urandom_range(1));
      end
      9: begin
        // Aim t - y at a small value, grazing included
        d = (dp > 0) ? longint'(random_bits(31) % (2 * dp)) : 1;
        if (!ray.first_step && dp > 0 && d < longint'(2 * dp)) begin
          t = y_of(d, dp) + 64'(1 - $signed($urandom_range(3)));
          if (t > 64'hFFFF_FFFF) t = 0;
        end
      end
      default: d = (dp > 0) ? longint'(random_bits(31) % (2 * dp + 1)) : longint'(random_bits(20));
    endcase
    if (d > FIX_MAXIMUM) d = FIX_MAXIMUM;
    return d;
  endfunction

  // Results come back in issue order at the fixed cone latency
  int unsigned checked;

  task automatic check_outputs();
    expect_t wanted;
    bit      mismatch;
    if (writeback_valid) begin
      if (queue.size() == 0) begin
        errors++;
        $display("ERROR write-back with nothing expected");
      end else begin
        wanted = queue.pop_front();
        checked++;
        mismatch = writeback.slot != wanted.wb.slot || writeback.action != wanted.wb.action
                || finish_valid != wanted.finish || stat.step != wanted.step
                || writeback.step_done != wanted.wb.step_done;
        if (wanted.wb.action != WB_DONE) begin
          mismatch |= writeback.t != wanted.wb.t || writeback.pending != wanted.wb.pending;
        end
        if (wanted.finish) begin
          mismatch |= finish.slot != wanted.wb.slot || finish.result != wanted.result;
        end
        // Ray state kept in the cone RAM, written with the write-back
        mismatch |= u_dut.write_q != (wanted.wb.action == WB_READY);
        if (wanted.wb.action == WB_READY) begin
          mismatch |= 64'(u_dut.write_entry_q.aperture) != wanted.aperture
                   || 64'(u_dut.write_entry_q.previous) != wanted.previous
                   || 64'(u_dut.write_entry_q.steps) != wanted.steps;
        end
        if (mismatch) begin
          errors++;
          if (errors < 10) begin
            $display("ERROR slot %0d: got action %0d t %h finish %0d result %h step %0d",
                     writeback.slot, writeback.action, writeback.t, finish_valid, finish.result,
                     stat.step);
            $display("      expected action %0d t %h finish %0d result %h step %0d",
                     wanted.wb.action, wanted.wb.t, wanted.finish, wanted.result, wanted.step);
          end
        end
        rays[writeback.slot].busy = 0;
        if (writeback.action == WB_DONE) rays[writeback.slot].live = 0;
      end
    end
    if (!writeback_valid && finish_valid) begin
      errors++;
      $display("ERROR finish without write-back");
    end
  endtask


  int unsigned issued;
  bit          feeding;

  always @(posedge clk or negedge rst_n) begin
    int unsigned     slot;
    fold_t           record;
    longint unsigned t;
    bit              found;

    if (!rst_n) begin
      fold_valid <= 1'b0;
      issued     <= 0;
    end else begin
      check_outputs();
      fold_valid <= 1'b0;
      found = 0;
      if (feeding && issued < RECORDS && $urandom_range(7) != 0) begin
        for (int attempt = 0; attempt < 8 && !found; attempt++) begin
          slot  = $urandom_range(ray_slots(CFG) - 1);
          found = !rays[slot].busy;
        end
      end
      if (found) begin
        if (!rays[slot].live) new_ray(slot);
        t = rays[slot].t;
        record = '0;
        record.side.slot = slot_t'(slot);
        record.side.kind = ($urandom_range(1) != 0) ? PASS_STEP : PASS_REPLAY;
        record.side.epoch = epoch_t'(rays[slot].epoch);
        record.side.first_step = rays[slot].first_step;
        record.side.tmax = tpar_t'(rays[slot].tmax);
        record.side.group_first = 1'b1;
        record.side.group_last = 1'b1;
        record.complete = 1'b1;
        record.distance = fix_t'(pick_distance(rays[slot], t));
        case ($urandom_range(
            19
        ))
          0: begin
            record.side.kind = PASS_FINISH;
            case ($urandom_range(
                3
            ))
              0: record.side.finish_status = RAY_EMPTY;
              1: record.side.finish_status = RAY_BAD_LIST;
              2: record.side.finish_status = RAY_MEM_ERROR;
              default: record.side.finish_status = RAY_ABORTED;
            endcase
          end
          1: record.error = 1'b1;
          2, 3: begin
            record.complete = 1'b0;
            record.pending = CANDS'($urandom_range(255, 1));
            record.park = 1'(($urandom_range(1)));
          end
          default: ;
        endcase
        record.side.t = tpar_t'(t);
        fold_valid <= 1'b1;
        fold <= record;
        rays[slot].busy = 1;
        queue.push_back(model(record, rays[slot]));
        issued <= issued + 1;
      end
    end
  end

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    int seed;
    errors  = 0;
    checked = 0;
    feeding = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // Epochs: small epsilon and long rays, epsilon 0 with LIMIT 0, short rays, random
    params = '0;
    for (int e = 0; e < MAX_EPOCHS; e++) begin
      params[e].k = 16'($urandom());
      params[e].epsilon = 16'($urandom_range(255));
      params[e].step_limit = 16'd1000;
      params[e].step_scale = 16'($urandom_range(65535, 16384));
    end
    params[1].epsilon = '0;
    params[1].step_limit = '0;
    params[1].k = 16'hFFFF;
    params[2].epsilon = 16'($urandom());
    params[2].step_limit = 16'd5;
    params[2].step_scale = 16'hFFFF;
    params[3].step_limit = 16'($urandom_range(64));
    params[3].k = 16'($urandom_range(300));

    for (int slot = 0; slot < ray_slots(CFG); slot++) rays[slot] = '{default: 0};

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n   = 1'b1;
    feeding = 1;

    wait (issued == RECORDS);
    repeat (200) @(posedge clk);

    $display("checked %0d records", checked);
    for (int c = 0; c < COVER_COUNT; c++) begin
      cover_e which;
      which = cover_e'(c);
      $display("  %-20s %0d", which.name(), covered[c]);
      if (covered[c] == 0) begin
        errors++;
        $display("ERROR case %s never reached", which.name());
      end
    end
    if (queue.size() != 0 || checked != RECORDS) begin
      errors++;
      $display("ERROR %0d records without a write-back", queue.size());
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
