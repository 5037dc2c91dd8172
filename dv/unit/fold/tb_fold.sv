// ============================================================================
// tb_fold.sv : fold unit against a model of the step distance
// ============================================================================

module tb_fold;
  import chf_pkg::*;

  localparam chf_cfg_t CFG = CHF_CFG;
  localparam int unsigned GROUPS = 300_000;
  localparam longint FIX_MAXIMUM = 64'sh7FFF_FFFF;
  localparam longint FIX_MINIMUM = -64'sh8000_0000;

  // A slot is idle at least this long after a group, as in the step loop
  localparam int unsigned LOOP_CYCLES = 30;

  // Directed steps at the start of the run, one far value and two close
  // floors, where only the second floor brings the blend in
  localparam int unsigned DIRECTED_GROUPS = 16;
  localparam int unsigned DIRECTED_EPOCH = 1;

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

  logic                          dist_valid;
  dist_pass_t                    distance;
  fold_params_t [MAX_EPOCHS-1:0] params;
  logic                          fold_valid;
  fold_t                         fold;

  chf_fold #(
      .CFG(CFG)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .dist_valid_i(dist_valid),
      .dist_i      (distance),
      .params_i    (params),
      .fold_valid_o(fold_valid),
      .fold_o      (fold)
  );

  // ==========================================================================
  // Model
  // ==========================================================================

  typedef struct {
    bit               has_pending;
    logic [CANDS-1:0] pending;
    longint           minimum;
    longint           second;
    longint unsigned  free_at;
  } slot_state_t;

  typedef struct {
    fold_t record;
    bit    check_distance;
  } expect_t;

  fold_params_t    [MAX_EPOCHS-1:0] scene;
  slot_state_t                      slots [ray_slots(CFG)];
  expect_t                          queue [             $];
  dist_pass_t                       passes[             $];
  longint unsigned                  cycle;

  // Coverage
  typedef enum int {
    COVER_ONE_PASS,
    COVER_TWO_PASS,
    COVER_REPLAY,
    COVER_REPLAY_TWO_PASS,
    COVER_INCOMPLETE,
    COVER_ERROR,
    COVER_PARK,
    COVER_EMPTY_STEP,
    COVER_FINISH,
    COVER_TOKEN,
    COVER_BLENDED,
    COVER_SATURATED,
    COVER_SECOND_FLOOR,
    COVER_COUNT
  } cover_e;

  longint unsigned covered       [COVER_COUNT];
  int unsigned     directed_done;

  function automatic void insert(inout longint minimum, inout longint second, input longint value);
    if (value < minimum) begin
      second  = minimum;
      minimum = value;
    end else if (value < second) begin
      second = value;
    end
  endfunction

  // D = m1 - floor(Z * Z * Q / 2^32), Z = max(R - (m2 - m1), 0), exactly; a
  // value below -2^31 is given as -2^31, the documented saturation
  function automatic longint blend(longint minimum, longint second, fold_params_t view);
    logic signed [127:0] overlap;
    logic signed [127:0] product;
    logic signed [127:0] result;
    if (!CFG.smooth_blend) return minimum;
    overlap = 128'(view.blend_radius) - (128'(second) - 128'(minimum));
    if (overlap < 0) overlap = 0;
    product = (overlap * overlap * 128'($unsigned(view.blend_factor))) >>> 32;
    result  = 128'(minimum) - product;
    if (result < 128'(FIX_MINIMUM)) return FIX_MINIMUM;
    return longint'(result);
  endfunction

  function automatic longint blend_counted(longint minimum, longint second, fold_params_t view);
    longint result;
    result = blend(minimum, second, view);
    if (result != minimum) covered[COVER_BLENDED]++;
    if (result == FIX_MINIMUM && minimum != FIX_MINIMUM) covered[COVER_SATURATED]++;
    return result;
  endfunction

  // Second box floor at or above the first, often close to it
  function automatic fix_t pick_second(fix_t first);
    longint value;
    if (first == fix_t'(FIX_MAXIMUM)) return first;
    case ($urandom_range(
        5
    ))
      0: value = FIX_MAXIMUM;
      1: value = longint'(first);
      2: value = longint'(pick_value(0));
      default: value = longint'(first) + longint'(random_bits($urandom_range(20)));
    endcase
    if (value < longint'(first)) value = longint'(first);
    if (value > FIX_MAXIMUM) value = FIX_MAXIMUM;
    return fix_t'(value);
  endfunction

  function automatic longint unsigned random_bits(int unsigned width);
    longint unsigned value;
    value = {$urandom(), $urandom()};
    if (width == 0) return 0;
    return width >= 64 ? value : value & ((64'd1 << width) - 1);
  endfunction

  function automatic fix_t pick_value(longint base);
    longint value;
    case ($urandom_range(
        9
    ))
      0: value = FIX_MAXIMUM;
      1: value = FIX_MINIMUM;
      2: value = longint'(signed'(32'($urandom())));
      3: value = -longint'(random_bits($urandom_range(20)));
      default: value = base + longint'(random_bits($urandom_range(20)));
    endcase
    if (value > FIX_MAXIMUM) value = FIX_MAXIMUM;
    if (value < FIX_MINIMUM) value = FIX_MINIMUM;
    return fix_t'(value);
  endfunction

  // Junk in every field the fold must ignore
  function automatic dist_lane_t junk_lane();
    dist_lane_t lane;
    lane.valid   = 1'b0;
    lane.cand    = cand_t'($urandom());
    lane.outcome = lane_outcome_e'($urandom_range(3));
    lane.value   = fix_t'($urandom());
    return lane;
  endfunction

  // Build one pass group, queue its passes and its expected record
  function automatic void new_group(int unsigned slot);
    pass_kind_e              kind;
    logic        [CANDS-1:0] mask;
    logic        [CANDS-1:0] pending;
    cand_t                   order           [CANDS];
    int unsigned             count;
    int unsigned             pass_count;
    longint                  minimum;
    longint                  second;
    longint                  single_minimum;
    longint                  single_second;
    longint                  single_distance;
    longint                  base;
    bit                      error;
    bit                      park;
    fix_t                    floor;
    fix_t                    floor_second;
    bit                      directed;
    longint                  radius;
    dist_pass_t              pass;
    expect_t                 wanted;
    int unsigned             pending_rate;
    epoch_t                  epoch;

    epoch = epoch_t'($urandom_range(CFG.epoch_slots - 1));
    if ($urandom_range(39) == 0) kind = PASS_TOKEN;
    else if ($urandom_range(29) == 0) kind = PASS_FINISH;
    else if (slots[slot].has_pending) kind = PASS_REPLAY;
    else kind = PASS_STEP;
    directed = kind == PASS_STEP && directed_done < DIRECTED_GROUPS;

    minimum = FIX_MAXIMUM;
    second = FIX_MAXIMUM;
    mask = '0;
    floor = fix_t'(FIX_MAXIMUM);
    floor_second = fix_t'(FIX_MAXIMUM);
    radius = longint'(scene[DIRECTED_EPOCH].blend_radius);
    if (directed) begin
      // One selected value 2R above F1 and F2 = F1 + R/4
      epoch        = epoch_t'(DIRECTED_EPOCH);
      mask         = CANDS'(1) << $urandom_range(CANDS - 1);
      floor        = fix_t'($urandom_range(1 << 24));
      floor_second = fix_t'(longint'(floor) + radius / 4);
      minimum      = longint'(floor);
      second       = longint'(floor_second);
      directed_done++;
    end else if (kind == PASS_STEP) begin
      mask = CANDS'($urandom());
      if ($urandom_range(5) == 0) mask = '0;
      if ($urandom_range(5) == 0) mask = '1;
      floor        = ($urandom_range(3) == 0) ? fix_t'(FIX_MAXIMUM) : pick_value(0);
      floor_second = pick_second(floor);
      minimum      = longint'(floor);
      second       = longint'(floor_second);
      if (mask == '0) covered[COVER_EMPTY_STEP]++;
    end else if (kind == PASS_REPLAY) begin
      mask = slots[slot].pending;
      minimum = slots[slot].minimum;
      second = slots[slot].second;
      covered[COVER_REPLAY]++;
    end

    count = 0;
    for (int unsigned c = 0; c < CANDS; c++) begin
      if (mask[c]) begin
        order[count] = cand_t'(c);
        count++;
      end
    end
    pass_count = (count > LANES) ? 2 : 1;
    covered[pass_count==2?COVER_TWO_PASS : COVER_ONE_PASS]++;
    if (kind == PASS_REPLAY && pass_count == 2) covered[COVER_REPLAY_TWO_PASS]++;

    // The same step under the rule of a single box floor
    single_minimum = minimum;
    single_second = kind == PASS_STEP ? FIX_MAXIMUM : second;

    pending = mask;
    error = 0;
    park = 0;
    // Some groups leave most lanes pending, so replays also take two passes
    pending_rate = ($urandom_range(2) == 0) ? 15 : 4;
    base = longint'(signed'(32'($urandom())));
    for (int unsigned p = 0; p < pass_count; p++) begin
      pass = '0;
      pass.side.kind = kind;
      pass.side.slot = slot_t'(slot);
      pass.side.epoch = epoch;
      pass.side.first_step = 1'($urandom_range(1));
      pass.side.t = tpar_t'($urandom());
      pass.side.tmax = tpar_t'($urandom());
      pass.side.group_mask = mask;
      pass.side.group_first = p == 0;
      pass.side.group_last = p == pass_count - 1;
      pass.side.finish_status = STATUS_W'($urandom_range(6));
      pass.side.token_index = inst_t'($urandom());
      // The floors are read on the first pass of a STEP group only
      pass.floor = (p == 0 && kind == PASS_STEP) ? floor : fix_t'($urandom());
      pass.floor_second = (p == 0 && kind == PASS_STEP) ? floor_second : fix_t'($urandom());
      pass.park = !directed && (kind inside {PASS_STEP, PASS_REPLAY}) && $urandom_range(9) == 0;
      park |= pass.park;
      for (int unsigned j = 0; j < LANES; j++) begin
        pass.lane[j] = junk_lane();
        if (LANES * p + j < count && kind inside {PASS_STEP, PASS_REPLAY}) begin
          pass.lane[j].valid = 1'b1;
          pass.lane[j].cand  = order[LANES*p+j];
          if ($urandom_range(39) == 0) pass.lane[j].outcome = LANE_ERROR;
          else if ($urandom_range(19) < pending_rate) pass.lane[j].outcome = LANE_PENDING;
          else pass.lane[j].outcome = LANE_VALUE;
          pass.lane[j].value = pick_value(base);
          if (directed) begin
            pass.lane[j].outcome = LANE_VALUE;
            pass.lane[j].value   = fix_t'(longint'(floor) + 2 * radius);
          end
          if (pass.lane[j].outcome == LANE_VALUE) begin
            insert(minimum, second, longint'(pass.lane[j].value));
            insert(single_minimum, single_second, longint'(pass.lane[j].value));
            pending[order[LANES*p+j]] = 1'b0;
          end
          if (pass.lane[j].outcome == LANE_ERROR) error = 1;
        end
      end
      passes.push_back(pass);
    end

    if (kind == PASS_TOKEN) begin
      covered[COVER_TOKEN]++;
      return;
    end

    wanted.record.side = pass.side;
    wanted.record.pending = pending;
    wanted.record.error = error;
    wanted.record.park = park;
    wanted.record.complete = pending == '0 || error;
    wanted.record.distance = fix_t'(blend_counted(minimum, second, params[epoch]));
    wanted.check_distance = kind != PASS_FINISH && wanted.record.complete;
    queue.push_back(wanted);

    // Steps where the second floor lowers the step distance
    single_distance = blend(single_minimum, single_second, params[epoch]);
    if (wanted.check_distance && kind == PASS_STEP &&
        longint'(wanted.record.distance) < single_distance) begin
      covered[COVER_SECOND_FLOOR]++;
    end
    // Z = 3R/4 lowers D by about 9R/64, which is nothing below R = 8
    if (directed && CFG.smooth_blend && radius >= 8 &&
        longint'(wanted.record.distance) >= single_distance) begin
      errors++;
      $display("ERROR directed step in slot %0d left the blend unchanged (R %0d)", slot, radius);
    end

    if (kind == PASS_FINISH) covered[COVER_FINISH]++;
    if (error) covered[COVER_ERROR]++;
    if (park) covered[COVER_PARK]++;
    if (!wanted.record.complete) covered[COVER_INCOMPLETE]++;

    slots[slot].has_pending = kind != PASS_FINISH && !wanted.record.complete;
    slots[slot].pending = pending;
    slots[slot].minimum = minimum;
    slots[slot].second = second;
    slots[slot].free_at = cycle + 64'(LOOP_CYCLES + $urandom_range(60));
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  int unsigned groups;
  bit          feeding;

  task automatic check_outputs();
    expect_t wanted;
    bit      mismatch;
    if (!fold_valid) return;
    if (queue.size() == 0) begin
      errors++;
      $display("ERROR fold record with nothing expected");
      return;
    end
    wanted = queue.pop_front();
    mismatch = fold.side != wanted.record.side || fold.complete != wanted.record.complete
            || fold.pending != wanted.record.pending || fold.error != wanted.record.error
            || fold.park != wanted.record.park;
    if (wanted.check_distance) mismatch |= fold.distance != wanted.record.distance;
    if (mismatch) begin
      errors++;
      if (errors < 10) begin
        $display("ERROR slot %0d kind %0d: got complete %0d pending %b error %0d park %0d d %0d",
                 fold.side.slot, fold.side.kind, fold.complete, fold.pending, fold.error,
                 fold.park, fold.distance);
        $display("      expected complete %0d pending %b error %0d park %0d d %0d",
                 wanted.record.complete, wanted.record.pending, wanted.record.error,
                 wanted.record.park, wanted.record.distance);
      end
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    int unsigned slot;
    if (!rst_n) begin
      dist_valid <= 1'b0;
      cycle      <= 0;
      groups     <= 0;
    end else begin
      cycle <= cycle + 1;
      check_outputs();
      if (passes.size() == 0 && feeding && groups < GROUPS && $urandom_range(3) != 0) begin
        slot = $urandom_range(ray_slots(CFG) - 1);
        if (slots[slot].free_at <= cycle) begin
          new_group(slot);
          groups <= groups + 1;
        end
      end
      dist_valid <= passes.size() != 0;
      if (passes.size() != 0) distance <= passes.pop_front();
    end
  end

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    int seed;
    errors        = 0;
    feeding       = 0;
    directed_done = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // No blend, a radius with its matching factor, extreme factors. A build
    // without smooth blending is given a zero view, as chf_epoch gives it.
    scene = '0;
    scene[1].blend_radius = 20'($urandom_range(32'hFFFFF, 1));
    scene[1].blend_factor = fix_t'((64'd1 << 30) / 64'(scene[1].blend_radius));
    scene[2].blend_radius = 20'hFFFFF;
    scene[2].blend_factor = fix_t'(32'hFFFF_FFFF);
    scene[3].blend_radius = 20'($urandom_range(4095, 1));
    scene[3].blend_factor = fix_t'($urandom());
    params = CFG.smooth_blend ? scene : '0;

    for (int slot = 0; slot < ray_slots(CFG); slot++) slots[slot] = '{default: 0};

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n   = 1'b1;
    feeding = 1;

    while (!(groups == GROUPS && passes.size() == 0)) @(posedge clk);
    repeat (40) @(posedge clk);

    $display("fold build with smooth blending %0d", CFG.smooth_blend);
    for (int c = 0; c < COVER_COUNT; c++) begin
      cover_e which;
      which = cover_e'(c);
      $display("  %-22s %0d", which.name(), covered[c]);
      if (covered[c] == 0 &&
          (CFG.smooth_blend || !(which inside {COVER_BLENDED, COVER_SATURATED, COVER_SECOND_FLOOR})))
      begin
        errors++;
        $display("ERROR case %s never reached", which.name());
      end
    end
    if (queue.size() != 0) begin
      errors++;
      $display("ERROR %0d groups without a fold record", queue.size());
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
