// ============================================================================
// chf_tests_basic.svh : registers, jobs, ring and ray numerics
// ============================================================================

// ============================================================================
// Registers and interrupt
// ============================================================================

class chf_regs_test extends chf_test;
  function new(string name);
    super.new(name);
    budget = 60000;
  endfunction

  // Bits outside the fields read as 0, ignored address bits are not compared
  task check_rw(bit [31:0] offset, bit [31:0] field, string what, bit [31:0] ignored = 0);
    bit [31:0] pattern;
    pattern = env.rng.next32();
    env.reg_write_ok(offset, pattern);
    env.reg_expect(offset, pattern & field, ~ignored, what);
    env.reg_write_ok(offset, ~pattern);
    env.reg_expect(offset, ~pattern & field, ~ignored, what);
    env.reg_write_ok(offset, 32'd0);
    env.reg_expect(offset, 32'd0, ~ignored, what);
  endtask

  task expect_refused_write(bit [31:0] offset, string what);
    bit [ 1:0] resp;
    bit [31:0] previous;
    bit [31:0] after;
    bit [ 1:0] read_resp;
    env.reg_read(offset, previous, read_resp);
    env.reg_write(offset, 32'hFFFF_FFFF, resp);
    if (resp != chf_pkg::AXI_SLVERR)
      tb_error($sformatf("%s write to %03h answered %0d, not SLVERR", what, offset, resp));
    env.reg_read(offset, after, read_resp);
    if (offset != REG_STATUS && offset != REG_STAT && previous != after)
      tb_error($sformatf("refused write changed %03h from %08h to %08h", offset, previous, after));
  endtask

  virtual task run();
    bit [31:0] value;
    bit [ 1:0] resp;
    bit        seen;
    bit        accepted;
    int        unmapped [$];

    // Identification and build
    env.read_config();
    env.reg_expect(REG_ID, CHF_ID_VALUE, '1, "ID");
    if (env.config_word[8:0] != 9'd256)
      tb_error($sformatf("CONFIG rays %0d", env.config_word[8:0]));
    if (env.config_word[12:9] != 4'd4)
      tb_error($sformatf("CONFIG sampler lanes %0d", env.config_word[12:9]));
    if (env.config_word[16:13] != 4'd8)
      tb_error($sformatf("CONFIG cache ways %0d", env.config_word[16:13]));
    if (env.config_word[21:17] != 5'd16)
      tb_error($sformatf("CONFIG MSHRs %0d", env.config_word[21:17]));
    if (env.config_word[24:22] != 3'd4)
      tb_error($sformatf("CONFIG epoch slots %0d", env.config_word[24:22]));
    if (env.config_word[31:27] != 0) tb_error("CONFIG reserved bits set");

    // Reset values
    env.reg_expect(REG_CONTROL, 0, '1, "CONTROL reset");
    env.reg_expect(REG_STATUS, 32'h1, '1, "STATUS reset");
    env.reg_expect(REG_RING_BASE, 0, '1, "RING_BASE reset");
    env.reg_expect(REG_RING_SIZE, 0, '1, "RING_SIZE reset");
    env.reg_expect(REG_RING_TAIL, 0, '1, "RING_TAIL reset");
    env.reg_expect(REG_RING_HEAD, 0, '1, "RING_HEAD reset");
    env.reg_expect(REG_ATLAS_BASE, 0, '1, "ATLAS_BASE reset");
    env.reg_expect(REG_EPOCH_CURRENT, 0, '1, "EPOCH_CURRENT reset");
    env.reg_expect(REG_EPOCH_RETIRED, 0, '1, "EPOCH_RETIRED reset");
    env.reg_expect(REG_ERROR_STATUS, 0, '1, "ERROR_STATUS reset");
    env.reg_expect(REG_IRQ_STATUS, 0, '1, "IRQ_STATUS reset");
    env.reg_expect(REG_IRQ_ENABLE, 0, '1, "IRQ_ENABLE reset");
    for (bit [31:0] offset = REG_K; offset <= REG_IND_INVAL_LINES; offset += 4)
      env.reg_expect(offset, 0, '1, "scalar reset");
    for (int i = 0; i < 16; i++) env.reg_expect(REG_INVAL + 32'(4 * i), 0, '1, "INVAL reset");
    for (int i = 0; i < 14; i++) env.reg_expect(REG_STAT + 32'(4 * i), 0, '1, "STAT reset");
    for (int i = 0; i < 256; i++)
      env.reg_expect(REG_INSTANCE + 32'(4 * i), 0, '1, "INSTANCE reset");
    if (env.tb.irq !== 1'b0) tb_error("irq_o high after reset");

    // Write-only registers read as zero
    env.reg_read(REG_COMMIT, value, resp);
    if (resp != chf_pkg::AXI_OKAY || value != 0) tb_error("COMMIT read is not 0 with OKAY");
    env.reg_read(REG_ABORT, value, resp);
    if (resp != chf_pkg::AXI_OKAY || value != 0) tb_error("ABORT read is not 0 with OKAY");
    env.reg_read(REG_STAT_CLEAR, value, resp);
    if (resp != chf_pkg::AXI_OKAY || value != 0) tb_error("STAT_CLEAR read is not 0 with OKAY");

    // Read-write fields
    check_rw(REG_RING_BASE, 32'hFFFF_FFE0, "RING_BASE", 32'h1F);
    env.reg_write_ok(REG_RING_SIZE, 32'd16);
    env.reg_expect(REG_RING_SIZE, 32'd16, '1, "RING_SIZE");
    env.reg_write_ok(REG_RING_TAIL, 32'h0000_A5C3);
    env.reg_expect(REG_RING_TAIL, 32'h0000_A5C3, '1, "RING_TAIL");
    env.reg_write_ok(REG_RING_TAIL, 32'd0);
    env.reg_expect(REG_RING_TAIL, 32'd0, '1, "RING_TAIL");
    env.reg_write_ok(REG_CONTROL, 32'd1);
    env.reg_expect(REG_CONTROL, 32'd1, '1, "CONTROL");
    env.reg_write_ok(REG_CONTROL, 32'd0);
    env.reg_expect(REG_CONTROL, 32'd0, '1, "CONTROL");
    env.reg_write_ok(REG_RING_SIZE, 32'd5);
    env.reg_expect(REG_RING_SIZE, 32'd5, '1, "RING_SIZE");
    env.reg_write_ok(REG_RING_SIZE, 32'd0);
    check_rw(REG_ATLAS_BASE, 32'hFFFF_FE00, "ATLAS_BASE", 32'h1FF);
    check_rw(REG_IRQ_ENABLE, 32'h7, "IRQ_ENABLE");
    check_rw(REG_K, 32'hFFFF, "K");
    check_rw(REG_EPSILON, 32'hFFFF, "EPSILON");
    check_rw(REG_STEP_LIMIT, 32'hFFFF, "STEP_LIMIT");
    check_rw(REG_STEP_SCALE, 32'hFFFF, "STEP_SCALE");
    check_rw(REG_BLEND_RADIUS, '1, "BLEND_RADIUS");
    check_rw(REG_BLEND_FACTOR, '1, "BLEND_FACTOR");
    check_rw(REG_IND_BASE, 32'hFFFF_FFFE, "IND_BASE", 32'h1);
    env.reg_write_ok(REG_INST_COUNT, 32'd16);
    env.reg_expect(REG_INST_COUNT, 32'd16, '1, "INST_COUNT");
    env.reg_write_ok(REG_INST_COUNT, 32'd0);
    check_rw(REG_IND_INVAL_BASE, 32'hFFFF_FFE0, "IND_INVAL_BASE", 32'h1F);
    check_rw(REG_IND_INVAL_LINES, 32'hFFFF, "IND_INVAL_LINES");
    for (int i = 0; i < 16; i++) check_rw(REG_INVAL + 32'(4 * i), 32'h8000_7FFF, "INVAL");
    for (int n = 0; n < 16; n++)
      for (int w = 0; w < 16; w++)
        if (env.rng.chance(25) || n == 0 || n == 15)
          check_rw(REG_INSTANCE + 32'(64 * n + 4 * w), (w == 12) ? 32'h01FF_FFFF : '1, "INSTANCE");

    // Read-only registers refuse writes
    expect_refused_write(REG_ID, "ID");
    expect_refused_write(REG_CONFIG, "CONFIG");
    expect_refused_write(REG_STATUS, "STATUS");
    expect_refused_write(REG_RING_HEAD, "RING_HEAD");
    expect_refused_write(REG_EPOCH_CURRENT, "EPOCH_CURRENT");
    expect_refused_write(REG_EPOCH_RETIRED, "EPOCH_RETIRED");
    for (int i = 0; i < 14; i++) expect_refused_write(REG_STAT + 32'(4 * i), "STAT");

    // Unmapped offsets
    unmapped = '{32'h068, 32'h06C, 32'h07C, 32'h0C0, 32'h0FC, 32'h138, 32'h140, 32'h200, 32'h3FC};
    foreach (unmapped[i]) begin
      env.reg_write(32'(unmapped[i]), 32'h1234_5678, resp);
      if (resp != chf_pkg::AXI_SLVERR)
        tb_error($sformatf("unmapped write to %03h answered %0d", unmapped[i], resp));
      env.reg_read(32'(unmapped[i]), value, resp);
      if (resp != chf_pkg::AXI_SLVERR || value != 0)
        tb_error($sformatf("unmapped read of %03h answered %0d with %08h", unmapped[i], resp, value
                 ));
    end
    env.reg_expect(REG_ERROR_STATUS, 32'h200, '1, "ERROR_STATUS after refused and unmapped writes");

    // The map repeats every 4 KB
    env.reg_expect(32'h0000_1000, CHF_ID_VALUE, '1, "ID through its 4 KB alias");
    env.reg_expect(32'hFFFF_F004, env.config_word, '1, "CONFIG through its 4 KB alias");

    // Instance counts above 16 are stored as 16
    env.reg_write_ok(REG_INST_COUNT, 32'd23);
    env.reg_expect(REG_INST_COUNT, 32'd16, '1, "INST_COUNT written with 23");
    env.reg_write_ok(REG_INST_COUNT, 32'd0);

    // Clear whatever the refused writes set before the RW1C checks
    env.reg_write_ok(REG_ERROR_STATUS, 32'h3FF);
    env.reg_write_ok(REG_IRQ_STATUS, 32'h7);
    env.reg_expect(REG_ERROR_STATUS, 0, '1, "ERROR_STATUS after clear");
    env.reg_expect(REG_IRQ_STATUS, 0, '1, "IRQ_STATUS after clear");

    // Refused staging write sets ERROR_STATUS bit 9 and IRQ_STATUS.ERROR
    env.reg_write_ok(REG_IRQ_ENABLE, 32'h4);
    env.commit(accepted);
    if (!accepted) tb_error("first COMMIT refused");
    env.reg_write(REG_K, 32'h0000_0777, resp);
    env.reg_read_value(REG_STATUS, value);
    if (resp == chf_pkg::AXI_OKAY && value[STATUS_STAGING_BUSY])
      tb_error("staging write accepted while STAGING_BUSY is set");
    env.wait_staging_free();
    env.reg_expect(REG_EPOCH_CURRENT, 32'd1, 32'hFF, "EPOCH_CURRENT after first COMMIT");
    if (resp == chf_pkg::AXI_SLVERR) begin
      env.reg_expect(REG_ERROR_STATUS, 32'h200, 32'h200, "ERROR_STATUS after refused write");
      env.reg_expect(REG_IRQ_STATUS, 32'h4, 32'h4, "IRQ_STATUS after refused write");
      env.irq.wait_level(1, 20, seen);
      if (!seen) tb_error("irq_o low with IRQ_STATUS.ERROR enabled");

      // Zero writes leave RW1C bits, ones clear them
      env.reg_write_ok(REG_ERROR_STATUS, 32'h0);
      env.reg_expect(REG_ERROR_STATUS, 32'h200, 32'h200, "ERROR_STATUS after zero write");
      env.reg_write_ok(REG_ERROR_STATUS, 32'h200);
      env.reg_expect(REG_ERROR_STATUS, 0, '1, "ERROR_STATUS after clear");
      env.reg_write_ok(REG_IRQ_STATUS, 32'h4);
      env.reg_expect(REG_IRQ_STATUS, 0, 32'h4, "IRQ_STATUS after clear");
      env.irq.wait_level(0, 20, seen);
      if (!seen) tb_error("irq_o stays high after IRQ_STATUS clear");
    end else begin
      tb_info("STAGING_BUSY had cleared before the probe write; refusal not exercised here");
    end
    env.reg_write_ok(REG_IRQ_ENABLE, 32'h0);
    env.reg_write_ok(REG_ERROR_STATUS, 32'h3FF);
    env.reg_write_ok(REG_IRQ_STATUS, 32'h7);
    env.irq_error_cleared = 1;
    env.allowed_errors    = 10'h3FF;

    // Statistics clear
    env.reg_write_ok(REG_STAT_CLEAR, 32'h1);
    // COMMIT_WAIT keeps counting, because no ray has been admitted under epoch 1
    for (int i = 0; i < 13; i++) env.reg_expect(REG_STAT + 32'(4 * i), 0, '1, "STAT after clear");
  endtask
endclass

class chf_irq_test extends chf_test;
  function new(string name);
    super.new(name);
    budget = 200000;
  endfunction

  virtual task run();
    chf_job        job;
    chf_job        jobs  [$];
    bit            seen;
    bit     [31:0] value;

    // Job done without enable leaves irq_o low
    setup_scene(6);
    env.reg_write_ok(REG_IRQ_ENABLE, 32'h0);
    env.reg_write_ok(REG_IRQ_STATUS, 32'h7);
    job = scene_job(12);
    jobs.push_back(job);
    run_jobs(jobs);
    env.reg_expect(REG_IRQ_STATUS, 32'h1, 32'h1, "IRQ_STATUS.JOB_DONE after a job");
    if (env.irq.level) tb_error("irq_o high with IRQ_ENABLE clear");

    // Level follows enable and clear
    env.reg_write_ok(REG_IRQ_ENABLE, 32'h1);
    env.irq.wait_level(1, 20, seen);
    if (!seen) tb_error("irq_o low with JOB_DONE set and enabled");
    env.reg_write_ok(REG_IRQ_STATUS, 32'h1);
    env.irq.wait_level(0, 20, seen);
    if (!seen) tb_error("irq_o high after JOB_DONE cleared");

    // Rise only after the status write's response
    env.irq.clear();
    job = scene_job(20);
    env.submit(job);
    env.wait_done();
    env.irq.wait_level(1, 200, seen);
    if (!seen) tb_error("no interrupt for the second job");
    else if (env.irq.first_rise <= job.status_b)
      tb_error($sformatf(
               "irq_o rose at %0d, status response at %0d", env.irq.first_rise, job.status_b));
    env.reg_write_ok(REG_IRQ_STATUS, 32'h1);

    // Epoch retirement
    env.reg_write_ok(REG_IRQ_ENABLE, 32'h2);
    env.commit_now();
    env.irq.wait_level(1, 2000, seen);
    if (!seen) tb_error("no interrupt for the retirement of epoch 1");
    env.reg_expect(REG_IRQ_STATUS, 32'h2, 32'h2, "IRQ_STATUS.EPOCH_RETIRED");
    env.reg_expect(REG_EPOCH_RETIRED, 32'h101, 32'h1FF, "EPOCH_RETIRED after the second commit");
    env.poll_retired_register();
    env.reg_write_ok(REG_IRQ_STATUS, 32'h2);
    env.irq.wait_level(0, 20, seen);
    if (!seen) tb_error("irq_o high after EPOCH_RETIRED cleared");

    // Error interrupt from a bad list
    env.reg_write_ok(REG_IRQ_ENABLE, 32'h4);
    job = scene_job(4);
    env.scene.write_list(job.list_address(2), 9, '{0, 1, 2});
    env.submit(job);
    env.wait_done();
    env.irq.wait_level(1, 200, seen);
    if (!seen) tb_error("no interrupt for a BAD_LIST error");
    env.reg_read_value(REG_IRQ_STATUS, value);
    if (!value[IRQ_ERROR]) tb_error("IRQ_STATUS.ERROR clear after a BAD_LIST ray");
  endtask
endclass

// ============================================================================
// Jobs and ring
// ============================================================================

class chf_jobs_test extends chf_test;
  int counts[$];
  int ring_log2;
  int max_candidates;

  function new(string name);
    super.new(name);
    ring_log2      = 4;
    max_candidates = 8;
    case (name)
      "single_job": counts = '{32};
      "multi_job":  counts = '{16, 0, 24, 1, 40, 8};
      "ring_wrap": begin
        counts    = '{6, 9, 4, 12, 7, 5, 10, 3, 8, 6, 11};
        ring_log2 = 2;
      end
      "ring_pair": begin
        counts    = '{5, 8, 3, 6, 4, 7};
        ring_log2 = 1;
      end
      default: counts = '{16};
    endcase
    budget = 400000;
  endfunction

  virtual task run();
    setup_scene(8, 2, 1, 48, ring_log2);
    if (name inside {"ring_wrap", "ring_pair"}) begin
      // Posted one at a time so that RING_TAIL wraps while jobs run
      env.enable(1);
      foreach (counts[i]) begin
        chf_job job;
        job = scene_job(counts[i], max_candidates);
        env.submit(job);
      end
      env.wait_done();
      require(env.sb.jobs.size() > 2 * env.ring.entries(), "two ring wraps");
    end else begin
      chf_job jobs[$];
      foreach (counts[i]) jobs.push_back(scene_job(counts[i], max_candidates));
      run_jobs(jobs);
    end
  endtask
endclass

class chf_ring_enable_test extends chf_test;
  function new(string name);
    super.new(name);
    budget = 200000;
  endfunction

  virtual task run();
    chf_job jobs[$];
    setup_scene(6);
    jobs.push_back(scene_job(10));
    jobs.push_back(scene_job(10));
    foreach (jobs[i]) env.post(jobs[i]);
    env.advance_tail();
    env.axi.clear_observations();
    env.wait_cycles(3000);
    if (env.axi.reads_accepted != 0 || env.axi.writes_done != 0)
      tb_error($sformatf(
               "%0d reads and %0d writes with CONTROL.ENABLE clear",
               env.axi.reads_accepted,
               env.axi.writes_done
               ));
    env.enable(1);
    env.wait_done();

    // Clearing ENABLE with jobs in flight lets fetched jobs finish
    jobs.delete();
    for (int i = 0; i < 3; i++) jobs.push_back(scene_job(24));
    foreach (jobs[i]) env.post(jobs[i]);
    env.advance_tail();
    env.wait_cycles(400);
    env.enable(0);
    env.wait_cycles(4000);
    env.poll_head();
    env.enable(1);
    env.wait_done();
  endtask
endclass

// ============================================================================
// Candidates and numerics
// ============================================================================

class chf_cand_counts_test extends chf_test;
  function new(string name);
    super.new(name);
    budget = 400000;
  endfunction

  virtual task run();
    chf_job jobs[$];
    chf_job job;
    setup_scene(12);
    job = env.new_job(9 * 6, env.epochs.current_seq());
    for (int i = 0; i < int'(job.count); i++) env.gen_scene_ray(job, i, i / 6, i / 6);
    jobs.push_back(job);
    run_jobs(jobs);
    for (int c = 0; c <= 8; c++) begin
      bit found;
      found = 0;
      foreach (job.predicted[i]) if (job.predicted[i].count == c) found = 1;
      require(found, $sformatf("a list of %0d candidates", c));
    end
  endtask
endclass

// Seven instances share one asset, so their lanes read one brick's sub-banks
class chf_split_replay_test extends chf_test;
  function new(string name);
    super.new(name);
    budget = 400000;
  endfunction

  virtual task run();
    chf_asset        asset;
    chf_asset        other;
    chf_job          jobs        [ $];
    chf_job          job;
    bit       [31:0] stats_before[14];
    bit       [31:0] stats_after [14];
    bit              two_pass;
    bit              single;

    env.standard_setup();
    asset = env.scene.bake_one(SHAPE_SPHERE, 0.9, 0.0, 0.0, 1, 1, 1);
    other = env.scene.bake_one(SHAPE_BOX, 0.5, 0.6, 0.4, 1, 1, 1);
    for (int n = 0; n < 7; n++)
      void'(env.scene.place(
          (n == 3) ? other : asset,
          16.0 + 0.35 * n,
          16.0 - 0.2 * n,
          16.0 + 0.15 * n,
          0.5,
          0.25 * n,
          0.98
      ));
    void'(env.scene.place(asset, 30.0, 16.0, 16.0, 0.5, 0.0, 0.9));
    env.load_instances();
    default_params(40);
    env.commit_now();

    job = env.new_job(48, env.epochs.current_seq());
    for (int i = 0; i < int'(job.count); i++) begin
      real origin[3];
      real direction[3];
      int list[$];
      origin    = '{16.0 + env.rng.uniform(-9.0, 9.0), 16.0 + env.rng.uniform(-9.0, 9.0), 5.0};
      direction = '{16.5 - origin[0] + env.rng.uniform(-0.8, 0.8), 15.5 - origin[1], 11.0};
      env.scene.write_ray(job.ray_address(i), origin, direction, 0.1, 24.0, 32'(i));
      list.delete();
      if (i % 4 == 3) list.push_back(env.rng.range(0, 7));
      else for (int n = 0; n < 7; n++) list.push_back(n);
      env.scene.write_list(job.list_address(i), list.size(), list);
    end
    jobs.push_back(job);
    if (env.stats) env.read_stats(stats_before);
    run_jobs(jobs);
    if (env.stats) begin
      env.read_stats(stats_after);
      tb_info($sformatf(
              "TWO_PASS %0d REPLAYS %0d CONFLICTS %0d",
              stats_after[3] - stats_before[3],
              stats_after[4] - stats_before[4],
              stats_after[9] - stats_before[9]
              ));
      if (stats_after[4] == stats_before[4])
        tb_info("no replay counted; the sub-bank collision was not hit");
    end
    two_pass = 0;
    single   = 0;
    foreach (job.predicted[i]) begin
      if (job.predicted[i].two_pass_steps > 0) two_pass = 1;
      if (job.predicted[i].count == 1 && job.predicted[i].selected_hist[1] > 0) single = 1;
    end
    require(two_pass, "a step with more than four selected candidates");
    require(single, "a one-candidate step with its candidate selected");
  endtask
endclass

class chf_numeric_test extends chf_test;
  function new(string name);
    super.new(name);
    budget = 300000;
  endfunction

  task inside_start();
    chf_job jobs[$];
    chf_job job;
    bit     hit;
    setup_scene(6, 2, 0);
    job = env.new_job(24, env.epochs.current_seq());
    for (int i = 0; i < 24; i++) begin
      if (i % 2 == 0) begin
        chf_placement inst;
        real          origin   [3];
        real          direction[3];
        int           list     [$];
        inst      = env.scene.instances[(i/2)%env.scene.instances.size()];
        origin    = '{inst.center[0] + 0.1, inst.center[1] - 0.05, inst.center[2]};
        direction = '{env.rng.uniform(-1.0, 1.0), env.rng.uniform(-1.0, 1.0), 0.7};
        env.scene.write_ray(job.ray_address(i), origin, direction, 0.0, 10.0, 32'(i));
        list = '{(i / 2) % env.scene.instances.size()};
        env.scene.write_list(job.list_address(i), 1, list);
      end else begin
        env.gen_scene_ray(job, i, 8);
      end
    end
    jobs.push_back(job);
    run_jobs(jobs);
    hit = 0;
    foreach (job.predicted[i]) if (job.predicted[i].inside_start) hit = 1;
    require(hit, "a ray that starts inside geometry");
  endtask

  // Receding from a box face at 30 degrees with the box as the floor
  task grazing();
    chf_asset asset;
    chf_job   jobs  [$];
    chf_job   job;
    bit       hit;
    env.standard_setup();
    asset = env.scene.bake_one(SHAPE_BOX, 1.5, 1.5, 1.5, 2, 2, 2);
    void'(env.scene.place(asset, 20.0, 20.0, 20.0, 0.5, 0.0, 0.0));
    void'(env.scene.place(asset, 40.0, 20.0, 20.0, 0.5, 0.0, 0.5));
    env.load_instances();
    env.set_params(16'd1024, 16'd200, 16'd24, 16'd32768);
    env.commit_now();
    job = env.new_job(24, env.epochs.current_seq());
    for (int i = 0; i < 24; i++) begin
      real origin[3];
      real direction[3];
      real angle;
      int list[$];
      angle     = 0.35 + 0.03 * i;
      origin    = '{20.0 + env.scene.instances[0].half_world[0] + 0.2 + 0.05 * (i % 5), 18.0, 20.0};
      direction = '{$sin(angle), $cos(angle), 0.0};
      env.scene.write_ray(job.ray_address(i), origin, direction, 0.0, 12.0, 32'(i));
      list = (i % 3 == 0) ? '{0, 1} : '{0};
      env.scene.write_list(job.list_address(i), list.size(), list);
    end
    jobs.push_back(job);
    run_jobs(jobs);
    hit = 0;
    foreach (job.predicted[i]) if (job.predicted[i].grazing) hit = 1;
    require(hit, "a grazing step with t - y <= 0");
  endtask

  // Along the torus axis: a tight box bound, then the hole's wide sample
  task torus_hole();
    chf_asset asset;
    chf_job   jobs  [$];
    chf_job   job;
    bit       hit;
    env.standard_setup();
    asset = env.scene.bake_one(SHAPE_TORUS, 1.3, 0.45, 0.0, 2, 2, 2);
    void'(env.scene.place(asset, 20.0, 20.0, 20.0, 0.5, 0.0, 0.8));
    void'(env.scene.place(asset, 20.0, 20.0, 32.0, 0.5, 0.3, 0.5));
    env.load_instances();
    env.set_params(16'd1024, 16'd100, 16'd48, 16'd32768);
    env.commit_now();
    job = env.new_job(16, env.epochs.current_seq());
    for (int i = 0; i < 16; i++) begin
      real origin[3];
      real direction[3];
      int list[$];
      origin    = '{20.0 + 0.05 * (i % 4), 20.0 - 0.04 * (i / 4), 8.0};
      direction = '{0.002 * i, 0.0, 1.0};
      env.scene.write_ray(job.ray_address(i), origin, direction, 0.0, 30.0, 32'(i));
      list = '{0, 1};
      env.scene.write_list(job.list_address(i), 2, list);
    end
    jobs.push_back(job);
    run_jobs(jobs);
    hit = 0;
    foreach (job.predicted[i]) if (job.predicted[i].wide_step) hit = 1;
    require(hit, "a step with d >= 2 * d_prev");
  endtask

  task empty_interval();
    chf_job jobs  [$];
    chf_job job;
    int     empty;
    setup_scene(6);
    job = scene_job(24);
    for (int i = 0; i < 24; i += 3) begin
      bit [255:0] beat;
      beat = env.mem.read_beat(job.ray_address(i));
      if (i % 2 == 0) begin
        beat[223:192] = beat[191:160];
      end else begin
        beat[191:160] = beat[191:160] | 32'h0001_0000;
        beat[223:192] = beat[191:160] - 32'd1;
      end
      env.mem.write_beat(job.ray_address(i), beat);
    end
    jobs.push_back(job);
    run_jobs(jobs);
    empty = 0;
    foreach (job.predicted[i]) if (job.predicted[i].status == ST_EMPTY) empty++;
    require(empty >= 8, "EMPTY rays");
  endtask

  task step_limit();
    chf_job jobs    [$];
    chf_job first;
    chf_job second;
    int     limited;
    env.standard_setup();
    env.build_random_scene(8);
    env.load_instances();
    env.set_params(16'd1024, 16'd100, 16'd3, 16'd16384);
    env.commit_now();
    first = scene_job(24);
    env.submit(first);
    env.reg_write_ok(REG_STEP_LIMIT, 32'd0);
    env.commit_now();
    second = scene_job(16);
    env.submit(second);
    env.enable(1);
    env.wait_done();
    limited = 0;
    foreach (first.predicted[i])
      if (first.predicted[i].status == ST_STEP_LIMIT && first.predicted[i].steps == 3) limited++;
    foreach (second.predicted[i])
      if (second.predicted[i].status == ST_STEP_LIMIT && second.predicted[i].steps == 1) limited++;
    require(limited >= 8, "STEP_LIMIT at 3 and at a limit of 0");
  endtask

  task bad_list();
    chf_job jobs[$];
    chf_job job;
    int     bad;
    setup_scene(5);
    job = scene_job(24);
    env.scene.write_list(job.list_address(0), 9, '{0, 1, 2, 3, 4, 0, 1, 2});
    env.scene.write_list(job.list_address(3), 200, '{0});
    env.scene.write_list(job.list_address(6), 3, '{0, 5, 1});
    env.scene.write_list(job.list_address(9), 1, '{15});
    env.scene.write_list(job.list_address(12), 8, '{0, 1, 2, 3, 4, 0, 1, 255});
    env.scene.write_list(job.list_address(15), 2, '{1, 2, 200, 201, 202, 203, 204, 205});
    env.scene.write_list(job.list_address(18), 0, '{255, 255, 255});
    jobs.push_back(job);
    run_jobs(jobs);
    bad = 0;
    foreach (job.predicted[i]) if (job.predicted[i].status == ST_BAD_LIST) bad++;
    require(bad == 5, "five BAD_LIST rays");
  endtask

  virtual task run();
    case (name)
      "inside_start":   inside_start();
      "grazing":        grazing();
      "torus_hole":     torus_hole();
      "empty_interval": empty_interval();
      "step_limit":     step_limit();
      "bad_list":       bad_list();
      default:          tb_error($sformatf("no numeric case %s", name));
    endcase
  endtask
endclass

// ============================================================================
// Random traffic
// ============================================================================

class chf_random_test extends chf_test;
  function new(string name);
    super.new(name);
    budget = 900000;
  endfunction

  task random_knobs();
    int mode;
    mode = env.rng.range(0, 4);
    if ($test$plusargs("bp")) mode = 4;
    env.axi.random_latency = env.rng.chance(50);
    env.axi.latency_min    = 8;
    env.axi.latency_max    = 300;
    env.axi.reorder        = env.rng.chance(60);
    env.axi.interleave     = env.axi.reorder && env.rng.chance(50);
    if (mode >= 2) begin
      env.axi.ar_ready_pct = env.rng.range(40, 95);
      env.axi.r_valid_pct  = env.rng.range(40, 95);
      env.axi.aw_ready_pct = env.rng.range(30, 95);
      env.axi.w_ready_pct  = env.rng.range(30, 95);
      env.axi.b_valid_pct  = env.rng.range(30, 95);
      env.axi.b_latency    = env.rng.range(1, 20);
      env.axi.b_latency_max = env.axi.b_latency + env.rng.range(0, 100);
      cover_hit(COVER_BACKPRESS, BP_READY);
      cover_hit(COVER_BACKPRESS, BP_R_GAPS);
      cover_hit(COVER_BACKPRESS, BP_B_DELAY);
    end
    if (mode == 4) begin
      env.axi.hold_period = 6000;
      env.axi.hold_length = 1000;
      cover_hit(COVER_BACKPRESS, BP_HOLD);
    end
    if (env.axi.reorder) cover_hit(COVER_BACKPRESS, BP_REORDER);
    if (env.axi.interleave) cover_hit(COVER_BACKPRESS, BP_INTERLEAVE);
    if (env.axi.random_latency) cover_hit(COVER_BACKPRESS, BP_LATENCY);
    env.axil.stagger_max = env.rng.range(0, 3);
    env.axil.ready_pct   = env.rng.range(50, 100);
    tb_info($sformatf(
            "random knobs: mode %0d latency %0d-%0d reorder %0d interleave %0d",
            mode,
            env.axi.random_latency ? env.axi.latency_min : env.axi.read_latency,
            env.axi.random_latency ? env.axi.latency_max : env.axi.read_latency,
            env.axi.reorder,
            env.axi.interleave
            ));
  endtask

  virtual task run();
    chf_job jobs      [$];
    int     job_total;
    random_knobs();
    env.standard_setup(env.rng.range(2, 5));
    env.build_random_scene(env.rng.range(4, 16), env.rng.range(1, 2), env.rng.chance(70));
    env.load_instances();
    env.set_params(16'(env.rng.range(256, 4096)), 16'(env.rng.range(30, 800)), 16'(env.rng.range(
                   8, 64)), 16'(env.rng.range(16000, 32768)));
    if (env.rng.chance(60)) env.set_blend(env.rng.uniform(0.05, 0.6));
    env.commit_now();
    job_total = env.rng.range(3, 6);
    env.enable(1);
    for (int j = 0; j < job_total; j++) begin
      chf_job job;
      job = scene_job(env.rng.range(0, 64), env.rng.range(1, 8));
      for (int i = 0; i < int'(job.count); i++) begin
        bit [255:0] beat;
        if (!env.rng.chance(4)) continue;
        beat = env.mem.read_beat(job.ray_address(i));
        beat[223:192] = beat[191:160] - 32'(env.rng.range(0, 1));
        env.mem.write_beat(job.ray_address(i), beat);
      end
      env.submit(job);
      if (env.rng.chance(30)) env.wait_cycles(env.rng.range(0, 2000));
    end
    env.wait_done();
  endtask
endclass

class chf_stats_test extends chf_test;
  function new(string name);
    super.new(name);
    budget = 300000;
  endfunction

  virtual task run();
    chf_job    jobs[$];
    bit [31:0] values[14];
    longint    steps;
    longint    rays;
    setup_scene(8);
    env.reg_write_ok(REG_STAT_CLEAR, 32'h1);
    env.reg_write_ok(REG_K, 32'd1200);
    env.commit_now();
    for (int j = 0; j < 3; j++) jobs.push_back(scene_job(20));
    run_jobs(jobs);
    env.read_stats(values);
    steps = 0;
    rays  = 0;
    foreach (jobs[j])
      foreach (jobs[j].predicted[i]) begin
        rays++;
        steps += longint'(jobs[j].predicted[i].steps);
      end
    if (!env.stats) begin
      foreach (values[i])
      if (values[i] != 0)
        tb_error($sformatf("stripped build: %s reads %0d", stat_name(i), values[i]));
      tb_info("statistics counters are absent in this build");
      return;
    end
    for (int i = 0; i < 14; i++) tb_info($sformatf("%s = %0d", stat_name(i), values[i]));
    if (longint'(values[10]) != rays)
      tb_error($sformatf("RAYS %0d, results %0d", values[10], rays));
    if (longint'(values[12]) != rays)
      tb_error($sformatf("ADMITS %0d, admitted rays %0d", values[12], rays));
    if (longint'(values[1]) != steps)
      tb_error($sformatf("STEPS %0d, model steps %0d", values[1], steps));
    if (values[7] > values[6]) tb_error("HITS above LOOKUPS");
    if (values[0] == 0) tb_error("CYCLES is 0 after a run");
    if (values[11] == 0) tb_error("FILLS is 0 after a cold run");
    if (values[2] < values[1]) tb_error("fewer PASSES than STEPS");
    if (values[5] == 0) tb_error("TOKENS is 0 after a commit");
    env.reg_write_ok(REG_STAT_CLEAR, 32'h1);
    env.read_stats(values);
    foreach (values[i])
      if (values[i] != 0 && i != 0)
        tb_error($sformatf("%s reads %0d after STAT_CLEAR", stat_name(i), values[i]));
  endtask
endclass

function automatic chf_test create_basic_test(string name);
  case (name)
    "regs": begin
      chf_regs_test test;
      test = new(name);
      return test;
    end
    "irq": begin
      chf_irq_test test;
      test = new(name);
      return test;
    end
    "single_job", "multi_job", "ring_wrap", "ring_pair": begin
      chf_jobs_test test;
      test = new(name);
      return test;
    end
    "ring_enable": begin
      chf_ring_enable_test test;
      test = new(name);
      return test;
    end
    "cand_counts": begin
      chf_cand_counts_test test;
      test = new(name);
      return test;
    end
    "split_replay": begin
      chf_split_replay_test test;
      test = new(name);
      return test;
    end
    "inside_start", "grazing", "torus_hole", "empty_interval", "step_limit", "bad_list": begin
      chf_numeric_test test;
      test = new(name);
      return test;
    end
    "random": begin
      chf_random_test test;
      test = new(name);
      return test;
    end
    "stats": begin
      chf_stats_test test;
      test = new(name);
      return test;
    end
    default: return null;
  endcase
endfunction
