// ============================================================================
// tb_xform.sv : chf_xform testbench with exact grid transform model
// ============================================================================

module tb_xform;
  import chf_pkg::*;

  localparam chf_cfg_t CFG = CHF_CFG;
  localparam int unsigned PASSES = 60000;
  localparam int unsigned EPOCHS = CFG.epoch_slots;
  localparam int unsigned TIMEOUT_CYCLES = 400000;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic        clk;
  logic        rst_n;
  logic        pass_valid;
  pass_t       pass;
  logic        grid_valid;
  grid_pass_t  grid;
  logic        token_valid;
  inst_t       token_index;
  xform_view_t token_view;

  chf_xform #(
      .CFG(CFG)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .pass_valid_i (pass_valid),
      .pass_i       (pass),
      .grid_valid_o (grid_valid),
      .grid_o       (grid),
      .token_valid_o(token_valid),
      .token_index_o(token_index),
      .token_view_i (token_view)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // Staging bank and lane table model
  // ==========================================================================

  typedef enum int {
    SHAPE_RANDOM,
    SHAPE_TRANSLATE,
    SHAPE_NEAR_IDENTITY
  } shape_e;

  inst_record_t staging      [ INSTANCES];
  shape_e       staging_shape[ INSTANCES];
  xform_view_t  table_model  [MAX_EPOCHS] [INSTANCES];
  shape_e       table_shape  [MAX_EPOCHS] [INSTANCES];

  // The copy answers a token index two cycles later, as the copy RAM of
  // chf_epoch does. Without a read its output is all ones.
  logic         copy_read_q;
  xform_view_t  copy_view_q;

  always_ff @(posedge clk) begin
    copy_read_q <= token_valid;
    copy_view_q <= xform_view(staging[token_index]);
    token_view  <= copy_read_q ? copy_view_q : '1;
  end

  function automatic int signed random_between(int signed low, int signed high);
    longint span;
    span = longint'(high) - longint'(low) + 1;
    return int'(longint'(low) + (longint'($urandom()) % span));
  endfunction

  // Translations that put G right on the edges of the grid
  function automatic fix_t edge_translation(logic [GRID_LOG2_W-1:0] log2);
    longint limit;
    limit = longint'(1) << (16 + int'(log2));
    case ($urandom_range(
        0, 15
    ))
      0: return -1;
      1: return 0;
      2: return fix_t'(limit - 1);
      3: return fix_t'(limit);
      4: return fix_t'(limit + longint'(random_between(-70000, 70000)));
      5: return fix_t'($urandom());
      default: return fix_t'(longint'($urandom()) % limit);
    endcase
  endfunction

  task automatic random_record(output inst_record_t record, output shape_e shape);
    for (int w = 0; w < 16; w++) record[32*w+:32] = $urandom();
    record.grid_log2_x = 3'($urandom_range(0, 7));
    record.grid_log2_y = 3'($urandom_range(0, 7));
    record.grid_log2_z = 3'($urandom_range(0, 7));
    case ($urandom_range(
        0, 3
    ))
      0: shape = SHAPE_RANDOM;
      1: shape = SHAPE_TRANSLATE;
      default: shape = SHAPE_NEAR_IDENTITY;
    endcase
    case (shape)
      SHAPE_TRANSLATE: begin
        {record.m00, record.m01, record.m02} = '0;
        {record.m10, record.m11, record.m12} = '0;
        {record.m20, record.m21, record.m22} = '0;
        record.translate_x = edge_translation(record.grid_log2_x);
        record.translate_y = edge_translation(record.grid_log2_y);
        record.translate_z = edge_translation(record.grid_log2_z);
      end
      SHAPE_NEAR_IDENTITY: begin
        record.m00 = coef_t'(1024 + random_between(-64, 64));
        record.m11 = coef_t'(1024 + random_between(-64, 64));
        record.m22 = coef_t'(1024 + random_between(-64, 64));
        record.m01 = coef_t'(random_between(-64, 64));
        record.m02 = coef_t'(random_between(-64, 64));
        record.m10 = coef_t'(random_between(-64, 64));
        record.m12 = coef_t'(random_between(-64, 64));
        record.m20 = coef_t'(random_between(-64, 64));
        record.m21 = coef_t'(random_between(-64, 64));
        record.translate_x = random_between(-(1 << 22), 1 << 22);
        record.translate_y = random_between(-(1 << 22), 1 << 22);
        record.translate_z = random_between(-(1 << 22), 1 << 22);
      end
      default: begin
        if ($urandom_range(0, 3) == 0) begin
          record.m00 = -16'sd32768;
          record.m11 = 16'sd32767;
          record.m22 = -16'sd32768;
        end
      end
    endcase
  endtask

  // ==========================================================================
  // Reference model
  // ==========================================================================

  typedef struct {
    grid_pass_t  pass;
    int unsigned cycle;
  } expect_t;

  int unsigned inside_count;
  int unsigned outside_count;
  int unsigned edge_count;

  function automatic grid_lane_t ref_lane(box_lane_t lane, xform_view_t view, fix_t px, fix_t py,
                                          fix_t pz);
    grid_lane_t  result;
    longint      m         [3] [3];
    longint      position  [3];
    longint      coordinate[3];
    longint      translate [3];
    int unsigned log2      [3];
    longint      brick     [3];
    longint      scaled    [3];
    longint      entry;

    m[0] = '{longint'(view.m00), longint'(view.m01), longint'(view.m02)};
    m[1] = '{longint'(view.m10), longint'(view.m11), longint'(view.m12)};
    m[2] = '{longint'(view.m20), longint'(view.m21), longint'(view.m22)};
    position = '{longint'(px), longint'(py), longint'(pz)};
    translate = '{
        longint'(view.translate_x),
        longint'(view.translate_y),
        longint'(view.translate_z)
    };
    log2 = '{int'(view.grid_log2_x), int'(view.grid_log2_y), int'(view.grid_log2_z)};

    result = '0;
    result.valid = lane.valid;
    result.cand = lane.cand;
    result.margin = lane.margin;
    result.dist_scale = lane.dist_scale;
    result.outside = 1'b0;
    for (int a = 0; a < 3; a++) begin
      coordinate[a] = ((m[a][0] * position[0] + m[a][1] * position[1] + m[a][2] * position[2]) >>> 10) +
          translate[a];
      if (coordinate[a] < 0 || coordinate[a] >= (longint'(1) << (16 + log2[a])))
        result.outside = 1'b1;
      if (lane.valid && (coordinate[a] == 0 || coordinate[a] == -1 ||
                         coordinate[a] == (longint'(1) << (16 + log2[a])) ||
                         coordinate[a] == (longint'(1) << (16 + log2[a])) - 1)) begin
        edge_count++;
      end
      brick[a]  = coordinate[a] >>> 16;
      scaled[a] = 7 * (coordinate[a] & 64'hffff);
    end
    entry = longint'(lane.ind_offset) + brick[0] + (brick[1] << log2[0]) +
        (brick[2] << (log2[0] + log2[1]));
    result.ind_index = IND_INDEX_W'(entry);
    result.cell_x = 3'(scaled[0] >>> 16);
    result.cell_y = 3'(scaled[1] >>> 16);
    result.cell_z = 3'(scaled[2] >>> 16);
    result.weight_x = 8'((scaled[0] >>> 8) & 255);
    result.weight_y = 8'((scaled[1] >>> 8) & 255);
    result.weight_z = 8'((scaled[2] >>> 8) & 255);
    if (lane.valid) begin
      if (result.outside) outside_count++;
      else inside_count++;
    end
    return result;
  endfunction

  function automatic grid_pass_t ref_pass(pass_t input_pass);
    grid_pass_t result;
    result.side  = input_pass.side;
    result.floor = input_pass.floor;
    for (int j = 0; j < LANES; j++) begin
      result.lane[j] = ref_lane(
          input_pass.lane[j],
          table_model[input_pass.side.epoch][input_pass.lane[j].inst],
          input_pass.pos_x,
          input_pass.pos_y,
          input_pass.pos_z
      );
    end
    return result;
  endfunction

  // ==========================================================================
  // Checker
  // ==========================================================================

  int unsigned errors;

  task automatic report(string what);
    errors++;
    if (errors <= 20) $display("ERROR %0t: %s", $time, what);
  endtask

  task automatic check_pass(grid_pass_t got, grid_pass_t want);
    if (got.side != want.side) report("side differs");
    if (got.floor != want.floor) report("floor differs");
    for (int j = 0; j < LANES; j++) begin
      grid_lane_t g;
      grid_lane_t w;
      g = got.lane[j];
      w = want.lane[j];
      if (g.valid != w.valid) begin
        report($sformatf("lane %0d: valid %b, want %b", j, g.valid, w.valid));
      end else if (w.valid) begin
        if (g.cand != w.cand || g.outside != w.outside ||
            g.margin != w.margin || g.dist_scale != w.dist_scale) begin
          report($sformatf(
                 "lane %0d: cand %0d outside %b margin %h, want cand %0d outside %b margin %h",
                 j,
                 g.cand,
                 g.outside,
                 g.margin,
                 w.cand,
                 w.outside,
                 w.margin
                 ));
        end else if (!w.outside && (g.ind_index != w.ind_index || g.cell_x != w.cell_x ||
                                    g.cell_y != w.cell_y || g.cell_z != w.cell_z ||
                                    g.weight_x != w.weight_x || g.weight_y != w.weight_y ||
                                    g.weight_z != w.weight_z)) begin
          report($sformatf(
                 "lane %0d: index %h cell %0d %0d %0d weight %0d %0d %0d, want index %h cell %0d %0d %0d weight %0d %0d %0d",
                 j,
                 g.ind_index,
                 g.cell_x,
                 g.cell_y,
                 g.cell_z,
                 g.weight_x,
                 g.weight_y,
                 g.weight_z,
                 w.ind_index,
                 w.cell_x,
                 w.cell_y,
                 w.cell_z,
                 w.weight_x,
                 w.weight_y,
                 w.weight_z
                 ));
        end
      end
    end
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  expect_t     expected      [         $];
  int unsigned sent;
  int unsigned cycles;
  int          latency;
  int unsigned in_flight     [MAX_EPOCHS];
  bit          epoch_ready   [MAX_EPOCHS];
  bit          commit_active;
  int unsigned commit_epoch;
  int unsigned tokens_sent;
  int unsigned tokens_seen;
  int unsigned rate;
  bit          reset_done;

  function automatic pass_t random_pass(pass_kind_e kind, int unsigned epoch);
    pass_t                result;
    logic        [1023:0] bits;
    int unsigned          aim;
    xform_view_t          view;
    longint               target;

    for (int w = 0; w < 32; w++) bits[32*w+:32] = $urandom();
    result = pass_t'(bits[$bits(pass_t)-1:0]);
    result.side.kind = kind;
    result.side.epoch = epoch_t'(epoch);
    for (int j = 0; j < LANES; j++) begin
      result.lane[j].valid = kind inside {PASS_STEP, PASS_REPLAY} && $urandom_range(0, 4) != 0;
    end

    // Positions are either wide random, moderate, or aimed into the grid of
    // the first lane's instance
    aim = $urandom_range(0, 7);
    if (aim == 0) return result;
    result.pos_x = random_between(-(1 << 22), 1 << 22);
    result.pos_y = random_between(-(1 << 22), 1 << 22);
    result.pos_z = random_between(-(1 << 22), 1 << 22);
    if (aim >= 4 && table_shape[epoch][result.lane[0].inst] == SHAPE_NEAR_IDENTITY) begin
      view = table_model[epoch][result.lane[0].inst];
      target = longint'($urandom()) % (longint'(1) << (16 + int'(view.grid_log2_x)));
      result.pos_x = fix_t'(target - longint'(view.translate_x));
      target = longint'($urandom()) % (longint'(1) << (16 + int'(view.grid_log2_y)));
      result.pos_y = fix_t'(target - longint'(view.translate_y));
      target = longint'($urandom()) % (longint'(1) << (16 + int'(view.grid_log2_z)));
      result.pos_z = fix_t'(target - longint'(view.translate_z));
    end
    return result;
  endfunction

  function automatic int ready_epoch();
    int choices[$];
    for (int e = 0; e < EPOCHS; e++) if (epoch_ready[e]) choices.push_back(e);
    if (choices.size() == 0) return -1;
    return choices[$urandom_range(0, choices.size()-1)];
  endfunction

  initial begin
    int    seed;
    int    epoch;
    bit    token_turn;
    pass_t stimulus;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    errors = 0;
    sent = 0;
    cycles = 0;
    latency = -1;
    rate = 100;
    commit_active = 1'b0;
    reset_done = 1'b0;
    inside_count = 0;
    outside_count = 0;
    edge_count = 0;
    for (int e = 0; e < MAX_EPOCHS; e++) begin
      epoch_ready[e] = 1'b0;
      in_flight[e]   = 0;
    end

    pass_valid = 1'b0;
    pass = '0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    while (sent < PASSES || expected.size() != 0 || commit_active) begin
      @(negedge clk);
      cycles++;
      if (cycles > TIMEOUT_CYCLES) begin
        report("watchdog expired");
        break;
      end

      // Outputs of this cycle
      if (grid_valid) begin
        if (expected.size() == 0) begin
          report("grid pass with none expected");
        end else begin
          check_pass(grid, expected[0].pass);
          if (latency < 0) latency = int'(cycles - expected[0].cycle);
          else if (int'(cycles - expected[0].cycle) != latency) begin
            report($sformatf("latency %0d after %0d before", cycles - expected[0].cycle, latency));
          end
          if (grid.side.kind == PASS_TOKEN && commit_active &&
              grid.side.epoch == epoch_t'(commit_epoch)) begin
            tokens_seen++;
          end
          in_flight[expected[0].pass.side.epoch]--;
          void'(expected.pop_front());
        end
      end

      // Mid-run reset with the tables kept
      if (!reset_done && sent >= PASSES / 2 && !commit_active) begin
        reset_done = 1'b1;
        pass_valid = 1'b0;
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        expected.delete();
        for (int e = 0; e < MAX_EPOCHS; e++) in_flight[e] = 0;
        continue;
      end

      if (cycles % 400 == 0) rate = ($urandom_range(0, 1) == 1) ? 100 : $urandom_range(5, 95);

      // Commits rewrite a slot once none of its passes is in flight
      if (!commit_active && sent < PASSES) begin
        for (int e = 0; e < EPOCHS; e++) begin
          if (!epoch_ready[e] && !commit_active) begin
            commit_active = 1'b1;
            commit_epoch  = e;
          end
        end
        if (!commit_active && $urandom_range(0, 299) == 0) begin
          commit_active = 1'b1;
          commit_epoch  = $urandom_range(0, EPOCHS - 1);
        end
        if (commit_active) begin
          epoch_ready[commit_epoch] = 1'b0;
          tokens_sent = 0;
          tokens_seen = 0;
          for (int i = 0; i < INSTANCES; i++) random_record(staging[i], staging_shape[i]);
        end
      end
      if (commit_active && tokens_seen == INSTANCES) begin
        for (int i = 0; i < INSTANCES; i++) begin
          table_model[commit_epoch][i] = xform_view(staging[i]);
          table_shape[commit_epoch][i] = staging_shape[i];
        end
        epoch_ready[commit_epoch] = 1'b1;
        commit_active = 1'b0;
      end

      pass_valid = 1'b0;
      if ($urandom_range(1, 100) <= rate) begin
        token_turn = commit_active && tokens_sent < INSTANCES && in_flight[commit_epoch] == 0 &&
            ($urandom_range(0, 1) == 1 || sent >= PASSES);
        epoch = sent < PASSES ? ready_epoch() : -1;
        if (token_turn) begin
          stimulus = random_pass(PASS_TOKEN, commit_epoch);
          stimulus.side.token_index = inst_t'(tokens_sent);
          tokens_sent++;
          pass_valid = 1'b1;
        end else if (epoch >= 0) begin
          case ($urandom_range(
              0, 9
          ))
            0: stimulus = random_pass(PASS_FINISH, epoch);
            1, 2: stimulus = random_pass(PASS_REPLAY, epoch);
            default: stimulus = random_pass(PASS_STEP, epoch);
          endcase
          pass_valid = 1'b1;
        end
        if (pass_valid) begin
          pass = stimulus;
          expected.push_back('{pass: ref_pass(stimulus), cycle: cycles});
          in_flight[stimulus.side.epoch]++;
          sent++;
        end
      end
    end

    repeat (20) @(negedge clk);
    if (grid_valid) report("grid pass after the last expected one");

    $display("tb_xform: %0d passes in %0d cycles, latency %0d", sent, cycles, latency);
    $display("tb_xform: %0d lanes inside, %0d outside, %0d coordinates on a grid edge",
             inside_count, outside_count, edge_count);
    if (errors == 0 && inside_count > 1000 && outside_count > 1000) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "tb_xform failed");
    end
  end

endmodule
