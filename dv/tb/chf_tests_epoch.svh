// ============================================================================
// chf_tests_epoch.svh : commits, retirement, abort and invalidation
// ============================================================================

class chf_epoch_test extends chf_test;
  function new(string name);
    super.new(name);
    budget = 600000;
  endfunction

  task wait_results(chf_job job, int count, int timeout = 100000);
    int waited;
    waited = 0;
    while (job.results.num() < count && waited < timeout) begin
      env.wait_cycles(16);
      waited += 16;
    end
  endtask

  task wait_retired(bit [7:0] seq, int timeout = 20000);
    chf_epoch epoch;
    int       waited;
    epoch  = env.epochs.find(seq);
    waited = 0;
    while (epoch != null && !epoch.retired_seen && waited < timeout) begin
      env.poll_retired_register();
      env.wait_cycles(16);
      waited += 24;
    end
    if (epoch == null || !epoch.retired_seen) tb_error($sformatf("epoch %0d never retired", seq));
  endtask

  // Instances of the current scene moved and turned
  function void shuffle_instances();
    chf_placement old[$];
    old = env.scene.instances;
    env.scene.instances.delete();
    foreach (old[n])
    void'(env.scene.place(
        old[n].asset,
        old[n].center[0] + env.rng.uniform(
            -1.5, 1.5
        ),
        old[n].center[1] + env.rng.uniform(
            -1.5, 1.5
        ),
        old[n].center[2],
        old[n].scale * env.rng.uniform(
            0.8, 1.2
        ),
        old[n].angle + env.rng.uniform(
            -0.4, 0.4
        ),
        env.rng.uniform(
            0.3, 0.95)
    ));
  endfunction

  // ==========================================================================
  // Commit with rays in flight
  // ==========================================================================

  task commit_in_flight();
    chf_job first;
    chf_job second;
    chf_job late;
    env.standard_setup();
    env.build_random_scene(10);

    // Six overlapping copies of the sphere give steps with more than four
    // selected candidates, which margins within the grid's clearance no
    // longer give between the lattice's instances
    for (int n = 0; n < 6; n++)
      void'(env.scene.place(
          env.scene.assets[0], 26.0 + 0.3 * n, 8.0 - 0.2 * n, 17.0 + 0.15 * n, 0.5, 0.25 * n, 0.9
      ));
    env.load_instances();
    default_params(48);
    env.commit_now();
    first = scene_job(96, 8, 8);
    env.submit(first);
    env.enable(1);
    wait_results(first, 4);

    // Second epoch: other parameters and moved instances
    shuffle_instances();
    env.load_instances();
    env.set_params(16'd2048, 16'd500, 16'd32, 16'd24000);
    if (env.smooth) env.set_blend(0.4);
    env.commit_now();
    second = scene_job(96, 8, 8);
    env.submit(second);
    late = env.new_job(16, first.seq);
    env.gen_scene_rays(late);
    env.submit(late);
    env.wait_done();
    require(first.results.num() == 96 && second.results.num() == 96, "both epochs' rays");
    begin
      bit two_pass;
      two_pass = 0;
      foreach (first.predicted[i]) if (first.predicted[i].two_pass_steps > 0) two_pass = 1;
      require(two_pass, "two-pass steps in flight at the commit");
    end
    tb_info($sformatf(
            "job naming the superseded epoch finished as %s", job_status_name(late.status_word[7:0])
            ));
  endtask

  // ==========================================================================
  // Staging refused while busy
  // ==========================================================================

  task staging_busy();
    chf_job        jobs     [$];
    bit     [ 1:0] resp;
    bit     [31:0] value;
    bit            accepted;
    int            refused;
    setup_scene(8);
    jobs.push_back(scene_job(64));
    env.submit(jobs[0]);
    env.enable(1);
    refused = 0;
    for (int round = 0; round < 3; round++) begin
      bit [1:0] responses[$];
      bit       busy;
      env.reg_write_ok(REG_K, 32'(900 + 100 * round));
      env.commit(accepted);
      if (!accepted) tb_error("COMMIT refused with staging idle");

      // Probe writes straight after the commit
      env.reg_write(REG_EPSILON, 32'(333 + round), resp);
      responses.push_back(resp);
      env.commit(accepted);
      responses.push_back(accepted ? chf_pkg::AXI_OKAY : chf_pkg::AXI_SLVERR);
      env.reg_write(REG_INSTANCE + 32'h1C, 32'h1234_5678, resp);
      responses.push_back(resp);
      env.reg_write(REG_INVAL, 32'h8000_0003, resp);
      responses.push_back(resp);
      env.reg_read_value(REG_STATUS, value);
      busy = value[STATUS_STAGING_BUSY];
      foreach (responses[i]) begin
        if (responses[i] == chf_pkg::AXI_SLVERR) refused++;
        if (busy && responses[i] != chf_pkg::AXI_SLVERR)
          tb_error($sformatf(
                   "round %0d: staging write %0d accepted while STAGING_BUSY stays set", round, i));
      end
      if (!busy) tb_info($sformatf("round %0d: STAGING_BUSY already clear at the probe", round));
      env.wait_staging_free();
      env.reg_expect(REG_EPSILON, env.staging[REG_EPSILON[10:2]], 32'hFFFF,
                     "EPSILON after refusal");
      env.reg_expect(REG_INVAL, env.staging[REG_INVAL[10:2]], '1, "INVAL after refusal");
      env.reg_expect(REG_EPOCH_CURRENT, 32'(env.epochs.commits), 32'hFF, "EPOCH_CURRENT");
      jobs.push_back(scene_job(24));
      env.submit(jobs[jobs.size()-1]);
    end
    if (refused > 0) env.sb.required_errors[EB_REG_REFUSED] = 1'b1;
    require(refused > 0, "a refused staging write");
    env.wait_done();
  endtask

  // ==========================================================================
  // Jobs for epochs 5, 6 and 5
  // ==========================================================================

  task epoch_wait();
    chf_job    first;
    chf_job    future;
    chf_job    again;
    bit [31:0] value;
    env.standard_setup();
    env.build_random_scene(8);
    env.load_instances();
    default_params(40);
    for (int e = 1; e <= 5; e++) begin
      env.reg_write_ok(REG_K, 32'(600 + 150 * e));
      env.commit_now();
    end
    wait_retired(4);
    env.poll_retired = 1;

    first = env.new_job(24, 8'd5);
    future = env.new_job(16, 8'd6);
    again = env.new_job(24, 8'd5);
    env.gen_scene_rays(first);
    env.gen_scene_rays(future);
    env.gen_scene_rays(again);
    env.post(first);
    env.post(future);
    env.post(again);
    env.advance_tail();
    env.enable(1);

    // The future job holds the ring until epoch 6 exists
    while (!first.completed) begin
      env.poll_head();
      env.poll_retired_register();
      env.wait_cycles(32);
    end
    env.wait_cycles(3000);
    env.poll_head();
    env.poll_retired_register();
    if (future.results.num() != 0 || future.status_seen)
      tb_error("job for epoch 6 ran before its commit");
    if (again.results.num() != 0) tb_error("job behind the waiting job admitted rays");
    env.reg_read_value(REG_EPOCH_RETIRED, value);
    if (value[7:0] == 8'd5) tb_error("epoch 5 retired before epoch 6 was committed");

    shuffle_instances();
    env.load_instances();
    env.reg_write_ok(REG_K, 32'd1900);
    env.commit_now();
    env.wait_done();
    wait_retired(5);
    foreach (env.retired_order[i])
      if (i > 0 && env.retired_order[i] <= env.retired_order[i-1])
        tb_error($sformatf(
                 "EPOCH_RETIRED went from %0d to %0d", env.retired_order[i-1], env.retired_order[i]
                 ));
    if (env.epochs.find(5).retired_cycle <= again.last_result_b)
      tb_error("epoch 5 reported retired before the last result of its second job");
  endtask

  task retired_epoch();
    chf_job jobs[$];
    setup_scene(6);
    env.enable(1);
    jobs.push_back(env.new_job(8, 8'd0));
    env.gen_scene_rays(jobs[0]);
    env.submit(jobs[0]);
    env.wait_done();
    env.reg_write_ok(REG_K, 32'd1500);
    env.commit_now();
    wait_retired(1);
    jobs.push_back(env.new_job(8, 8'd1));
    jobs.push_back(env.new_job(8, 8'd130));
    jobs.push_back(env.new_job(12, 8'd2));
    for (int j = 1; j < 4; j++) begin
      env.gen_scene_rays(jobs[j]);
      env.submit(jobs[j]);
    end
    env.wait_done();
    for (int j = 0; j < 3; j++)
      require(jobs[j].status_word[7:0] == JS_EPOCH_RETIRED, "EPOCH_RETIRED jobs");
  endtask

  // ==========================================================================
  // Abort
  // ==========================================================================

  task abort_running();
    chf_job first;
    chf_job second;
    setup_scene(8);
    // More rays than slots, so that admission is still going at the abort
    first = scene_job(300);
    second = scene_job(24);
    env.axi.hold_writes = 1;
    cover_hit(COVER_BACKPRESS, BP_HOLD);
    env.post(first);
    env.post(second);
    env.advance_tail();
    env.enable(1);
    env.wait_cycles(3000);
    env.abort(first.ring_index, ABORT_MUST, ABORT_AT_RUNNING);
    env.wait_cycles(600);
    env.axi.hold_writes   = 0;
    env.axi.aw_ready_pct  = 50;
    env.axi.w_ready_pct   = 60;
    env.axi.b_latency     = 50;
    env.axi.b_latency_max = 1000;
    cover_hit(COVER_BACKPRESS, BP_B_DELAY);
    env.wait_done();
    require(first.results.num() < 300 || first.aborted_results > 0,
            "rays of the aborted job cut short");
  endtask

  task abort_unfetched();
    chf_job jobs [$];
    chf_job last;
    setup_scene(6);
    for (int j = 0; j < 4; j++) jobs.push_back(scene_job(12));
    foreach (jobs[j]) env.post(jobs[j]);
    env.advance_tail();

    // The second ABORT replaces the first
    env.abort(jobs[2].ring_index, ABORT_NONE, ABORT_AT_UNFETCHED);
    env.abort(jobs[1].ring_index, ABORT_MUST, ABORT_AT_UNFETCHED);
    env.enable(1);
    env.wait_done();
    if (jobs[1].results.num() != 0) tb_error("job aborted before fetch admitted rays");
    if (jobs[2].status_word[7:0] != JS_OK) tb_error("replaced ABORT still hit its job");

    // ABORT of a completed job changes nothing
    env.abort(jobs[0].ring_index, ABORT_NONE, ABORT_AT_COMPLETED);
    last = scene_job(12);
    env.submit(last);
    env.wait_done();
  endtask

  // Four live slots, each held by a job whose results cannot be written
  task abort_commit_pending();
    chf_job        jobs     [$];
    chf_job        next;
    bit     [31:0] value;
    bit            accepted;
    setup_scene(8);
    env.axi.hold_writes = 1;
    env.poll_retired    = 1;
    jobs.push_back(scene_job(100));
    env.submit(jobs[0]);
    env.enable(1);
    for (int e = 2; e <= 4; e++) begin
      env.reg_write_ok(REG_K, 32'(700 + 200 * e));
      env.commit_now();
      jobs.push_back(scene_job(40));
      env.submit(jobs[jobs.size()-1]);
    end
    env.wait_cycles(2500);
    cover_hit(COVER_EPOCHS, 4);

    // Commit during the abort of the oldest epoch's job
    env.abort(jobs[0].ring_index, ABORT_MUST, ABORT_AT_DRAINING);
    env.reg_write_ok(REG_STEP_LIMIT, 32'd20);
    env.commit(accepted);
    if (!accepted) tb_error("COMMIT refused with every slot live");
    env.reg_read_value(REG_STATUS, value);
    if (!value[STATUS_COMMIT_PENDING])
      tb_error("STATUS.COMMIT_PENDING clear with every epoch slot live");
    else cover_hit(COVER_EPOCHS, 5);
    env.reg_expect(REG_EPOCH_CURRENT, 32'd4, 32'hFF, "EPOCH_CURRENT while the commit is pending");
    next = scene_job(30);
    env.submit(next);
    env.wait_cycles(500);
    env.axi.hold_writes = 0;
    env.wait_done();
    env.wait_staging_free();
    env.reg_expect(REG_EPOCH_CURRENT, 32'd5, 32'hFF, "EPOCH_CURRENT after the pending commit");
    env.reg_expect(REG_STATUS, 32'h0, 32'h4, "STATUS.COMMIT_PENDING after the commit");
    wait_retired(1);
  endtask

  // ==========================================================================
  // Invalidation
  // ==========================================================================

  function void place_cluster(chf_asset asset, int count, real x);
    for (int n = 0; n < count; n++)
    void'(env.scene.place(asset, x + 6.0 * n, 16.0 + 2.0 * (n % 2), 16.0, 0.5, 0.3 * n, 0.9));
  endfunction

  function chf_job cluster_job(int count);
    chf_job job;
    job = env.new_job(count, env.epochs.current_seq());
    for (int i = 0; i < count; i++) env.gen_scene_ray(job, i, 8);
    return job;
  endfunction

  // Rewrites the asset's bricks and swaps two of its entries
  function void rewrite_asset(chf_asset asset, ref int slots[$], ref bit [31:0] line_low,
                              ref int lines);
    int present[$];
    int first;
    int second;
    for (int iz = 0; iz < (1 << asset.log2[2]); iz++)
    for (int iy = 0; iy < (1 << asset.log2[1]); iy++)
    for (int ix = 0; ix < (1 << asset.log2[0]); ix++) begin
      int entry;
      entry = ix + (iy << asset.log2[0]) + (iz << (asset.log2[0] + asset.log2[1]));
      if (asset.slots[entry] >= 0) begin
        env.scene.write_brick(asset, asset.slots[entry], ix, iy, iz, 0.35);
        present.push_back(entry);
        slots.push_back(asset.slots[entry]);
      end
    end
    if (present.size() >= 2) begin
      bit [31:0] address_a;
      bit [31:0] address_b;
      bit [15:0] entry_a;
      first     = present[0];
      second    = present[present.size()-1];
      address_a = (env.scene.ind_base & ~32'h1) + 32'(2 * (int'(asset.ind_offset) + first));
      address_b = (env.scene.ind_base & ~32'h1) + 32'(2 * (int'(asset.ind_offset) + second));
      entry_a   = env.mem.read16(address_a);
      env.mem.write16(address_a, env.mem.read16(address_b));
      env.mem.write16(address_b, entry_a);
    end
    line_low = ((env.scene.ind_base & ~32'h1) + 32'(2 * int'(asset.ind_offset))) & ~32'h1F;
    lines    = (2 * asset.entries() + 62) / 32;
  endfunction

  task invalidate(bit in_flight);
    chf_asset        reused;
    chf_asset        other;
    chf_job          first;
    chf_job          second;
    chf_job          third;
    chf_range        forbidden;
    int              slots      [$];
    bit       [31:0] line_low;
    int              lines;
    bit       [31:0] brick_low;
    bit       [31:0] brick_high;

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
    if (in_flight) void'(env.mem.add_slow(brick_low, brick_high, 4000));
    env.axi.watch(brick_low, brick_high);

    // Epoch 1 reads the bricks
    first = cluster_job(in_flight ? 16 : 32);
    env.submit(first);
    env.enable(1);
    if (in_flight) begin
      int waited;
      waited = 0;
      while (env.axi.watch_hits == 0 && waited < 20000) begin
        env.wait_cycles(8);
        waited += 8;
      end
      require(env.axi.watch_hits > 0, "a fill of the reused bricks");
    end

    // Epoch 2 cannot reach the bricks
    env.scene.instances.delete();
    place_cluster(other, 3, 12.0);
    env.load_instances();
    env.commit_now();
    if (in_flight) env.abort(first.ring_index, ABORT_MUST, ABORT_AT_RUNNING);
    env.wait_done();
    wait_retired(1);
    forbidden = env.mem.add_forbidden(brick_low, brick_high, env.tb.cycle);
    second = cluster_job(16);
    env.submit(second);
    env.wait_done();

    // Rewrite after retirement and name the slots in epoch 3
    env.mem.forbidden.delete();
    rewrite_asset(reused, slots, line_low, lines);
    env.scene.instances.delete();
    place_cluster(reused, 3, 12.0);
    env.load_instances();
    env.set_invalidate(slots, line_low, 16'(lines));
    env.commit_now();
    third = cluster_job(32);
    env.submit(third);
    env.wait_done();
    if (in_flight) require(env.axi.watch_hits > 1, "a second fill after the invalidation");
  endtask

  virtual task run();
    case (name)
      "commit_in_flight":     commit_in_flight();
      "staging_busy":         staging_busy();
      "epoch_wait":           epoch_wait();
      "retired_epoch":        retired_epoch();
      "abort_running":        abort_running();
      "abort_unfetched":      abort_unfetched();
      "abort_commit_pending": abort_commit_pending();
      "invalidate":           invalidate(0);
      "invalidate_inflight":  invalidate(1);
      default:                tb_error($sformatf("no epoch case %s", name));
    endcase
  endtask
endclass

// ============================================================================
// Jobs waiting for an epoch, stalled or bound
// ============================================================================

class chf_stall_test extends chf_epoch_test;
  localparam longint STALL_BOUND = 256;

  longint take_cycle;
  longint take_accept;
  bit     late_commit;
  bit     early_enable;

  function new(string name);
    super.new(name);
    budget       = 120000;
    take_cycle   = -1;
    take_accept  = -1;
    late_commit  = $test$plusargs("late_commit");
    early_enable = $test$plusargs("early_enable");
  endfunction

  function longint last_beat(bit [31:0] low, longint bytes);
    longint last;
    last = -1;
    foreach (env.axi.read_log[i]) begin
      chf_read_burst burst;
      burst = env.axi.read_log[i];
      if (longint'(burst.address) + 32 * longint'(burst.beats) > longint'(low) &&
          longint'(burst.address) < longint'(low) + bytes && burst.done_cycle > last)
        last = burst.done_cycle;
    end
    return last;
  endfunction

  // Latest event that the stall bound counts from
  function longint stall_start(chf_job job);
    longint start;
    longint beat;
    chf_job previous;
    start = take_cycle;
    beat  = last_beat(env.ring.entry_address(job.ring_index), 32);
    // Until its descriptor has been read the bound has not started
    if (beat < 0) return now_cycle;
    if (beat > start) start = beat;
    beat = last_beat(job.ray_address(0), 32 * longint'(job.count));
    if (beat > start) start = beat;
    beat = last_beat(job.list_address(0), 32 * longint'(job.count));
    if (beat > start) start = beat;
    previous = null;
    foreach (env.sb.jobs[j]) if (env.sb.jobs[j] == job && j > 0) previous = env.sb.jobs[j-1];
    if (previous != null && previous.status_first > start) start = previous.status_first;
    return start;
  endfunction

  // The unit reads some rays of a waiting job ahead, so the start can move
  // while the status write is awaited
  task expect_stall(chf_job job);
    longint start;
    require(job.policy == POLICY_STALLED, "a job that the model predicts stalled");
    forever begin
      start = stall_start(job);
      if (job.status_seen) break;
      if (now_cycle > start + STALL_BOUND + 16) begin
        tb_error($sformatf(
                 "%s: no status write within %0d cycles of %0d", job.name(), STALL_BOUND, start));
        return;
      end
      env.wait_cycles(1);
    end
    if (job.status_first < take_accept)
      tb_error($sformatf(
               "%s: stalled status presented at %0d, before the COMMIT accepted at %0d that completes the stall",
               job.name(),
               job.status_first,
               take_accept
               ));
    tb_info($sformatf(
            "%s: status %s presented at %0d, %0d cycles after %0d",
            job.name(),
            job_status_name(
                job.status_word[7:0]
            ),
            job.status_first,
            job.status_first - start,
            start
            ));
    if (job.status_first > start + STALL_BOUND)
      tb_error($sformatf(
               "%s: stalled status written %0d cycles after %0d, bound %0d",
               job.name(),
               job.status_first - start,
               start,
               STALL_BOUND
               ));
  endtask

  function chf_job ray_job(int count, bit [7:0] seq);
    chf_job job;
    job = env.new_job(count, seq);
    env.gen_scene_rays(job);
    return job;
  endfunction

  // The unit need not fetch ahead of a waiting job, so a descriptor that is
  // never read is only noted
  task wait_fetched(chf_job job);
    int waited;
    waited = 0;
    while (last_beat(
        env.ring.entry_address(job.ring_index), 32
    ) < 0 && waited < 2000) begin
      env.wait_cycles(16);
      waited += 16;
    end
    if (waited >= 2000) tb_info($sformatf("%s: descriptor not fetched ahead", job.name()));
    else tb_info($sformatf("%s: descriptor fetched ahead", job.name()));
  endtask

  task setup();
    env.standard_setup();
    env.build_random_scene(8);
    env.load_instances();
    default_params(40);
    env.axi.log_reads = 1;
  endtask

  // A COMMIT that finds a free slot takes it at its own write
  task next_epoch();
    bit accepted;
    env.reg_write_ok(REG_K, 32'(700 + 100 * env.epochs.commits));
    env.commit(accepted);
    take_cycle  = env.axil.last_cycle;
    take_accept = env.axil.accept_cycle;
    if (!accepted) tb_error("COMMIT refused");
    env.wait_staging_free();
  endtask

  task held_commit();
    bit [31:0] value;
    bit        accepted;
    env.reg_write_ok(REG_K, 32'(700 + 100 * env.epochs.commits));
    env.commit(accepted);
    if (!accepted) tb_error("COMMIT refused with every slot live");
    env.reg_read_value(REG_STATUS, value);
    if (!value[STATUS_COMMIT_PENDING]) tb_error("COMMIT not held with every epoch slot live");
    cover_hit(COVER_EPOCHS, 5);
  endtask

  task expect_current(int seq, string what);
    env.reg_expect(REG_EPOCH_CURRENT, 32'(seq), 32'hFF, what);
  endtask

  task ordinary_job();
    chf_job job;
    job = scene_job(32);
    env.submit(job);
    env.wait_done();
    require(job.status_word[7:0] == JS_OK && job.results.num() == 32,
            "an ordinary job after the waiting one");
  endtask

  // ==========================================================================
  // Every slot held behind the waiting job
  // ==========================================================================

  // Epoch 1, then X for a future epoch with one job behind it per epoch
  // until all four slots are held
  task hold_behind(int target, output chf_job waiter, output chf_job behind[$]);
    setup();
    next_epoch();
    waiter = ray_job(16, 8'(target));
    env.submit(waiter);
    for (int e = 1; e <= 3; e++) begin
      if (e > 1) next_epoch();
      behind.push_back(ray_job(16, 8'(e)));
      env.submit(behind[behind.size()-1]);
    end
    next_epoch();
  endtask

  // X names EPOCH_CURRENT + 1 once every slot is held, and the next COMMIT is held
  task stall_held_commit();
    chf_job waiter;
    chf_job behind [$];
    hold_behind(5, waiter, behind);
    held_commit();
    env.enable(1);
    expect_stall(waiter);
    env.wait_done();
    env.wait_staging_free();
    expect_current(5, "EPOCH_CURRENT after the held COMMIT");
    ordinary_job();
  endtask

  // X names EPOCH_CURRENT + 2 with every slot held
  task stall_ahead();
    chf_job waiter;
    chf_job behind [$];
    hold_behind(6, waiter, behind);
    env.enable(1);
    expect_stall(waiter);
    env.wait_done();
    expect_current(4, "EPOCH_CURRENT after the stalled job");
    ordinary_job();
  endtask

  // ==========================================================================
  // A slot free and two COMMITs
  // ==========================================================================

  // X names EPOCH_CURRENT + 2 at ENABLE, with one slot free. With jobs
  // behind it, COMMIT (4) completes the stall, and without them X binds.
  // With +late_commit, COMMIT (4) follows the lookup of X.
  task free_slot(bit with_behind);
    chf_job waiter;
    chf_job behind   [$];
    bit     accepted;
    setup();
    next_epoch();
    waiter = ray_job(16, 8'd5);
    env.submit(waiter);
    if (with_behind) begin
      behind.push_back(ray_job(16, 8'd1));
      env.submit(behind[0]);
    end
    next_epoch();
    if (with_behind) begin
      behind.push_back(ray_job(16, 8'd2));
      env.submit(behind[1]);
    end
    next_epoch();
    env.enable(1);
    if (late_commit) begin
      int waited;
      waited = 0;
      while (last_beat(
          env.ring.entry_address(waiter.ring_index), 32
      ) < 0 && waited < 20000) begin
        env.wait_cycles(16);
        waited += 16;
      end
      require(waited < 20000, "the descriptor of X read before COMMIT (4)");
      env.wait_cycles(600);
      if (waiter.status_seen) tb_error("X failed while an epoch slot was free");
    end
    next_epoch();
    env.reg_write_ok(REG_K, 32'd1900);
    env.commit(accepted);
    if (!accepted) tb_error("COMMIT of epoch 5 refused");
    if (with_behind) begin
      expect_stall(waiter);
    end else begin
      require(waiter.policy == POLICY_BIND, "a job that the model predicts bound");
      if (waiter.takes_behind >= 0) tb_error("waiting job without jobs behind it saw one");
    end
    env.wait_done();
    env.wait_staging_free();
    expect_current(5, "EPOCH_CURRENT after COMMIT (5)");
    if (!with_behind)
      require(waiter.status_word[7:0] == JS_OK && waiter.results.num() == int'(waiter.count),
              "the waiting job bound to epoch 5");
    ordinary_job();
  endtask

  // ==========================================================================
  // Stall condition met at the waiting job's own take
  // ==========================================================================

  // Sequence S4. COMMIT (4) fills the last slot three takes after Y was
  // posted, and it is the epoch that X waits for, so X binds. ENABLE is set
  // before COMMIT (4), or before the first post with +early_enable.
  task stall_own_take();
    chf_job waiter;
    chf_job behind;
    setup();
    next_epoch();
    if (early_enable) env.enable(1);
    waiter = ray_job(16, 8'd4);
    env.submit(waiter);
    behind = ray_job(16, 8'd1);
    env.submit(behind);
    if (early_enable) wait_fetched(behind);
    next_epoch();
    next_epoch();
    if (!early_enable) env.enable(1);
    next_epoch();
    require(waiter.policy == POLICY_BIND, "a job that the model predicts bound");

    env.wait_done();
    expect_current(4, "EPOCH_CURRENT after COMMIT (4)");
    require(waiter.status_word[7:0] == JS_OK && waiter.results.num() == int'(waiter.count),
            "X bound to epoch 4 at the take that fills the last slot");
    require(behind.status_word[7:0] == JS_OK && behind.results.num() == int'(behind.count),
            "Y bound to epoch 1");
    ordinary_job();
  endtask

  // ==========================================================================
  // Sequence S1 with the unit enabled throughout
  // ==========================================================================

  // The jobs behind X are fetched before they are looked up, which must not
  // release the epochs that they name
  task stall_enabled();
    chf_job waiter;
    chf_job behind   [$];
    bit     accepted;
    setup();
    next_epoch();
    env.enable(1);
    waiter = ray_job(16, 8'd5);
    env.submit(waiter);
    for (int e = 1; e <= 3; e++) begin
      if (e > 1) next_epoch();
      behind.push_back(ray_job(16, 8'(e)));
      env.submit(behind[behind.size()-1]);
      wait_fetched(behind[behind.size()-1]);
    end
    next_epoch();

    // COMMIT (5) is held or takes a slot released after the stall
    env.reg_write_ok(REG_K, 32'd1900);
    env.commit(accepted);
    if (!accepted) tb_error("COMMIT of epoch 5 refused");
    expect_stall(waiter);

    env.wait_done();
    env.wait_staging_free();
    expect_current(5, "EPOCH_CURRENT after COMMIT (5)");
    require(waiter.status_word[7:0] == JS_EPOCH_STALLED, "X failed with EPOCH_STALLED");
    foreach (behind[i])
      require(
          behind[i].status_word[7:0] == JS_OK && behind[i].results.num() == int'(behind[i].count),
          $sformatf("Y%0d bound to epoch %0d", i + 1, i + 1));
    ordinary_job();
  endtask

  // ==========================================================================
  // Design review H1 with the epochs superseded before the jobs behind
  // ==========================================================================

  // Epochs 5 to 7 are held by jobs whose result writes are held. X names
  // EPOCH_CURRENT + 1, so it binds once the held COMMIT takes a slot, and the
  // jobs behind it bind or fail with EPOCH_RETIRED.
  task waiter_old_epochs();
    chf_job holders[$];
    chf_job waiter;
    chf_job behind [$];
    setup();
    for (int e = 1; e <= 5; e++) next_epoch();
    env.enable(1);
    wait_retired(4);
    env.axi.hold_writes = 1;
    cover_hit(COVER_BACKPRESS, BP_HOLD);
    for (int e = 5; e <= 7; e++) begin
      holders.push_back(scene_job(24));
      env.submit(holders[holders.size()-1]);
      next_epoch();
    end
    expect_current(8, "EPOCH_CURRENT with four epochs live");
    waiter = ray_job(16, 8'd9);
    env.submit(waiter);
    for (int e = 5; e <= 7; e++) begin
      behind.push_back(ray_job(16, 8'(e)));
      env.submit(behind[behind.size()-1]);
    end
    env.wait_cycles(1000);
    held_commit();
    env.wait_cycles(1000);
    env.axi.hold_writes = 0;
    env.wait_done();
    env.wait_staging_free();
    expect_current(9, "EPOCH_CURRENT after the held COMMIT");
    require(waiter.policy == POLICY_BIND && waiter.status_word[7:0] == JS_OK,
            "the waiting job bound to epoch 9");
    ordinary_job();
  endtask

  virtual task run();
    case (name)
      "stall_held_commit": stall_held_commit();
      "stall_ahead":       stall_ahead();
      "stall_free_slot":   free_slot(1);
      "bind_free_slot":    free_slot(0);
      "waiter_old_epochs": waiter_old_epochs();
      "stall_own_take":    stall_own_take();
      "stall_enabled":     stall_enabled();
      default:             tb_error($sformatf("no stall case %s", name));
    endcase
  endtask
endclass

function automatic chf_test create_stall_test(string name);
  chf_stall_test test;
  if (!(name inside {"stall_held_commit", "stall_ahead", "stall_free_slot", "bind_free_slot",
                     "waiter_old_epochs", "stall_own_take", "stall_enabled"}))
    return null;
  test = new(name);
  return test;
endfunction

function automatic chf_test create_epoch_test(string name);
  chf_epoch_test test;
  if (!(name inside {"commit_in_flight", "staging_busy", "epoch_wait", "retired_epoch", "abort_running",
                     "abort_unfetched", "abort_commit_pending", "invalidate", "invalidate_inflight"}))
    return create_stall_test(name);
  test = new(name);
  return test;
endfunction
