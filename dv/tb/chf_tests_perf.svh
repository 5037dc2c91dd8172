// ============================================================================
// chf_tests_perf.svh : step rate and commit latency measurements
// ============================================================================

class chf_perf_test extends chf_test;
  int rays;
  int job_size;
  bit short_run;

  function new(string name);
    super.new(name);
    rays      = 4096;
    job_size  = 512;
    short_run = 0;
    void'($value$plusargs("rays=%d", rays));
    if ($test$plusargs("short")) short_run = 1;
    budget = 200000 + 400 * longint'(rays);
  endfunction

  // Small assets, so that the working set fits the 128-brick cache
  task perf_scene();
    chf_asset assets[$];
    env.standard_setup();
    assets.push_back(env.scene.bake_one(SHAPE_SPHERE, 0.7, 0.0, 0.0, 1, 1, 1));
    assets.push_back(env.scene.bake_one(SHAPE_BOX, 0.6, 0.45, 0.55, 1, 1, 1));
    assets.push_back(env.scene.bake_one(SHAPE_TORUS, 0.75, 0.25, 0.0, 1, 1, 1));
    for (int n = 0; n < 16; n++)
      void'(env.scene.place(
          assets[n%3], 8.0 + 7.0 * (n % 4), 8.0 + 7.0 * (n / 4), 16.0, 0.5, 0.2 * (n % 5), 0.08
      ));
    env.load_instances();
    env.set_params(16'd1024, 16'd262, 16'd96, 16'd24576);
    env.commit_now();
    tb_info($sformatf("perf scene: %0d bricks", env.scene.next_slot));
  endtask

  // Long rays across the lattice, so that the slots stay full
  function void lattice_ray(chf_job job, int index);
    real origin   [3];
    real direction[3];
    real length;
    int  found    [$];
    origin    = '{2.0, env.rng.uniform(5.0, 31.0), 16.0 + env.rng.uniform(-1.5, 1.5)};
    direction = '{1.0, env.rng.uniform(-0.15, 0.15), env.rng.uniform(-0.05, 0.05)};
    length    = env.rng.uniform(30.0, 38.0);
    env.scene.write_ray(job.ray_address(index), origin, direction, env.rng.uniform(0.0, 0.2),
                        length, 32'(index));
    env.scene.near_instances(origin, direction, length, 3.0, found);
    while (found.size() > 8) void'(found.pop_back());
    while (found.size() < 8) begin
      int pick;
      bit seen;
      pick = env.rng.range(0, env.scene.instances.size() - 1);
      seen = 0;
      foreach (found[i]) if (found[i] == pick) seen = 1;
      if (!seen) found.push_back(pick);
    end
    env.scene.write_list(job.list_address(index), 8, found);
  endfunction

  function chf_job perf_job(int count, int seq_ahead = 0);
    chf_job job;
    job = env.new_job(count, env.epochs.current_seq() + 8'(seq_ahead));
    for (int i = 0; i < count; i++) lattice_ray(job, i);
    return job;
  endfunction

  task read_counter(int index, output longint value, output longint cycle);
    bit [31:0] word;
    env.reg_read_value(REG_STAT + 32'(4 * index), word);
    value = longint'(word);
    cycle = env.axil.last_cycle;
  endtask

  task wait_admits(longint target);
    longint value;
    longint cycle;
    forever begin
      read_counter(12, value, cycle);
      if (value >= target) break;
      env.wait_cycles(16);
    end
  endtask

  task warm_up();
    chf_job warm;
    warm = perf_job(256);
    env.submit(warm);
    env.enable(1);
    env.wait_done();
  endtask

  // ==========================================================================
  // Step rate in steady state
  // ==========================================================================

  task step_rate();
    chf_job        jobs    [ $];
    bit     [31:0] first   [14];
    bit     [31:0] last    [14];
    real           steps;
    real           cycles;
    real           lookups;
    perf_scene();
    warm_up();
    env.reg_write_ok(REG_STAT_CLEAR, 32'h1);
    for (int done = 0; done < rays; done += job_size)
      jobs.push_back(perf_job((rays - done < job_size) ? rays - done : job_size));
    foreach (jobs[j]) env.post(jobs[j]);
    env.advance_tail();
    if (env.stats) begin
      wait_admits(300);
      env.read_stats(first);
      wait_admits(longint'(rays) - (short_run ? 100 : 300));
      env.read_stats(last);
    end
    env.wait_done();
    if (!env.stats) begin
      tb_info("statistics counters are absent in this build; perf checks correctness only");
      return;
    end
    steps   = real'(last[1] - first[1]);
    cycles  = real'(last[0] - first[0]);
    lookups = real'(last[6] - first[6]);
    if (steps == 0.0 || cycles == 0.0) begin
      tb_error("no steps or cycles counted in the steady window");
      return;
    end
    tb_metric("steady_cycles", cycles);
    tb_metric("steps_per_cycle", steps / cycles);
    tb_metric("passes_per_step", real'(last[2] - first[2]) / steps);
    tb_metric("two_pass_per_step", real'(last[3] - first[3]) / steps);
    tb_metric("replays_per_step", real'(last[4] - first[4]) / steps);
    tb_metric("tokens_per_step", real'(last[5] - first[5]) / steps);
    tb_metric("hit_rate", (lookups > 0.0) ? real'(last[7] - first[7]) / lookups : 0.0);
    tb_metric("steps_per_ray", (last[10] > first[10]) ? steps / real'(last[10] - first[10]) : 0.0);
    tb_metric("rays_in_flight", real'(first[12] - first[10] + last[12] - last[10]) / 2.0);
    tb_target("steps_per_cycle", steps / cycles, 0.8, 1);
    tb_target("hit_rate", (lookups > 0.0) ? real'(last[7] - first[7]) / lookups : 0.0, 0.99, 1);
  endtask

  // ==========================================================================
  // Commit latency and throughput around a commit
  // ==========================================================================

  // The first job fills a part of the slots, so only the commit delays the next
  task commit_latency();
    chf_job    running;
    chf_job    waiting;
    bit [31:0] wait_count;
    env.reg_write_ok(REG_STAT_CLEAR, 32'h1);
    running = perf_job(128);
    waiting = perf_job(64, 1);
    env.post(running);
    env.post(waiting);
    env.advance_tail();
    env.reg_write_ok(REG_K, 32'd1050);
    if (env.stats) wait_admits(128);
    else env.wait_cycles(1500);
    env.commit_now();
    env.wait_cycles(400);
    env.reg_read_value(REG_STAT + 32'(4 * 13), wait_count);
    env.wait_done();
    if (!env.stats) return;
    tb_metric("commit_wait", real'(wait_count));
    tb_target("commit_wait", real'(wait_count), 16.0, 0);
  endtask

  task commit_rate();
    chf_job        old_jobs     [$];
    chf_job        after;
    longint        sample_cycle [$];
    longint        sample_steps [$];
    longint        commit_cycle;
    longint        value;
    longint        cycle;
    longint        half;
    int            before_rays;
    bit            sampling;
    bit     [31:0] wait_count;

    half        = short_run ? 500 : 2000;
    before_rays = rays / 2;
    perf_scene();
    warm_up();
    commit_latency();
    env.reg_write_ok(REG_STAT_CLEAR, 32'h1);
    for (int done = 0; done < before_rays; done += job_size)
      old_jobs.push_back(perf_job((before_rays - done < job_size) ? before_rays - done : job_size));
    after = perf_job(rays - before_rays, 1);
    foreach (old_jobs[j]) env.post(old_jobs[j]);
    env.post(after);
    env.advance_tail();
    env.reg_write_ok(REG_K, 32'd1100);
    if (!env.stats) begin
      env.wait_cycles(2000);
      env.commit_now();
      env.wait_done();
      tb_info("statistics counters are absent in this build; commit_perf checks correctness only");
      return;
    end

    // STEPS sampled every 100 cycles beside the commit
    sampling = 1;
    fork
      while (sampling) begin
        read_counter(1, value, cycle);
        sample_cycle.push_back(cycle);
        sample_steps.push_back(value);
        env.wait_cycles(100);
      end
    join_none
    wait_admits(longint'(before_rays));
    commit_cycle = env.tb.cycle;
    env.commit_now();
    env.wait_cycles(int'(2 * half + 200));
    sampling = 0;
    env.wait_cycles(200);
    env.reg_read_value(REG_STAT + 32'(4 * 13), wait_count);
    env.wait_done();

    tb_metric("commit_wait_loaded", real'(wait_count));
    begin
      longint steps_at[3];
      longint cycles_at[3];
      longint marks[3];
      real    steady;
      real    around;
      marks = '{commit_cycle - 3 * half, commit_cycle - half, commit_cycle + half};
      for (int m = 0; m < 3; m++) begin
        steps_at[m]  = -1;
        cycles_at[m] = 0;
        foreach (sample_cycle[i]) begin
          if (sample_cycle[i] >= marks[m]) begin
            steps_at[m]  = sample_steps[i];
            cycles_at[m] = sample_cycle[i];
            break;
          end
        end
      end
      if (steps_at[0] < 0 || steps_at[2] < 0 || cycles_at[1] <= cycles_at[0] || cycles_at[2] <= cycles_at[1]) begin
        tb_error("STEPS samples do not cover the window around the commit");
        return;
      end
      steady = real'(steps_at[1] - steps_at[0]) / real'(cycles_at[1] - cycles_at[0]);
      around = real'(steps_at[2] - steps_at[1]) / real'(cycles_at[2] - cycles_at[1]);
      tb_metric("steady_steps_per_cycle", steady);
      tb_metric("commit_steps_per_cycle", around);
      tb_metric("commit_throughput_ratio", (steady > 0.0) ? around / steady : 0.0);
      tb_target("commit_throughput_ratio", (steady > 0.0) ? around / steady : 0.0, 0.9, 1);
    end
  endtask

  virtual task run();
    if (name == "perf") step_rate();
    else commit_rate();
  endtask
endclass

function automatic chf_test create_perf_test(string name);
  chf_perf_test test;
  if (!(name inside {"perf", "commit_perf"})) return null;
  test = new(name);
  return test;
endfunction
