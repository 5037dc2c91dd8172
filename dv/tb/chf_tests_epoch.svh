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

function automatic chf_test create_epoch_test(string name);
  chf_epoch_test test;
  if (!(name inside {"commit_in_flight", "staging_busy", "epoch_wait", "retired_epoch", "abort_running",
                     "abort_unfetched", "abort_commit_pending", "invalidate", "invalidate_inflight"}))
    return null;
  test = new(name);
  return test;
endfunction
