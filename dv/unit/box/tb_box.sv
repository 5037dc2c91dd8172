// ============================================================================
// tb_box.sv : chf_box testbench with bound and packing model
// ============================================================================

module tb_box;
  import chf_pkg::*;

  localparam chf_cfg_t CFG = CHF_CFG;
  localparam int unsigned RECORDS = 60000;
  localparam int unsigned DEPTH = CFG.pass_fifo_depth;
  localparam int unsigned EPOCHS = CFG.epoch_slots;
  localparam int unsigned TIMEOUT_CYCLES = 1000000;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic            clk;
  logic            rst_n;
  logic            issue_valid;
  issue_t          issue;
  logic      [1:0] credit;
  logic            pass_valid;
  pass_t           pass;
  logic            token_valid;
  inst_t           token_index;
  box_view_t       token_view;
  box_stat_t       stat;

  chf_box #(
      .CFG(CFG)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .issue_valid_i(issue_valid),
      .issue_i      (issue),
      .credit_o     (credit),
      .pass_valid_o (pass_valid),
      .pass_o       (pass),
      .token_valid_o(token_valid),
      .token_index_o(token_index),
      .token_view_i (token_view),
      .stat_o       (stat)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // Staging bank and lane table model
  // ==========================================================================

  // The copy answers a token index two cycles later, as the copy RAM of
  // chf_epoch does. Without a read its output is all ones.
  inst_record_t staging     [ INSTANCES];
  box_view_t    table_model [MAX_EPOCHS] [INSTANCES];
  logic         copy_read_q;
  box_view_t    copy_view_q;

  always_ff @(posedge clk) begin
    copy_read_q <= token_valid;
    copy_view_q <= box_view(staging[token_index]);
    token_view  <= copy_read_q ? copy_view_q : '1;
  end

  function automatic fix_t random_word();
    return fix_t'($urandom());
  endfunction

  function automatic fix_t random_range(int signed low, int signed high);
    longint span;
    span = longint'(high) - longint'(low) + 1;
    return fix_t'(longint'(low) + (longint'($urandom()) % span));
  endfunction

  function automatic inst_record_t random_record();
    inst_record_t record;
    int unsigned  mode;
    fix_t         center;
    fix_t         half;
    fix_t         swap;

    record = '0;
    for (int w = 0; w < 16; w++) record[32*w+:32] = $urandom();
    mode = $urandom_range(0, 9);
    if (mode != 0) begin
      for (int a = 0; a < 3; a++) begin
        center = random_range(-(1 << 22), 1 << 22);
        half   = random_range(0, 1 << 20);
        case (a)
          0: begin
            record.box_min_x = center - half;
            record.box_max_x = center + half;
          end
          1: begin
            record.box_min_y = center - half;
            record.box_max_y = center + half;
          end
          default: begin
            record.box_min_z = center - half;
            record.box_max_z = center + half;
          end
        endcase
      end
      if (mode == 1) begin
        swap = record.box_min_y;
        record.box_min_y = record.box_max_y;
        record.box_max_y = swap;
      end
      case ($urandom_range(
          0, 19
      ))
        0, 1:              record.margin = '0;
        2, 3:              record.margin = fix_t'($urandom() | 32'h8000_0000);
        4:                 record.margin = FIX_MAX;
        5, 6, 7, 8, 9, 10: record.margin = random_range(1 << 22, 1 << 24);
        default:           record.margin = random_range(0, 1 << 21);
      endcase
    end
    return record;
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================

  typedef struct {
    pass_t pass;
    bit    check_position;
    bit    check_floor;
    int    epoch;
  } expect_t;

  function automatic fix_t ref_position(fix_t origin, tpar_t t, dir_t direction);
    longint product;
    product = longint'(t) * longint'(direction);
    return fix_t'(longint'(origin) + (product >>> 14));
  endfunction

  function automatic longint ref_excess(fix_t low, fix_t high, fix_t position);
    longint below;
    longint above;
    longint excess;
    below  = longint'(low) - longint'(position);
    above  = longint'(position) - longint'(high);
    excess = 0;
    if (below > excess) excess = below;
    if (above > excess) excess = above;
    return excess;
  endfunction

  function automatic fix_t ref_bound(box_view_t view, fix_t px, fix_t py, fix_t pz);
    longint ex;
    longint ey;
    longint ez;
    longint result;
    longint blend;
    ex     = ref_excess(view.box_min_x, view.box_max_x, px);
    ey     = ref_excess(view.box_min_y, view.box_max_y, py);
    ez     = ref_excess(view.box_min_z, view.box_max_z, pz);
    result = ex;
    if (ey > result) result = ey;
    if (ez > result) result = ez;
    blend = (9 * (ex + ey + ez)) >>> 4;
    if (blend > result) result = blend;
    if (result > longint'(FIX_MAX)) result = longint'(FIX_MAX);
    return fix_t'(result);
  endfunction

  int unsigned selected_histogram[CANDS+1];
  int unsigned clamped_bounds;
  int unsigned expected_two_pass;

  // Floor pairs seen: two unselected bounds, equal ones, and close ones
  // that a blend radius below 2^20 would join
  int unsigned floor_pairs;
  int unsigned equal_floors;
  int unsigned close_floors;

  // Two smallest of the unselected bounds, FIX_MAX where there are fewer
  function automatic void ref_floors(fix_t unselected[$], output fix_t first, output fix_t second);
    fix_t sorted[$];
    sorted = unselected;
    sorted.sort();
    first  = sorted.size() > 0 ? sorted[0] : FIX_MAX;
    second = sorted.size() > 1 ? sorted[1] : FIX_MAX;
  endfunction

  task automatic expect_record(issue_t record, ref expect_t queue[$]);
    logic      [CANDS-1:0] mask;
    fix_t                  bound        [CANDS];
    box_view_t             view         [CANDS];
    fix_t                  floor_value;
    fix_t                  floor_second;
    fix_t                  unselected   [    $];
    fix_t                  px;
    fix_t                  py;
    fix_t                  pz;
    int                    order        [    $];
    int                    passes;
    expect_t               item;

    px   = ref_position(record.origin_x, record.side.t, record.dir_x);
    py   = ref_position(record.origin_y, record.side.t, record.dir_y);
    pz   = ref_position(record.origin_z, record.side.t, record.dir_z);
    mask = '0;

    for (int c = 0; c < CANDS; c++) begin
      view[c]  = table_model[record.side.epoch][record.inst[c]];
      bound[c] = ref_bound(view[c], px, py, pz);
    end

    case (record.side.kind)
      PASS_STEP: begin
        for (int c = 0; c < int'(record.count); c++) begin
          if ({1'b0, bound[c]} <= {1'b0, view[c].margin}) mask[c] = 1'b1;
          else unselected.push_back(bound[c]);
          if (bound[c] == FIX_MAX) clamped_bounds++;
        end
        selected_histogram[$countones(mask)]++;
      end
      PASS_REPLAY: mask = record.side.group_mask;
      default: mask = '0;
    endcase

    ref_floors(unselected, floor_value, floor_second);
    if (unselected.size() >= 2 && floor_second != FIX_MAX) begin
      floor_pairs++;
      if (floor_second == floor_value) equal_floors++;
      else if (longint'(floor_second) - longint'(floor_value) < (1 << 20)) close_floors++;
    end
    if (!CFG.smooth_blend) floor_second = FIX_MAX;

    for (int c = 0; c < CANDS; c++) if (mask[c]) order.push_back(c);
    passes = (order.size() + LANES - 1) / LANES;
    if (passes == 0) passes = 1;
    if (passes == 2 && record.side.kind == PASS_STEP) expected_two_pass++;

    for (int p = 0; p < passes; p++) begin
      item.pass                  = '0;
      item.pass.side             = record.side;
      item.pass.side.group_mask  = mask;
      item.pass.side.group_first = p == 0;
      item.pass.side.group_last  = p == passes - 1;
      item.pass.pos_x            = px;
      item.pass.pos_y            = py;
      item.pass.pos_z            = pz;
      item.pass.floor            = floor_value;
      item.pass.floor_second     = floor_second;
      for (int j = 0; j < LANES; j++) begin
        int index;
        index = LANES * p + j;
        if (index < order.size()) begin
          item.pass.lane[j].valid      = 1'b1;
          item.pass.lane[j].cand       = cand_t'(order[index]);
          item.pass.lane[j].inst       = record.inst[order[index]];
          item.pass.lane[j].margin     = view[order[index]].margin;
          item.pass.lane[j].ind_offset = view[order[index]].ind_offset;
          item.pass.lane[j].dist_scale = view[order[index]].dist_scale;
        end
      end
      item.check_position = record.side.kind inside {PASS_STEP, PASS_REPLAY};
      item.check_floor    = record.side.kind == PASS_STEP;
      item.epoch          = int'(record.side.epoch);
      queue.push_back(item);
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

  function automatic bit lane_matches(box_lane_t got, box_lane_t want);
    if (got.valid != want.valid) return 0;
    if (!want.valid) return 1;
    return got.cand == want.cand && got.inst == want.inst &&
        got.margin == want.margin && got.ind_offset == want.ind_offset &&
        got.dist_scale == want.dist_scale;
  endfunction

  task automatic check_pass(pass_t got, expect_t want);
    if (got.side != want.pass.side) begin
      report($sformatf(
             "side: got kind %0d slot %0d mask %b first %b last %b, want kind %0d slot %0d mask %b first %b last %b",
             got.side.kind,
             got.side.slot,
             got.side.group_mask,
             got.side.group_first,
             got.side.group_last,
             want.pass.side.kind,
             want.pass.side.slot,
             want.pass.side.group_mask,
             want.pass.side.group_first,
             want.pass.side.group_last
             ));
    end
    if (want.check_position && (got.pos_x != want.pass.pos_x || got.pos_y != want.pass.pos_y ||
                                got.pos_z != want.pass.pos_z)) begin
      report($sformatf(
             "position: got %h %h %h, want %h %h %h",
             got.pos_x,
             got.pos_y,
             got.pos_z,
             want.pass.pos_x,
             want.pass.pos_y,
             want.pass.pos_z
             ));
    end
    if (want.check_floor && (got.floor != want.pass.floor ||
                             got.floor_second != want.pass.floor_second)) begin
      report($sformatf(
             "floor pair: got %h %h, want %h %h",
             got.floor,
             got.floor_second,
             want.pass.floor,
             want.pass.floor_second
             ));
    end
    for (int j = 0; j < LANES; j++) begin
      if (!lane_matches(got.lane[j], want.pass.lane[j])) begin
        report($sformatf(
               "lane %0d: got valid %b cand %0d margin %h, want valid %b cand %0d margin %h",
               j,
               got.lane[j].valid,
               got.lane[j].cand,
               got.lane[j].margin,
               want.pass.lane[j].valid,
               want.pass.lane[j].cand,
               want.pass.lane[j].margin
               ));
      end
    end
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  expect_t     expected         [         $];
  int          credits;
  int unsigned issued;
  int unsigned cycles;
  int unsigned in_flight        [MAX_EPOCHS];
  bit          epoch_ready      [MAX_EPOCHS];
  bit          commit_active;
  int unsigned commit_epoch;
  int unsigned tokens_issued;
  int unsigned tokens_seen;
  int unsigned passes_pushed;
  int unsigned passes_seen;
  int unsigned peak_queued;
  bit          burst;
  int unsigned two_pass_counted;
  int unsigned rate;
  int unsigned full_rate_cycles;
  int unsigned full_rate_issues;
  bit          reset_done;
  bit          second_due;

  function automatic issue_t random_issue(pass_kind_e kind, int unsigned epoch);
    issue_t record;
    logic [1023:0] bits;
    for (int w = 0; w < 32; w++) bits[32*w+:32] = $urandom();
    record            = issue_t'(bits[$bits(issue_t)-1:0]);
    record.side.kind  = kind;
    record.side.epoch = epoch_t'(epoch);
    if ($urandom_range(0, 7) != 0) record.side.t = tpar_t'($urandom_range(0, 1 << 22));
    if ($urandom_range(0, 7) != 0) begin
      record.origin_x = random_range(-(1 << 22), 1 << 22);
      record.origin_y = random_range(-(1 << 22), 1 << 22);
      record.origin_z = random_range(-(1 << 22), 1 << 22);
    end
    case ($urandom_range(
        0, 7
    ))
      0: begin
        record.dir_x = -16'sd32768;
        record.dir_y = 16'sd32767;
        record.dir_z = '0;
      end
      1, 2: ;
      default: begin
        record.dir_x = dir_t'(random_range(-16384, 16384));
        record.dir_y = dir_t'(random_range(-16384, 16384));
        record.dir_z = dir_t'(random_range(-16384, 16384));
      end
    endcase
    record.count = 4'($urandom_range(0, 10) > 8 ? $urandom_range(0, 8) : $urandom_range(1, 8));
    if ($urandom_range(0, 9) == 0) begin
      for (int c = 1; c < CANDS; c++) record.inst[c] = record.inst[0];
    end
    return record;
  endfunction

  function automatic int ready_epoch();
    int choices[$];
    for (int e = 0; e < EPOCHS; e++) if (epoch_ready[e]) choices.push_back(e);
    if (choices.size() == 0) return -1;
    return choices[$urandom_range(0, choices.size()-1)];
  endfunction

  task automatic start_commit(int unsigned epoch);
    commit_active      = 1'b1;
    commit_epoch       = epoch;
    epoch_ready[epoch] = 1'b0;
    tokens_issued      = 0;
    tokens_seen        = 0;
  endtask

  task automatic finish_commit();
    for (int i = 0; i < INSTANCES; i++) table_model[commit_epoch][i] = box_view(staging[i]);
    epoch_ready[commit_epoch] = 1'b1;
    commit_active = 1'b0;
  endtask

  task automatic reset_state();
    expected.delete();
    credits           = DEPTH;
    passes_pushed     = 0;
    passes_seen       = 0;
    two_pass_counted  = 0;
    expected_two_pass = 0;
    second_due        = 1'b0;
    for (int e = 0; e < MAX_EPOCHS; e++) in_flight[e] = 0;
  endtask

  initial begin
    int seed;
    int epoch;
    bit token_turn;
    issue_t record;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    errors = 0;
    issued = 0;
    cycles = 0;
    rate = 100;
    commit_active = 1'b0;
    reset_done = 1'b0;
    full_rate_cycles = 0;
    full_rate_issues = 0;
    peak_queued = 0;
    burst = 1'b0;
    clamped_bounds = 0;
    floor_pairs = 0;
    equal_floors = 0;
    close_floors = 0;
    for (int k = 0; k <= CANDS; k++) selected_histogram[k] = 0;
    for (int e = 0; e < MAX_EPOCHS; e++) epoch_ready[e] = 1'b0;
    for (int i = 0; i < INSTANCES; i++) staging[i] = random_record();
    reset_state();

    issue_valid = 1'b0;
    issue = '0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    while (issued < RECORDS || expected.size() != 0 || commit_active) begin
      @(negedge clk);
      cycles++;
      if (cycles > TIMEOUT_CYCLES) begin
        report("watchdog expired");
        break;
      end

      // Outputs of this cycle
      if (second_due && !pass_valid) report("second pass of a group did not follow the first");
      second_due = 1'b0;
      if (pass_valid) begin
        if (expected.size() == 0) begin
          report("pass with none expected");
        end else begin
          check_pass(pass, expected[0]);
          if (pass.side.kind == PASS_TOKEN && pass.side.epoch == epoch_t'(commit_epoch) &&
              commit_active) begin
            tokens_seen++;
          end
          if (expected[0].pass.side.group_last) in_flight[expected[0].epoch]--;
          second_due = pass.side.group_first && !pass.side.group_last;
          void'(expected.pop_front());
        end
        passes_seen++;
      end
      passes_pushed += 32'(stat.passes);
      if (passes_pushed - passes_seen > peak_queued) peak_queued = passes_pushed - passes_seen;
      two_pass_counted += 32'(stat.two_pass);

      // Mid-run reset with the tables kept
      if (!reset_done && issued >= RECORDS / 2 && !commit_active) begin
        reset_done = 1'b1;
        issue_valid = 1'b0;
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        reset_state();
        continue;
      end

      // Traffic shape changes every 500 cycles. A burst of two-pass replays
      // pushes two passes per cycle and fills the pass FIFO.
      if (cycles % 500 == 0) begin
        burst = 1'b0;
        case ($urandom_range(
            0, 4
        ))
          0: rate = 100;
          1: rate = 90;
          2: rate = 50;
          3: begin
            rate  = 100;
            burst = 1'b1;
          end
          default: rate = 10;
        endcase
      end

      // Commits rewrite a slot once none of its records is in flight
      if (!commit_active && issued < RECORDS) begin
        for (int e = 0; e < EPOCHS; e++) begin
          if (!epoch_ready[e] && !commit_active) start_commit(e);
        end
        if (!commit_active && $urandom_range(0, 399) == 0)
          start_commit($urandom_range(0, EPOCHS - 1));
        if (commit_active) for (int i = 0; i < INSTANCES; i++) staging[i] = random_record();
      end
      if (commit_active && tokens_seen == INSTANCES) finish_commit();

      // Tokens of a started commit are issued even after the last record
      issue_valid = 1'b0;
      if (credits >= 2 && $urandom_range(1, 100) <= rate) begin
        token_turn = commit_active && tokens_issued < INSTANCES && in_flight[commit_epoch] == 0 &&
            ($urandom_range(0, 1) == 1 || issued >= RECORDS);
        epoch = issued < RECORDS ? ready_epoch() : -1;
        if (token_turn) begin
          record = random_issue(PASS_TOKEN, commit_epoch);
          record.side.token_index = inst_t'(tokens_issued);
          tokens_issued++;
          issue_valid = 1'b1;
        end else if (epoch >= 0) begin
          case ($urandom_range(
              0, 19
          ))
            0, 1, 2: record = random_issue(PASS_REPLAY, epoch);
            3:       record = random_issue(PASS_FINISH, epoch);
            default: record = random_issue(PASS_STEP, epoch);
          endcase
          if (burst) begin
            record = random_issue(PASS_REPLAY, epoch);
            record.side.group_mask |= 8'h1f << $urandom_range(0, 3);
          end
          issue_valid = 1'b1;
        end
        if (issue_valid) begin
          issue = record;
          expect_record(record, expected);
          in_flight[record.side.epoch]++;
          credits -= 2;
          issued++;
        end
      end

      if (rate == 100 && issued < RECORDS) begin
        full_rate_cycles++;
        full_rate_issues += 32'(issue_valid);
      end

      // Credits of this cycle count from the next one
      credits += int'(credit);
      if (credits > int'(DEPTH)) report($sformatf("credits %0d above the FIFO depth", credits));
    end

    repeat (20) @(negedge clk);
    if (pass_valid) report("pass after the last expected one");
    if (credits != int'(DEPTH)) report($sformatf("%0d of %0d credits returned", credits, DEPTH));
    if (passes_pushed != passes_seen) begin
      report($sformatf("stat counted %0d passes, %0d seen", passes_pushed, passes_seen));
    end
    if (two_pass_counted != expected_two_pass) begin
      report($sformatf(
             "stat counted %0d two-pass steps, %0d expected", two_pass_counted, expected_two_pass));
    end

    $display("tb_box: %0d records in %0d cycles, %0d clamped bounds", issued, cycles,
             clamped_bounds);
    $display("tb_box: selected per step 0..8: %p", selected_histogram);
    $display("tb_box: %0d issues in %0d full-rate cycles", full_rate_issues, full_rate_cycles);
    $display("tb_box: at most %0d of %0d passes queued", peak_queued, DEPTH);
    $display("tb_box: %0d steps with two unselected bounds, %0d equal, %0d close", floor_pairs,
             equal_floors, close_floors);
    if (equal_floors == 0 || close_floors == 0) report("no equal or close floor pair");

    // Bursts queue passes past the FIFO head, into its banks
    if (peak_queued <= DEPTH / 4) report($sformatf("FIFO held at most %0d passes", peak_queued));
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "tb_box failed");
    end
  end

endmodule
