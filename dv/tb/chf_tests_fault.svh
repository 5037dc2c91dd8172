// ============================================================================
// chf_tests_fault.svh : back-pressure, reset, memory errors and misses
// ============================================================================

class chf_fault_test extends chf_test;
  function new(string name);
    super.new(name);
    budget = 600000;
  endfunction

  // ==========================================================================
  // Back-pressure
  // ==========================================================================

  task backpressure();
    chf_job jobs[$];
    env.axi.random_latency = 1;
    env.axi.latency_min    = 10;
    env.axi.latency_max    = 500;
    env.axi.reorder        = 1;
    env.axi.interleave     = 1;
    env.axi.ar_ready_pct   = 40;
    env.axi.r_valid_pct    = 50;
    env.axi.aw_ready_pct   = 35;
    env.axi.w_ready_pct    = 45;
    env.axi.b_valid_pct    = 40;
    env.axi.b_latency      = 1;
    env.axi.b_latency_max  = 60;
    env.axil.stagger_max   = 3;
    env.axil.ready_pct     = 60;
    for (int m = BP_READY; m <= BP_LATENCY; m++) if (m != BP_HOLD) cover_hit(COVER_BACKPRESS, m);
    setup_scene(10);
    for (int j = 0; j < 4; j++) jobs.push_back(scene_job(env.rng.range(16, 48)));
    run_jobs(jobs);
  endtask

  // AW and W held low for 1,000 cycles at a time, B up to 1,000 cycles late
  task write_hold();
    chf_job jobs[$];
    setup_scene(8);
    env.axi.hold_period   = 3000;
    env.axi.hold_length   = 1000;
    env.axi.b_latency     = 100;
    env.axi.b_latency_max = 1000;
    cover_hit(COVER_BACKPRESS, BP_HOLD);
    cover_hit(COVER_BACKPRESS, BP_B_DELAY);
    for (int j = 0; j < 3; j++) jobs.push_back(scene_job(48));
    run_jobs(jobs);
    require(env.axi.write_hold_cycles >= 1000, "a write hold of 1,000 cycles");
  endtask

  // ==========================================================================
  // Reset under traffic
  // ==========================================================================

  task reset_traffic();
    chf_job jobs  [$];
    chf_job clean;
    setup_scene(8);
    env.axi.b_latency_max = 200;
    jobs.push_back(scene_job(120));
    jobs.push_back(scene_job(40));
    foreach (jobs[j]) env.post(jobs[j]);
    env.advance_tail();
    env.enable(1);
    env.wait_cycles(2500 + env.rng.range(0, 500));
    tb_info($sformatf(
            "reset with %0d reads and %0d writes outstanding",
            env.axi.outstanding_reads(),
            env.axi.b_queue.size()
            ));
    env.reset_dut(4 + env.rng.range(0, 8));

    // Reset values hold after the reset in traffic
    env.reg_expect(REG_CONTROL, 0, '1, "CONTROL after reset");
    env.reg_expect(REG_STATUS, 32'h1, 32'h7, "STATUS after reset");
    env.reg_expect(REG_RING_HEAD, 0, 32'hFFFF, "RING_HEAD after reset");
    env.reg_expect(REG_EPOCH_CURRENT, 0, 32'hFF, "EPOCH_CURRENT after reset");
    env.reg_expect(REG_ERROR_STATUS, 0, '1, "ERROR_STATUS after reset");
    env.wait_cycles(500);
    if (env.axi.outstanding_reads() != 0 || !env.axi.idle()) tb_error("AXI traffic after reset");

    // Clean run on a new ring
    env.read_config();
    env.configure_ring(32'h0002_0000, 3);
    env.set_atlas(env.scene.atlas_base);
    env.load_instances();
    default_params(40);
    env.commit_now();
    clean = scene_job(40);
    jobs.delete();
    jobs.push_back(clean);
    run_jobs(jobs);
  endtask

  // ==========================================================================
  // Memory errors
  // ==========================================================================

  function bit [31:0] present_slot_address(chf_asset asset);
    foreach (asset.slots[i]) if (asset.slots[i] >= 0) return env.scene.slot_address(asset.slots[i]);
    return 0;
  endfunction

  // The brick or indirection line that most rays would use, from a dry run
  function bit [31:0] busiest(chf_job jobs[$], bit brick);
    int        uses [bit [31:0]];
    bit [31:0] best;
    int        most;
    foreach (jobs[j])
    for (int i = 0; i < int'(jobs[j].count); i++) begin
      chf_ray_result dry;
      dry = env.model.predict(env.epochs.find(jobs[j].seq), jobs[j].ray_address(i),
                              jobs[j].list_address(i));
      if (brick)
        foreach (dry.bricks[b])
        uses[dry.bricks[b]] = uses.exists(dry.bricks[b]) ? uses[dry.bricks[b]] + 1 : 1;
      else
        foreach (dry.lines[b])
        uses[dry.lines[b]] = uses.exists(dry.lines[b]) ? uses[dry.lines[b]] + 1 : 1;
    end
    best = 0;
    most = 0;
    foreach (uses[address])
    if (uses[address] > most) begin
      most = uses[address];
      best = address;
    end
    tb_info($sformatf("fault placed at %08h, used by %0d rays", best, most));
    return best;
  endfunction

  task errors(string kind);
    chf_job jobs [$];
    int     hits;
    setup_scene(8);
    case (kind)
      "desc": begin
        for (int j = 0; j < 3; j++) jobs.push_back(scene_job(12));
        void'(env.mem.add_read_error(env.ring.entry_address(1), env.ring.entry_address(1) + 32));
        env.allowed_errors[EB_DESC_READ] = 1'b1;
      end
      "ray": begin
        jobs.push_back(scene_job(24));
        void'(env.mem.add_read_error(jobs[0].ray_address(3), jobs[0].ray_address(4)));
        void'(env.mem.add_read_error(
            jobs[0].ray_address(10), jobs[0].ray_address(13), chf_pkg::AXI_DECERR
        ));
        env.allowed_errors[EB_RAY_READ] = 1'b1;
      end
      "list": begin
        jobs.push_back(scene_job(24));
        void'(env.mem.add_read_error(jobs[0].list_address(5), jobs[0].list_address(7)));
        env.allowed_errors[EB_LIST_READ] = 1'b1;
      end
      "brick": begin
        bit [31:0] address;
        for (int j = 0; j < 2; j++) jobs.push_back(scene_job(32));
        address = busiest(jobs, 1);
        void'(env.mem.add_read_error(address + 32'h40, address + 32'h60));
        env.allowed_errors[EB_BRICK_READ] = 1'b1;
      end
      "ind": begin
        bit [31:0] address;
        for (int j = 0; j < 2; j++) jobs.push_back(scene_job(32));
        address = busiest(jobs, 0);
        void'(env.mem.add_read_error(address, address + 32));
        env.allowed_errors[EB_IND_READ] = 1'b1;
      end
      "write": begin
        for (int j = 0; j < 3; j++) jobs.push_back(scene_job(16));
        void'(env.mem.add_write_error(jobs[0].result_address(2), jobs[0].result_address(5)));
        void'(env.mem.add_write_error(
            env.ring.entry_address(1) + 28, env.ring.entry_address(1) + 32
        ));
        env.allowed_errors[EB_RESULT_WRITE] = 1'b1;
        env.allowed_errors[EB_STATUS_WRITE] = 1'b1;
      end
      default: tb_error($sformatf("no error case %s", kind));
    endcase
    run_jobs(jobs);

    // The fault must have been reached
    hits = 0;
    foreach (jobs[j]) begin
      if (jobs[j].desc_error || jobs[j].write_error || jobs[j].status_resp != chf_pkg::AXI_OKAY)
        hits++;
      foreach (jobs[j].predicted[i]) if (jobs[j].predicted[i].status == ST_MEM_ERROR) hits++;
    end
    require(hits > 0, $sformatf("the %s error", kind));
  endtask

  // A ray that waited on a failing fill leaves, and its slot is reused
  task fill_error_reuse();
    chf_asset        target;
    chf_asset        other;
    chf_job          waiting;
    chf_job          reuse;
    chf_job          after;
    bit       [31:0] address;
    int              failed;
    int              waited;
    env.standard_setup();
    target = env.scene.bake_one(SHAPE_SPHERE, 0.8, 0.0, 0.0, 1, 1, 1);
    other  = env.scene.bake_one(SHAPE_TORUS, 1.0, 0.35, 0.0, 2, 2, 2);
    // The margin stays inside the grid's clearance of 0.4 around the sphere,
    // so that the rays approach by box bounds and sample the failing brick
    void'(env.scene.place(target, 12.0, 16.0, 16.0, 0.5, 0.0, 0.02));
    void'(env.scene.place(other, 30.0, 16.0, 16.0, 0.5, 0.2, 0.9));
    void'(env.scene.place(other, 30.0, 30.0, 16.0, 0.5, -0.3, 0.9));
    env.load_instances();
    default_params(40);
    env.commit_now();
    address = present_slot_address(target);
    void'(env.mem.add_read_error(address, address + 512));
    void'(env.mem.add_slow(address, address + 512, 3000));
    env.axi.watch(address, address + 512);
    env.allowed_errors[EB_BRICK_READ] = 1'b1;

    // Rays that park on the failing brick, then leave by abort
    waiting = env.new_job(16, env.epochs.current_seq());
    for (int i = 0; i < 16; i++) begin
      real origin[3];
      real direction[3];
      origin    = '{12.0 + env.rng.uniform(-1.0, 1.0), 16.0 + env.rng.uniform(-1.0, 1.0), 10.0};
      direction = '{0.0, 0.0, 1.0};
      env.scene.write_ray(waiting.ray_address(i), origin, direction, 0.0, 14.0, 32'(i));
      env.scene.write_list(waiting.list_address(i), 1, '{0});
    end
    env.submit(waiting);
    env.enable(1);
    waited = 0;
    while (env.axi.watch_hits == 0 && waited < 20000) begin
      env.wait_cycles(8);
      waited += 8;
    end
    require(env.axi.watch_hits > 0, "a fill of the failing brick");
    env.wait_cycles(100);
    env.abort(waiting.ring_index, ABORT_MUST, ABORT_AT_RUNNING);

    // Enough rays to cycle every slot while the fill is outstanding
    reuse = env.new_job(300, env.epochs.current_seq());
    for (int i = 0; i < 300; i++) begin
      real origin[3];
      real direction[3];
      origin    = '{30.0 + env.rng.uniform(-6.0, 6.0), 23.0 + env.rng.uniform(-12.0, 12.0), 6.0};
      direction = '{env.rng.uniform(-0.2, 0.2), env.rng.uniform(-0.2, 0.2), 1.0};
      env.scene.write_ray(reuse.ray_address(i), origin, direction, 0.0, 20.0, 32'(i));
      env.scene.write_list(reuse.list_address(i), 2, '{1, 2});
    end
    env.submit(reuse);
    env.wait_done();
    after = env.new_job(16, env.epochs.current_seq());
    for (int i = 0; i < 16; i++) begin
      env.mem.write_beat(after.ray_address(i), env.mem.read_beat(waiting.ray_address(i)));
      env.mem.write_beat(after.list_address(i), env.mem.read_beat(waiting.list_address(i)));
    end
    env.submit(after);
    env.wait_done();
    failed = 0;
    foreach (reuse.predicted[i]) if (reuse.predicted[i].status == ST_MEM_ERROR) failed++;
    if (failed != 0) tb_error("model predicts errors on rays that never sample the brick");
    failed = 0;
    foreach (after.predicted[i]) if (after.predicted[i].status == ST_MEM_ERROR) failed++;
    require(failed > 0, "rays sampling the failed brick");
  endtask

  // ==========================================================================
  // Misses
  // ==========================================================================

  // Many distinct bricks under a long latency keep every MSHR busy
  task mshr_full();
    chf_asset assets[$];
    chf_job   jobs  [$];
    env.standard_setup();
    for (int a = 0; a < 4; a++)
      assets.push_back(env.scene.bake_one(
                       (a % 2 == 1) ? SHAPE_BOX : SHAPE_SPHERE, 1.2 + 0.1 * a, 1.0, 0.9, 2, 2, 2));
    for (int n = 0; n < 16; n++)
      void'(env.scene.place(
          assets[n%4], 8.0 + 9.0 * (n % 4), 8.0 + 9.0 * (n / 4), 16.0, 0.5, 0.1 * n, 0.9
      ));
    env.load_instances();
    default_params(32);
    env.commit_now();
    env.axi.read_latency = 600;
    env.axi.watch(env.scene.atlas_base, env.scene.atlas_base + 32'(512 * env.scene.next_slot));
    for (int j = 0; j < 2; j++) jobs.push_back(scene_job(96));
    run_jobs(jobs);
    tb_info($sformatf(
            "brick fills outstanding at most %0d, reads outstanding at most %0d",
            env.axi.watch_max_outstanding,
            env.axi.max_reads_outstanding
            ));
    require(env.axi.watch_max_outstanding >= 16, "16 brick fills outstanding");
  endtask

  // Four instances of four assets overlap, so one pass misses four bricks
  task four_miss();
    chf_asset assets [$];
    chf_job   jobs   [$];
    chf_job   single;
    chf_job   group;
    bit       hit;
    env.standard_setup();
    for (int a = 0; a < 4; a++)
      assets.push_back(env.scene.bake_one(SHAPE_SPHERE, 0.45, 0.0, 0.0, 1, 1, 1));
    void'(env.scene.place(assets[0], 14.5, 16.0, 16.0, 0.5, 0.0, 0.95));
    void'(env.scene.place(assets[1], 17.5, 16.0, 16.0, 0.5, 0.0, 0.95));
    void'(env.scene.place(assets[2], 16.0, 14.5, 16.0, 0.5, 0.0, 0.95));
    void'(env.scene.place(assets[3], 16.0, 17.5, 16.0, 0.5, 0.0, 0.95));
    env.load_instances();
    default_params(24);
    env.commit_now();
    single = env.new_job(1, env.epochs.current_seq());
    group  = env.new_job(8, env.epochs.current_seq());
    env.scene.write_ray(single.ray_address(0), '{16.0, 16.0, 15.2}, '{0.0, 0.0, 1.0}, 0.0, 6.0, 0);
    env.scene.write_list(single.list_address(0), 4, '{0, 1, 2, 3});
    for (int i = 0; i < 8; i++) begin
      env.scene.write_ray(group.ray_address(i), '{16.0 + 0.1 * i, 16.0 - 0.1 * i, 15.0},
                          '{0.1, 0.05 * i, 1.0}, 0.0, 6.0, 32'(i));
      env.scene.write_list(group.list_address(i), 4,
                           '{i % 4, (i + 1) % 4, (i + 2) % 4, (i + 3) % 4});
    end
    env.submit(single);
    env.enable(1);
    env.wait_done();
    env.submit(group);
    env.wait_done();
    require(single.predicted.exists(0) && single.predicted[0].bricks.size() >= 4,
            "four bricks in one pass");
  endtask

  virtual task run();
    case (name)
      "backpressure":     backpressure();
      "write_hold":       write_hold();
      "reset_traffic":    reset_traffic();
      "err_desc":         errors("desc");
      "err_ray":          errors("ray");
      "err_list":         errors("list");
      "err_brick":        errors("brick");
      "err_ind":          errors("ind");
      "err_write":        errors("write");
      "fill_error_reuse": fill_error_reuse();
      "mshr_full":        mshr_full();
      "four_miss":        four_miss();
      default:            tb_error($sformatf("no fault case %s", name));
    endcase
  endtask
endclass

function automatic chf_test create_fault_test(string name);
  chf_fault_test test;
  if (!(name inside {"backpressure", "write_hold", "reset_traffic", "err_desc", "err_ray", "err_list",
                     "err_brick", "err_ind", "err_write", "fill_error_reuse", "mshr_full", "four_miss"}))
    return null;
  test = new(name);
  return test;
endfunction
