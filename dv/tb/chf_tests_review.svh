// ============================================================================
// chf_tests_review.svh : directed cases from the plan review
// ============================================================================

// ============================================================================
// Retirement order and the outside-grid margin
// ============================================================================

class chf_retire_order_test extends chf_epoch_test;
  function new(string name);
    super.new(name);
    budget = 400000;
  endfunction

  task poll_until_retired(bit [7:0] seq, int cycles, output bit seen);
    chf_epoch epoch;
    int       waited;
    epoch  = env.epochs.find(seq);
    waited = 0;
    seen   = 0;
    while (waited < cycles) begin
      env.poll_retired_register();
      env.poll_head();
      if (epoch.retired_seen) begin
        seen = 1;
        return;
      end
      env.wait_cycles(16);
      waited += 24;
    end
  endtask

  // Epochs 1 and 2 reach the reused bricks, epoch 2 has no job and epoch 3
  // drops them. Epoch 2 may only be reported once epoch 1 has retired.
  task retire_order();
    chf_asset        reused;
    chf_asset        other;
    chf_job          first;
    chf_job          fourth;
    chf_range        hold;
    int              slots        [$];
    bit       [31:0] line_low;
    int              lines;
    bit       [31:0] brick_low;
    bit       [31:0] brick_high;
    bit              early;
    int              pending_rays;
    longint          report_cycle;

    env.standard_setup();
    reused = env.scene.bake_one(SHAPE_SPHERE, 0.8, 0.0, 0.0, 1, 1, 1);
    other = env.scene.bake_one(SHAPE_BOX, 0.6, 0.5, 0.7, 1, 1, 1);
    brick_low = '1;
    brick_high = '0;
    foreach (reused.slots[i]) begin
      if (reused.slots[i] < 0) continue;
      if (env.scene.slot_address(reused.slots[i]) < brick_low)
        brick_low = env.scene.slot_address(reused.slots[i]);
      if (env.scene.slot_address(reused.slots[i]) + 512 > brick_high)
        brick_high = env.scene.slot_address(reused.slots[i]) + 512;
    end
    place_cluster(reused, 3, 12.0);
    env.load_instances();
    default_params(40);
    env.commit_now();

    // Epoch 1 job, its last 120 ray records held so that it stays live
    first = cluster_job(200);
    for (int i = 0; i < int'(first.count); i++) void'(env.sb.predict(first, i));
    hold = env.mem.add_read_hold(first.ray_address(80), first.ray_address(200));
    env.axi.read_latency = 400;
    env.submit(first);
    env.enable(1);
    wait_results(first, 20, 40000);
    require(first.results.num() >= 20, "epoch 1 rays running");

    // Epoch 2 reaches the same bricks, epoch 3 drops them
    env.reg_write_ok(REG_K, 32'd1400);
    env.commit_now();
    env.scene.instances.delete();
    place_cluster(other, 3, 12.0);
    env.load_instances();
    env.commit_now();

    // No report of epoch 2 while epoch 1 admits rays
    poll_until_retired(2, 3000, early);
    if (early) begin
      pending_rays = int'(first.count) - first.results.num();
      report_cycle = env.epochs.find(2).retired_cycle;
      tb_error($sformatf(
               "EPOCH_RETIRED reported epoch 2 at %0d with %0d epoch 1 rays unfinished",
               report_cycle,
               pending_rays
               ));
    end else begin
      env.mem.drop_read_hold(hold);
      void'(env.axi.release_reads());
    end
    wait_retired(2, 200000);

    // Software rewrites the bricks after the report and names them in epoch 4
    void'(env.mem.add_forbidden(brick_low, brick_high, env.tb.cycle));
    env.sb.predict_open();
    rewrite_asset(reused, slots, line_low, lines);
    env.scene.instances.delete();
    place_cluster(reused, 3, 12.0);
    env.load_instances();
    env.set_invalidate(slots, line_low, 16'(lines));
    env.mem.forbidden.delete();
    env.commit_now();
    if (early) begin
      env.mem.drop_read_hold(hold);
      void'(env.axi.release_reads());
    end
    fourth = cluster_job(32);
    env.submit(fourth);
    env.wait_done();
    wait_retired(3, 40000);
    require(first.results.num() == int'(first.count), "every epoch 1 result");
    foreach (env.retired_order[i])
      if (i > 0 && env.retired_order[i] <= env.retired_order[i-1])
        tb_error($sformatf(
                 "EPOCH_RETIRED went from %0d to %0d", env.retired_order[i-1], env.retired_order[i]
                 ));
  endtask

  // A rod 20 long and 1 thick turned 45 degrees about z has a world box of
  // about 15 x 15, whose empty corners lie far outside its grid
  task outside_grid();
    chf_asset     rod;
    chf_placement inst;
    chf_job       job;
    chf_job       jobs        [$];
    real          center      [3];
    real          axis        [3];
    real          across      [3];
    int           corner_rays;
    int           reached;

    env.standard_setup();
    rod = env.scene.bake_one(SHAPE_BOX, 5.0, 0.25, 0.25, 4, 1, 1);
    center = '{30.0, 30.0, 20.0};
    inst = env.scene.place(rod, center[0], center[1], center[2], 0.5, 3.14159265358979 / 4.0, 0.08);
    inst.half_world = '{7.5, 7.5, 0.6};
    for (int a = 0; a < 3; a++) begin
      inst.words[a]   = chf_scene_builder::fix16(center[a] - inst.half_world[a]);
      inst.words[3+a] = chf_scene_builder::fix16(center[a] + inst.half_world[a]);
    end
    env.scene.check_instance(inst);
    env.load_instances();
    env.set_params(16'd1024, 16'd262, 16'd64, 16'd29491);
    env.commit_now();

    // Rod axis and the in-plane normal in world space
    axis        = '{0.70710678, -0.70710678, 0.0};
    across      = '{0.70710678, 0.70710678, 0.0};
    corner_rays = 24;
    job         = env.new_job(corner_rays + 8, env.epochs.current_seq());
    for (int i = 0; i < corner_rays; i++) begin
      real side;
      real offset;
      real along;
      real point    [3];
      real origin   [3];
      real direction[3];
      side   = (i % 2 == 0) ? 1.0 : -1.0;
      offset = (i < 4) ? 8.0 : env.rng.uniform(6.5, 8.5);
      along  = (i < 4) ? 0.0 : env.rng.uniform(-1.2, 1.2);
      for (int a = 0; a < 3; a++)
      point[a] = center[a] + side * offset * across[a] + along * axis[a];
      if (i % 4 < 2) begin
        direction = '{env.rng.uniform(-0.05, 0.05), env.rng.uniform(-0.05, 0.05), 1.0};
        origin    = '{point[0] - 8.0 * direction[0], point[1] - 8.0 * direction[1], point[2] - 8.0};
        env.scene.write_ray(job.ray_address(i), origin, direction, 0.0, 16.0, 32'(i));
      end else begin
        direction = axis;
        for (int a = 0; a < 3; a++) origin[a] = point[a] - 8.0 * axis[a];
        env.scene.write_ray(job.ray_address(i), origin, direction, 0.0, 16.0, 32'(i));
      end
      env.scene.write_list(job.list_address(i), 1, '{0});
    end

    // Rays onto the rod itself
    for (int i = corner_rays; i < int'(job.count); i++) begin
      real along;
      real origin[3];
      along  = env.rng.uniform(-7.0, 7.0);
      origin = '{center[0] + along * axis[0], center[1] + along * axis[1], center[2] - 8.0};
      env.scene.write_ray(job.ray_address(i), origin, '{0.0, 0.0, 1.0}, 0.0, 16.0, 32'(i));
      env.scene.write_list(job.list_address(i), 1, '{0});
    end
    jobs.push_back(job);
    run_jobs(jobs);

    reached = 0;
    for (int i = 0; i < corner_rays; i++) begin
      if (!job.predicted.exists(i) || !job.results.exists(i)) continue;
      if (job.predicted[i].outside_grid) reached++;
      if (job.predicted[i].status == ST_SHADOW)
        tb_error($sformatf("model ends corner ray %0d in SHADOW", i));
      if (job.results[i][15:8] == ST_SHADOW)
        tb_error($sformatf(
                 "corner ray %0d, 8 units from the rod, ended in SHADOW: %s",
                 i,
                 result_image(
                     job.results[i]
                 )
                 ));
    end
    require(reached == corner_rays, "a step outside the grid on every corner ray");
  endtask

  virtual task run();
    case (name)
      "retire_order": retire_order();
      "outside_grid": outside_grid();
      default:        tb_error($sformatf("no review case %s", name));
    endcase
  endtask
endclass

// ============================================================================
// Cache set thrash and a reservation across an abort
// ============================================================================

class chf_review_cache_test extends chf_protocol_test;
  localparam int RESERVE_OFFSETS[3] = '{0, 3, 8};

  function new(string name);
    super.new(name);
    budget = 200000;
  endfunction

  // The specification gives no mapping from atlas slot to cache set. Slots
  // that agree in their low nine bits share a set under any mapping that
  // takes the set from the low bits of the slot, which 16 sets of CONFIG's
  // ways in a 128-line cache need.
  task set_thrash();
    chf_job job;
    int     warm    [$];
    int     entries [$];
    bit     running;
    int     most;
    env.standard_setup();
    mshrs = int'(env.config_word[21:17]);
    ways = int'(env.config_word[16:13]);
    env.axi.read_latency = 24;
    grid = env.scene.bake_one(SHAPE_SPHERE, 2.5, 0.0, 0.0, 3, 3, 1);
    atlas_low = env.scene.slot_address(0);
    atlas_high = env.scene.slot_address(32768);
    cursor = 0;

    // The sphere overfills the two-brick slab so that every entry is present
    placement = env.scene.place(grid, 20.0, 20.0, 20.0, 0.5, 0.0, 0.9, .illegal(CORNER_REASON));

    take_entries(40, entries);
    foreach (entries[i]) move_brick(entries[i], 512 * (i + 1));
    env.load_instances();
    default_params(16);
    env.commit_now();

    // Indirection lines warm, on bricks outside the thrashed set
    for (int line = 0; line < grid.entries() / 16; line++) warm.push_back(16 * line + 15);
    job = brick_job(warm);
    env.submit(job);
    env.enable(1);
    env.wait_done();
    tb_info($sformatf("%0d MSHRs, %0d ways, 40 bricks on slots 512 to 20480", mshrs, ways));

    env.axi.random_latency = 1;
    env.axi.latency_min    = 200;
    env.axi.latency_max    = 400;
    cover_hit(COVER_BACKPRESS, BP_LATENCY);
    running = 1;
    fork
      watch_bricks(entries, running, most);
    join_none
    job = brick_job(entries, 1);
    env.submit(job);
    env.wait_done();
    running = 0;
    env.wait_cycles(2);
    tb_info($sformatf("at most %0d fills of the 40 bricks outstanding at once", most));
    require(job.results.num() == 40, "40 rays on 40 bricks of one set");

    // Three rays per brick, so that evicted lines are wanted again
    job = brick_job(entries, 3);
    env.submit(job);
    env.wait_done();
    require(job.results.num() == 120, "120 rays on 40 bricks of one set");
  endtask

  // Fills of the given bricks outstanding at once, at most the ways of one set
  task watch_bricks(int entries[$], ref bit running, ref int most);
    most = 0;
    while (running) begin
      int live;
      @(posedge env.tb.clk_i);
      live = 0;
      foreach (env.axi.reads[i])
      foreach (entries[n]) if (env.axi.reads[i].address == brick_address(entries[n])) live++;
      if (live > most) most = live;
    end
  endtask

  // Every MSHR busy, job A parked behind them and job B's last ray waiting for
  // an MSHR. With write responses held back, one fill returns, so that its
  // MSHR is reserved for a waiter, and job A is aborted the given number of
  // cycles later. Job B must complete.
  task reserve_round(int offset);
    chf_job        job_a;
    chf_job        job_b;
    chf_range      hold;
    chf_read_burst first;
    int            holders[$];
    int            parked [$];
    int            fresh  [$];
    int            waited;

    hold = env.mem.add_read_hold(atlas_low, atlas_high);
    take_entries(mshrs, holders);
    take_entries(8, parked);
    take_entries(1, fresh);
    foreach (parked[i]) holders.push_back(parked[i]);
    job_a = brick_job(holders, 3);
    env.submit(job_a);
    expect_file_full("MSHR file filled by job A", 20000);
    env.wait_cycles(1000);

    // Three cached bricks, then one that needs an MSHR
    fresh.push_front(47);
    fresh.push_front(31);
    fresh.push_front(15);
    job_b = brick_job(fresh, 1);
    env.submit(job_b);
    waited = 0;
    while (job_b.results.num() < 3 && waited < 20000) begin
      env.wait_cycles(16);
      waited += 16;
    end
    env.wait_cycles(1000);
    if (job_b.results.num() != 3)
      tb_error($sformatf("job B has %0d results before the abort, expected 3", job_b.results.num()
               ));
    expect_file_full("job B's last ray waiting on the full file");

    // Long B-channel hold, one fill back, then the abort
    env.axi.b_latency = 3000;
    cover_hit(COVER_BACKPRESS, BP_B_DELAY);
    env.wait_cycles(50);
    env.mem.drop_read_hold(hold);
    first = env.axi.release_read(atlas_low, atlas_high);
    if (first != null) wait_returned(first);
    env.wait_cycles(offset);
    env.abort(job_a.ring_index, ABORT_MUST, ABORT_AT_RUNNING);
    env.wait_cycles(300);
    while (env.axi.held_count() > 0) begin
      void'(env.axi.release_read());
      env.wait_cycles(20);
    end
    wait_job(job_b, 60000);
    require(job_b.results.num() == 4, "every result of job B");
    env.axi.b_latency = 2;
    env.wait_done();
  endtask

  task reserve_done();
    grid_setup();
    foreach (RESERVE_OFFSETS[i]) begin
      tb_info($sformatf("abort %0d cycles after the first fill returns", RESERVE_OFFSETS[i]));
      reserve_round(RESERVE_OFFSETS[i]);
    end
  endtask

  virtual task run();
    case (name)
      "set_thrash":   set_thrash();
      "reserve_done": reserve_done();
      default:        tb_error($sformatf("no review case %s", name));
    endcase
  endtask
endclass

// ============================================================================
// Commit with every ray slot occupied
// ============================================================================

class chf_commit_full_test extends chf_perf_test;
  function new(string name);
    super.new(name);
    budget = 600000;
  endfunction

  // First read of the job's ray record, or -1
  function longint record_read(chf_job job, int index);
    bit [31:0] address;
    address = job.ray_address(index);
    foreach (env.axi.read_log[i]) begin
      chf_read_burst burst;
      burst = env.axi.read_log[i];
      if (address >= burst.address && longint'(address) <
          longint'(burst.address) + 32 * longint'(burst.beats))
        return burst.accept_cycle;
    end
    return -1;
  endfunction

  virtual task run();
    chf_job        old_job;
    chf_job        new_job;
    bit     [31:0] wait_count;
    bit     [31:0] admits;
    bit     [31:0] results;
    bit            accepted;
    longint        accept_cycle;
    longint        response_cycle;
    longint        first_read;
    longint        second_read;
    int            slack;

    perf_scene();
    warm_up();
    env.axi.log_reads = 1;
    env.reg_write_ok(REG_STAT_CLEAR, 32'h1);
    old_job = perf_job(1000);
    env.submit(old_job);
    if (env.stats) wait_admits(500);
    else env.wait_cycles(8000);

    // The next epoch's job is fetched and its first ray read ahead
    new_job = perf_job(64, 1);
    env.submit(new_job);
    env.reg_write_ok(REG_K, 32'd1100);
    env.wait_cycles(3000);
    first_read = record_read(new_job, 0);
    if (first_read < 0) tb_error("first ray record of the waiting job not read before the COMMIT");
    if (env.stats) begin
      env.reg_read_value(REG_STAT + 32'(4 * 12), admits);
      env.reg_read_value(REG_STAT + 32'(4 * 10), results);
      tb_metric("rays_in_flight_at_commit", real'(admits - results));
      require(admits - results >= 248, "every general ray slot occupied at the commit");
      require(admits < old_job.count, "old job still admitting at the commit");
    end

    env.commit(accepted);
    if (!accepted) tb_error("COMMIT refused");
    accept_cycle   = env.axil.accept_cycle;
    response_cycle = env.axil.last_cycle;
    env.wait_staging_free();
    env.wait_cycles(400);
    second_read = record_read(new_job, 1);
    tb_info($sformatf(
            "COMMIT accepted at %0d, response at %0d; ray 0 record read at %0d, ray 1 at %0d",
            accept_cycle,
            response_cycle,
            first_read,
            second_read
            ));
    if (env.stats) begin
      // COMMIT_WAIT starts when the write is accepted, before its response
      env.reg_read_value(REG_STAT + 32'(4 * 13), wait_count);
      slack = int'(response_cycle - accept_cycle);
      tb_metric("commit_wait_full", real'(wait_count));
      tb_target("commit_wait_full", real'(wait_count) - real'(slack), 16.0, 0);
      if (int'(wait_count) > 16 + slack)
        tb_error($sformatf(
                 "first new-epoch ray admitted %0d cycles after the COMMIT was accepted, %0d after its response",
                 wait_count,
                 int'(wait_count) - slack
                 ));
    end else begin
      tb_info("statistics counters are absent in this build; admission time not measured");
    end
    env.wait_done();
  endtask
endclass

function automatic chf_test create_review_test(string name);
  case (name)
    "retire_order", "outside_grid": begin
      chf_retire_order_test test;
      test = new(name);
      return test;
    end
    "set_thrash", "reserve_done": begin
      chf_review_cache_test test;
      test = new(name);
      return test;
    end
    "commit_full": begin
      chf_commit_full_test test;
      test = new(name);
      return test;
    end
    default: return null;
  endcase
endfunction
