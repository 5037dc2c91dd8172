// ============================================================================
// chf_tests_perf.svh : step rate and commit latency measurements
// ============================================================================

// ============================================================================
// Step pipeline probe records
// ============================================================================

typedef struct {
  bit                  reset;
  bit                  pass_valid;
  chf_pkg::pass_kind_e pass_kind;
  int                  pass_slot;
  bit                  pass_first;
  bit [7:0]            pass_mask;
  bit                  sample_valid;
  bit                  sample_park;
  chf_pkg::pass_kind_e sample_kind;
  int                  pending;
  bit                  writeback_valid;
  int                  writeback_slot;
  bit                  writeback_step;
  bit                  writeback_done;
  bit                  admit_valid;
  int                  admit_epoch;
  bit                  free_valid;
  bit                  token_request;
  int                  token_epoch;
  int                  lookups;
  int                  hits;
  int                  misses;
  int                  conflicts;
  bit                  brick_request;
  bit                  brick_beat;
  bit                  brick_last;
} chf_probe_event;

// Totals run from reset, so a test takes differences between snapshots. The
// histograms and cause counts only grow while the window is open.
class chf_probe_log;
  localparam int FILL_SHADOW = 16;
  localparam int BINS = 9;
  localparam int SLOTS = chf_pkg::MAX_SLOTS;

  static longint cycles;
  static longint steps;
  static longint admits;
  static longint frees;
  static int     occupied;
  static int     bricks_outstanding;
  static longint last_fill_beat;

  static bit     window;
  static longint window_cycles;
  static longint window_steps;
  static longint occupied_sum;
  static int     occupied_min;
  static int     occupied_max;
  static longint selected_bins      [ BINS];
  static longint pass_bins          [ BINS];
  static longint replay_bins        [ BINS];
  static longint replay_groups;
  static longint lookups;
  static longint hits;
  static longint lane_miss;
  static longint lane_subbank;
  static longint lane_fill;
  static longint lane_mshr_full;
  static longint pending_parked;
  static longint pending_replayed;

  static int     slot_selected      [SLOTS];
  static int     slot_passes        [SLOTS];
  static int     slot_replays       [SLOTS];
  static bit     slot_open          [SLOTS];

  static longint token_cycle;
  static int     token_epoch;
  static longint first_admit_cycle;

  static function void open_window();
    window           = 1;
    window_cycles    = 0;
    window_steps     = 0;
    occupied_sum     = 0;
    occupied_min     = 1 << 30;
    occupied_max     = 0;
    replay_groups    = 0;
    lookups          = 0;
    hits             = 0;
    lane_miss        = 0;
    lane_subbank     = 0;
    lane_fill        = 0;
    lane_mshr_full   = 0;
    pending_parked   = 0;
    pending_replayed = 0;
    for (int i = 0; i < BINS; i++) begin
      selected_bins[i] = 0;
      pass_bins[i]     = 0;
      replay_bins[i]   = 0;
    end
  endfunction

  static function void close_window();
    window = 0;
  endfunction

  static function void arm_commit();
    token_cycle       = -1;
    token_epoch       = -1;
    first_admit_cycle = -1;
  endfunction

  static function int bin(int value);
    return (value < BINS - 1) ? value : BINS - 1;
  endfunction

  static function void clock(chf_probe_event e, int mshrs);
    if (e.reset) begin
      occupied           = 0;
      bricks_outstanding = 0;
      foreach (slot_open[i]) slot_open[i] = 0;
      return;
    end
    cycles++;

    // Occupancy
    if (e.admit_valid) begin
      admits++;
      occupied++;
      if (token_epoch >= 0 && first_admit_cycle < 0 && e.admit_epoch == token_epoch)
        first_admit_cycle = now_cycle;
    end
    if (e.free_valid) begin
      frees++;
      occupied--;
    end
    if (e.token_request && token_cycle < 0 && first_admit_cycle < 0 && token_epoch < 0) begin
      token_cycle = now_cycle;
      token_epoch = e.token_epoch;
    end

    // Brick fills outstanding, taken as the MSHRs in use
    if (e.brick_request) bricks_outstanding++;
    if (e.brick_last) bricks_outstanding--;
    if (e.brick_beat) last_fill_beat = cycles;

    // Groups and passes per step
    if (e.pass_valid && e.pass_kind inside {chf_pkg::PASS_STEP, chf_pkg::PASS_REPLAY}) begin
      if (e.pass_first && e.pass_kind == chf_pkg::PASS_STEP) begin
        slot_selected[e.pass_slot] = $countones(e.pass_mask);
        slot_passes[e.pass_slot]   = 0;
        slot_replays[e.pass_slot]  = 0;
        slot_open[e.pass_slot]     = 1;
      end
      if (e.pass_first && e.pass_kind == chf_pkg::PASS_REPLAY) begin
        slot_replays[e.pass_slot]++;
        if (window) replay_groups++;
      end
      slot_passes[e.pass_slot]++;
    end
    if (e.writeback_valid && e.writeback_step) begin
      steps++;
      if (window) begin
        window_steps++;
        if (slot_open[e.writeback_slot]) begin
          selected_bins[bin(slot_selected[e.writeback_slot])]++;
          pass_bins[bin(slot_passes[e.writeback_slot])]++;
          replay_bins[bin(slot_replays[e.writeback_slot])]++;
        end
      end
    end
    if (e.writeback_valid && (e.writeback_step || e.writeback_done))
      slot_open[e.writeback_slot] = 0;

    if (!window) return;
    window_cycles++;
    occupied_sum += occupied;
    if (occupied < occupied_min) occupied_min = occupied;
    if (occupied > occupied_max) occupied_max = occupied;

    // Lookups and replayed lanes by cause
    lookups += e.lookups;
    hits += e.hits;
    lane_miss += e.misses;
    if (e.conflicts > 0) begin
      if (bricks_outstanding >= mshrs) lane_mshr_full += e.conflicts;
      else if (cycles - last_fill_beat <= FILL_SHADOW) lane_fill += e.conflicts;
      else lane_subbank += e.conflicts;
    end
    if (e.sample_valid && e.sample_kind inside {chf_pkg::PASS_STEP, chf_pkg::PASS_REPLAY}) begin
      if (e.sample_park) pending_parked += e.pending;
      else pending_replayed += e.pending;
    end
  endfunction
endclass

// ============================================================================
// Scheduler issue causes
// ============================================================================

typedef struct {
  bit reset;
  bit take;
  bit token_take;
  bit can_issue;
  bit pick_valid;
  int credits;
  int ready;
  int pipeline;
  int undecided;
  int decided;
  int fifo;
  int returned;
  bit issue_valid;
  bit issue_replay;
  bit issue_finish;
  bit writeback;
  int pick_slot;
  int writeback_slot;
} chf_issue_event;

// Every cycle of the window is one issue or one idle cycle by its cause.
// Credits are counted where they are held: in the scheduler's own stages
// from the pick to the issue register, in box records not yet decided (two
// each), in decided passes not yet built, and in the pass FIFO. The step
// loop runs from a ray's pick to its write-back.
class chf_issue_log;
  localparam int SLOTS = chf_pkg::MAX_SLOTS;

  static bit     window;
  static longint cycles;
  static longint ray_issues;
  static longint token_issues;
  static longint replay_issues;
  static longint finish_issues;
  static longint writebacks;
  static longint idle_credit;
  static longint idle_credit_ready;
  static longint idle_empty;
  static longint ready_sum;
  static longint returned_sum;
  static longint held_sum          [    4];
  static longint held_idle_sum     [    4];
  static longint credit_mismatch;
  static longint picked_at         [SLOTS];
  static longint loop_sum;
  static longint loop_count;
  static longint loop_min;
  static longint loop_max;

  static function void open_window();
    window            = 1;
    cycles            = 0;
    ray_issues        = 0;
    token_issues      = 0;
    replay_issues     = 0;
    finish_issues     = 0;
    writebacks        = 0;
    idle_credit       = 0;
    idle_credit_ready = 0;
    idle_empty        = 0;
    ready_sum         = 0;
    returned_sum      = 0;
    credit_mismatch   = 0;
    loop_sum          = 0;
    loop_count        = 0;
    loop_min          = 1 << 30;
    loop_max          = 0;
    foreach (picked_at[i]) picked_at[i] = -1;
    for (int i = 0; i < 4; i++) begin
      held_sum[i]      = 0;
      held_idle_sum[i] = 0;
    end
  endfunction

  static function void close_window();
    window = 0;
  endfunction

  static function void clock(chf_issue_event e, int depth);
    int held[4];
    if (e.reset || !window) return;
    cycles++;
    held = '{e.pipeline, 2 * e.undecided, e.decided, e.fifo};

    // Pick outcome
    if (e.take) begin
      if (e.token_take) token_issues++;
      else ray_issues++;
    end else if (!e.can_issue) begin
      idle_credit++;
      if (e.pick_valid) idle_credit_ready++;
      for (int i = 0; i < 4; i++) held_idle_sum[i] += held[i];
    end else begin
      idle_empty++;
    end

    // Credit places
    if (e.credits - e.returned + held[0] + held[1] + held[2] + held[3] != depth) credit_mismatch++;
    for (int i = 0; i < 4; i++) held_sum[i] += held[i];
    ready_sum += e.ready;
    returned_sum += e.returned;

    // Issued records and write-backs
    if (e.issue_valid && e.issue_replay) replay_issues++;
    if (e.issue_valid && e.issue_finish) finish_issues++;
    if (e.writeback) writebacks++;

    // Step loop
    if (e.writeback && picked_at[e.writeback_slot] >= 0) begin
      longint loop;
      loop = cycles - picked_at[e.writeback_slot];
      loop_sum += loop;
      loop_count++;
      if (loop < loop_min) loop_min = loop;
      if (loop > loop_max) loop_max = loop;
      picked_at[e.writeback_slot] = -1;
    end
    if (e.take && !e.token_take) picked_at[e.pick_slot] = cycles;
  endfunction

  static function real share(longint count);
    return (cycles > 0) ? real'(count) / real'(cycles) : 0.0;
  endfunction

  static function void report();
    string places[4] = '{"pipeline", "undecided", "decided", "fifo"};
    tb_metric("issue_window_cycles", real'(cycles));
    tb_metric("issue_ray_share", share(ray_issues));
    tb_metric("issue_token_share", share(token_issues));
    tb_metric("issue_replay_share", share(replay_issues));
    tb_metric("issue_finish_share", share(finish_issues));
    tb_metric("issue_writeback_share", share(writebacks));
    tb_metric("idle_credit_share", share(idle_credit));
    tb_metric("idle_credit_ready_share", share(idle_credit_ready));
    tb_metric("idle_no_ready_share", share(idle_empty));
    tb_metric("ready_slots_mean", share(ready_sum));
    tb_metric("credits_returned_per_cycle", share(returned_sum));
    if (loop_count > 0) begin
      tb_metric("step_loop_mean", real'(loop_sum) / real'(loop_count));
      tb_metric("step_loop_min", real'(loop_min));
      tb_metric("step_loop_max", real'(loop_max));
    end
    for (int i = 0; i < 4; i++) begin
      tb_metric({"credits_held_", places[i], "_mean"}, share(held_sum[i]));
      tb_metric({"credits_held_", places[i], "_idle_mean"},
                (idle_credit > 0) ? real'(held_idle_sum[i]) / real'(idle_credit) : 0.0);
    end
    if (credit_mismatch > 0)
      tb_error($sformatf("credit places do not add up to the pool in %0d cycles", credit_mismatch));
  endfunction
endclass

// ============================================================================
// Target conditions
// ============================================================================

localparam int TARGET_RAY_SLOTS = 256;
localparam longint TARGET_COMMIT_WINDOW = 4000;

// The step rate and hit rate are stated for 256 rays in flight
function automatic string slots_outside(bit [31:0] config_word);
  if (int'(config_word[8:0]) == TARGET_RAY_SLOTS) return "";
  return $sformatf("%0d ray slots, not %0d", config_word[8:0], TARGET_RAY_SLOTS);
endfunction

function automatic string window_outside(longint half);
  if (2 * half == TARGET_COMMIT_WINDOW) return "";
  return $sformatf("%0d cycles around the commit, not %0d", 2 * half, TARGET_COMMIT_WINDOW);
endfunction

// ============================================================================
// Slot occupancy from the statistics counters
// ============================================================================

localparam int OCCUPANCY_PERIOD = 200;
localparam int OCCUPANCY_SAMPLES = 8;

// Each sample reads RAYS on both sides of ADMITS and takes the mean, so that
// rays finishing between the reads do not bias the count either way
class chf_occupancy;
  chf_env env;
  bit     running;
  int     samples;
  real    total;
  real    lowest;

  function new(chf_env env);
    this.env = env;
    running  = 0;
    samples  = 0;
    total    = 0.0;
    lowest   = 0.0;
  endfunction

  task read_in_flight(output real in_flight);
    bit [31:0] rays_before;
    bit [31:0] admits;
    bit [31:0] rays_after;
    env.reg_read_value(REG_STAT + 32'(4 * chf_pkg::STAT_RAYS), rays_before);
    env.reg_read_value(REG_STAT + 32'(4 * chf_pkg::STAT_ADMITS), admits);
    env.reg_read_value(REG_STAT + 32'(4 * chf_pkg::STAT_RAYS), rays_after);
    in_flight = (real'(int'(admits - rays_before)) + real'(int'(admits - rays_after))) / 2.0;
  endtask

  task start();
    running = 1;
    samples = 0;
    total   = 0.0;
    lowest  = 1.0e9;
    if (!env.stats) return;
    fork
      while (running) begin
        real in_flight;
        read_in_flight(in_flight);
        if (running) begin
          samples++;
          total += in_flight;
          if (in_flight < lowest) lowest = in_flight;
        end
        env.wait_cycles(OCCUPANCY_PERIOD);
      end
    join_none
  endtask

  function void stop();
    running = 0;
  endfunction

  function real mean();
    return (samples > 0) ? total / real'(samples) : 0.0;
  endfunction

  // At least every slot but one busy, against the build's ray count in CONFIG
  function void check(bit [31:0] config_word);
    int slots;
    slots = int'(config_word[8:0]);
    if (!env.stats) begin
      tb_info("statistics counters are absent in this build; slot occupancy is not measured");
      return;
    end
    tb_metric("slots_occupied_samples", real'(samples));
    tb_metric("slots_occupied_min", (samples > 0) ? lowest : 0.0);
    tb_target_under((samples >= OCCUPANCY_SAMPLES) ? "" : $sformatf(
                    "%0d samples in the window, fewer than %0d", samples, OCCUPANCY_SAMPLES),
                    "slots_occupied_mean", mean(), real'(slots - 1), 1);
  endfunction
endclass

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
    chf_job              jobs      [ $];
    bit           [31:0] first     [14];
    bit           [31:0] last      [14];
    chf_occupancy        occupancy;
    real                 steps;
    real                 cycles;
    real                 lookups;
    perf_scene();
    warm_up();
    env.reg_write_ok(REG_STAT_CLEAR, 32'h1);
    for (int done = 0; done < rays; done += job_size)
      jobs.push_back(perf_job((rays - done < job_size) ? rays - done : job_size));
    foreach (jobs[j]) env.post(jobs[j]);
    env.advance_tail();
    occupancy = new(env);
    if (env.stats) begin
      wait_admits(300);
      env.read_stats(first);
      chf_issue_log::open_window();
      occupancy.start();
      wait_admits(longint'(rays) - (short_run ? 100 : 300));
      occupancy.stop();
      chf_issue_log::close_window();
      env.read_stats(last);
    end
    env.wait_done();
    occupancy.check(env.config_word);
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
    tb_metric("hit_rate", (lookups > 0.0) ? 1.0 - real'(last[8] - first[8]) / lookups : 0.0);
    tb_metric("served_rate", (lookups > 0.0) ? real'(last[7] - first[7]) / lookups : 0.0);
    tb_metric("steps_per_ray", (last[10] > first[10]) ? steps / real'(last[10] - first[10]) : 0.0);
    tb_metric("rays_in_flight", real'(first[12] - first[10] + last[12] - last[10]) / 2.0);
    chf_issue_log::report();
    tb_target_under(slots_outside(env.config_word), "steps_per_cycle", steps / cycles, 0.8, 1);
    tb_target_under(slots_outside(env.config_word), "hit_rate",
                    (lookups > 0.0) ? 1.0 - real'(last[8] - first[8]) / lookups : 0.0, 0.99, 1);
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
      tb_target_under(window_outside(half), "commit_throughput_ratio",
                      (steady > 0.0) ? around / steady : 0.0, 0.9, 1);
    end
  endtask

  virtual task run();
    if (name == "perf") step_rate();
    else commit_rate();
  endtask
endclass

// ============================================================================
// Baked scene under load: step rate and commit latency
// ============================================================================

class chf_overlap_test extends chf_scene_test;
  localparam longint ADMIT_LIMIT = 100000;
  bit short_run;
  int job_rays;
  chf_job run_jobs[$];

  function new(string name);
    super.new(name);
    budget    = 4000000;
    short_run = $test$plusargs("short");
    job_rays  = 0;
    void'($value$plusargs("job_rays=%d", job_rays));
  endfunction

  task wait_probe_admits(longint target);
    while (chf_probe_log::admits < target) env.wait_cycles(8);
  endtask

  // Counter value and the probe totals in the cycle its read returned
  task snapshot(int index, output longint value, output longint probe_cycles,
                output longint probe_steps);
    bit [31:0] word;
    word = 0;
    if (env.stats) env.reg_read_value(REG_STAT + 32'(4 * index), word);
    value        = longint'(word);
    probe_cycles = chf_probe_log::cycles;
    probe_steps  = chf_probe_log::steps;
  endtask

  function int rays_posted(int first, int last);
    int total;
    total = 0;
    for (int j = first; j <= last && j < run_jobs.size(); j++) total += int'(run_jobs[j].count);
    return total;
  endfunction

  function void print_bins(string name, longint counts[chf_probe_log::BINS], longint total);
    string line;
    line = "";
    for (int i = 0; i < chf_probe_log::BINS; i++) begin
      string label;
      label = (i == chf_probe_log::BINS - 1) ? $sformatf("%0d+", i) : $sformatf("%0d", i);
      line = {
        line, $sformatf(" %s %0.4f", label, (total > 0) ? real'(counts[i]) / real'(total) : 0.0)
      };
    end
    tb_info($sformatf("%s per step%s", name, line));
  endfunction

  function void window_report(real steps);
    real lookups;
    tb_metric("probe_window_cycles", real'(chf_probe_log::window_cycles));
    tb_metric("probe_window_steps", real'(chf_probe_log::window_steps));
    print_bins("selected candidates", chf_probe_log::selected_bins, chf_probe_log::window_steps);
    print_bins("passes", chf_probe_log::pass_bins, chf_probe_log::window_steps);
    print_bins("replay groups", chf_probe_log::replay_bins, chf_probe_log::window_steps);
    if (steps <= 0.0) return;
    tb_metric("probe_five_plus_per_step",
              real'(chf_probe_log::selected_bins[5] + chf_probe_log::selected_bins[6] +
                    chf_probe_log::selected_bins[7] + chf_probe_log::selected_bins[8]) / steps);
    tb_metric("probe_replay_groups_per_step", real'(chf_probe_log::replay_groups) / steps);
    tb_metric("probe_lane_replay_miss_per_step", real'(chf_probe_log::lane_miss) / steps);
    tb_metric("probe_lane_replay_subbank_per_step", real'(chf_probe_log::lane_subbank) / steps);
    tb_metric("probe_lane_replay_fill_per_step", real'(chf_probe_log::lane_fill) / steps);
    tb_metric("probe_lane_replay_mshr_full_per_step", real'(chf_probe_log::lane_mshr_full) / steps);
    tb_metric("probe_pending_parked_per_step", real'(chf_probe_log::pending_parked) / steps);
    tb_metric("probe_pending_replayed_per_step", real'(chf_probe_log::pending_replayed) / steps);
    lookups = real'(chf_probe_log::lookups);
    tb_metric("probe_served_rate", (lookups > 0.0) ? real'(chf_probe_log::hits) / lookups : 0.0);
    tb_metric("probe_hit_rate",
              (lookups > 0.0) ? 1.0 - real'(chf_probe_log::lane_miss) / lookups : 0.0);
    tb_metric("probe_slots_occupied_mean",
              real'(chf_probe_log::occupied_sum) / real'(chf_probe_log::window_cycles));
    tb_metric("probe_slots_occupied_min", real'(chf_probe_log::occupied_min));
    tb_metric("probe_slots_occupied_max", real'(chf_probe_log::occupied_max));
  endfunction

  // ==========================================================================
  // Step rate in steady state
  // ==========================================================================

  // The window opens once a quarter of the rays have been admitted, which
  // leaves the cold misses behind, and closes before the last rays drain
  task step_rate();
    bit           [31:0] first         [14];
    bit           [31:0] last          [14];
    longint              open_at;
    longint              close_at;
    longint              counter_cycles[ 2];
    longint              counter_steps [ 2];
    longint              probe_cycles  [ 2];
    longint              probe_steps   [ 2];
    longint              unused;
    chf_occupancy        occupancy;
    real                 counter_rate;
    real                 probe_rate;
    real                 steps;
    real                 lookups;
    int                  total;

    foreach (run_jobs[j]) env.post(run_jobs[j]);
    posted = file_jobs.size();
    env.advance_tail();
    env.enable(1);
    total    = rays_posted(0, run_jobs.size() - 1);
    open_at  = (total / 4 > 300) ? total / 4 : 300;
    close_at = total - (short_run ? 100 : 300);
    if (close_at <= open_at + 256) begin
      tb_error($sformatf("scene has too few rays (%0d) for a steady window", total));
      env.wait_done();
      return;
    end

    occupancy = new(env);
    wait_probe_admits(open_at);
    snapshot(chf_pkg::STAT_CYCLES, counter_cycles[0], probe_cycles[0], unused);
    snapshot(chf_pkg::STAT_STEPS, counter_steps[0], unused, probe_steps[0]);
    chf_probe_log::open_window();
    chf_issue_log::open_window();
    if (env.stats) env.read_stats(first);
    occupancy.start();
    wait_probe_admits(close_at);
    occupancy.stop();
    chf_probe_log::close_window();
    chf_issue_log::close_window();
    if (env.stats) env.read_stats(last);
    snapshot(chf_pkg::STAT_CYCLES, counter_cycles[1], probe_cycles[1], unused);
    snapshot(chf_pkg::STAT_STEPS, counter_steps[1], unused, probe_steps[1]);
    env.wait_done();

    occupancy.check(env.config_word);
    probe_rate = real'(probe_steps[1] - probe_steps[0]) / real'(probe_cycles[1] - probe_cycles[0]);
    tb_metric("probe_steps_per_cycle", probe_rate);
    window_report(real'(chf_probe_log::window_steps));
    chf_issue_log::report();
    tb_target_under(slots_outside(env.config_word), "probe_steps_per_cycle", probe_rate, 0.8, 1);
    if (!env.stats) begin
      tb_info("statistics counters are absent in this build; the probe rate stands alone");
      return;
    end

    // Counter figures over the same window
    counter_rate = real'(counter_steps[1] - counter_steps[0]) /
        real'(counter_cycles[1] - counter_cycles[0]);
    steps = real'(last[chf_pkg::STAT_STEPS] - first[chf_pkg::STAT_STEPS]);
    lookups = real'(last[chf_pkg::STAT_LOOKUPS] - first[chf_pkg::STAT_LOOKUPS]);
    tb_metric("steady_cycles", real'(counter_cycles[1] - counter_cycles[0]));
    tb_metric("steps_per_cycle", counter_rate);
    tb_metric("passes_per_step",
              real'(last[chf_pkg::STAT_PASSES] - first[chf_pkg::STAT_PASSES]) / steps);
    tb_metric("two_pass_per_step",
              real'(last[chf_pkg::STAT_TWO_PASS] - first[chf_pkg::STAT_TWO_PASS]) / steps);
    tb_metric("replays_per_step",
              real'(last[chf_pkg::STAT_REPLAYS] - first[chf_pkg::STAT_REPLAYS]) / steps);
    tb_metric("conflicts_per_step",
              real'(last[chf_pkg::STAT_CONFLICTS] - first[chf_pkg::STAT_CONFLICTS]) / steps);
    tb_metric("misses_per_step",
              real'(last[chf_pkg::STAT_MISSES] - first[chf_pkg::STAT_MISSES]) / steps);
    tb_metric("served_rate",
              (lookups > 0.0) ? real'(last[chf_pkg::STAT_HITS] - first[chf_pkg::STAT_HITS]) / lookups :
                                            0.0);
    tb_metric("lookups_per_step", lookups / steps);
    tb_metric("hit_rate",
              (lookups > 0.0) ?
              1.0 - real'(last[chf_pkg::STAT_MISSES] - first[chf_pkg::STAT_MISSES]) / lookups : 0.0);
    tb_metric("rate_difference",
              (counter_rate > 0.0) ? (probe_rate - counter_rate) / counter_rate : 1.0);
    tb_target_under(slots_outside(env.config_word), "steps_per_cycle", counter_rate, 0.8, 1);
    tb_target_under(slots_outside(env.config_word), "hit_rate",
                    (lookups > 0.0) ?
        1.0 - real'(last[chf_pkg::STAT_MISSES] - first[chf_pkg::STAT_MISSES]) / lookups : 0.0,
                    0.99, 1);

    // The two rates differ only by the few cycles between a counter's read and
    // the probe snapshot, so 0.5% is far above what the window can produce
    if (counter_rate <= 0.0 || (probe_rate - counter_rate) / counter_rate > 0.005 ||
        (counter_rate - probe_rate) / counter_rate > 0.005)
      tb_error($sformatf(
               "probe rate %0.4f and counter rate %0.4f differ by more than 0.5%%",
               probe_rate,
               counter_rate
               ));
  endtask

  // ==========================================================================
  // Commit under load
  // ==========================================================================

  function bit read_before(bit [31:0] address, longint cycle);
    foreach (env.axi.read_log[i]) begin
      chf_read_burst burst;
      burst = env.axi.read_log[i];
      if (address >= burst.address && address < burst.address + 32'(32 * burst.beats) &&
          burst.done_cycle >= 0 && burst.done_cycle < cycle)
        return 1;
    end
    return 0;
  endfunction

  // Cycle in which the last beat of the first read covering the address returned
  function longint first_read(bit [31:0] address);
    foreach (env.axi.read_log[i]) begin
      chf_read_burst burst;
      burst = env.axi.read_log[i];
      if (address >= burst.address && address < burst.address + 32'(32 * burst.beats))
        return burst.done_cycle;
    end
    return -1;
  endfunction

  // Three jobs of the old epoch and then a copy of the first job under the
  // next epoch, so that the new job is fetched and read ahead while the
  // second old job still admits and every slot is busy
  task commit_latency();
    chf_job        waiting;
    longint        sample_cycle   [$];
    longint        sample_steps   [$];
    longint        commit_at;
    longint        response_cycle;
    longint        limit;
    longint        half;
    longint        marks          [3];
    longint        steps_at       [3];
    longint        cycles_at      [3];
    longint        counter_steps  [2];
    longint        counter_cycles [2];
    longint        probe_steps    [2];
    longint        probe_cycles   [2];
    longint        latency;
    longint        unused;
    bit     [31:0] wait_count;
    bit            accepted;
    bit            sampling;
    bit            fetched;
    bit            read_ahead;
    int            old_jobs;
    int            occupied;
    real           steady;
    real           around;

    old_jobs = (run_jobs.size() < 3) ? run_jobs.size() : 3;
    for (int j = 0; j < old_jobs; j++) env.post(run_jobs[j]);
    waiting             = new();
    waiting.number      = file_jobs.size();
    waiting.ray_base    = 32'h0180_0000;
    waiting.list_base   = 32'h0280_0000;
    waiting.result_base = 32'h0380_0000;
    waiting.count       = run_jobs[0].count;
    waiting.seq         = env.epochs.current_seq() + 8'd1;
    for (int i = 0; i < int'(waiting.count); i++) begin
      env.mem.write_beat(waiting.ray_address(i), env.mem.read_beat(run_jobs[0].ray_address(i)));
      env.mem.write_beat(waiting.list_address(i), env.mem.read_beat(run_jobs[0].list_address(i)));
    end
    env.axi.log_reads = 1;
    env.post(waiting);
    posted = file_jobs.size();
    env.advance_tail();
    env.enable(1);

    half      = short_run ? 500 : 2000;
    commit_at = longint'(run_jobs[0].count) + longint'(run_jobs[1].count) / 2;
    sampling  = 1;
    fork
      while (sampling) begin
        sample_cycle.push_back(chf_probe_log::cycles);
        sample_steps.push_back(chf_probe_log::steps);
        env.wait_cycles(50);
      end
    join_none

    // Commit once the second old job is half admitted
    wait_probe_admits(commit_at);
    occupied = chf_probe_log::occupied;
    tb_metric("commit_slots_occupied", real'(occupied));
    snapshot(chf_pkg::STAT_CYCLES, counter_cycles[0], probe_cycles[0], unused);
    snapshot(chf_pkg::STAT_STEPS, counter_steps[0], unused, probe_steps[0]);
    env.reg_write_ok(REG_K, 32'd1100);
    fetched = read_before(env.ring.entry_address(waiting.ring_index), now_cycle);
    read_ahead = read_before(waiting.ray_address(0), now_cycle) &&
        read_before(waiting.list_address(0), now_cycle);
    chf_probe_log::arm_commit();
    env.commit(accepted);
    response_cycle = env.axil.last_cycle;
    if (!accepted) tb_error("COMMIT refused");
    marks = '{
        chf_probe_log::cycles - 3 * half,
        chf_probe_log::cycles - half,
        chf_probe_log::cycles + half
    };

    // Counters over the first half window after the commit, beside the probe
    while (chf_probe_log::cycles < marks[2]) env.wait_cycles(4);
    snapshot(chf_pkg::STAT_CYCLES, counter_cycles[1], probe_cycles[1], unused);
    snapshot(chf_pkg::STAT_STEPS, counter_steps[1], unused, probe_steps[1]);
    limit = now_cycle + ADMIT_LIMIT;
    while (chf_probe_log::first_admit_cycle < 0 && now_cycle < limit) env.wait_cycles(4);
    if (env.stats) env.reg_read_value(REG_STAT + 32'(4 * chf_pkg::STAT_COMMIT_WAIT), wait_count);
    sampling = 0;
    env.wait_done();

    if (chf_probe_log::token_cycle >= 0)
      tb_metric("commit_slot_taken_after_response",
                real'(chf_probe_log::token_cycle - response_cycle));
    if (chf_probe_log::first_admit_cycle < 0) begin
      latency = ADMIT_LIMIT;
      tb_info($sformatf(
              "no ray of the new epoch admitted within %0d cycles of the commit", ADMIT_LIMIT));
    end else begin
      latency = chf_probe_log::first_admit_cycle - response_cycle;
    end
    tb_metric("commit_latency", real'(latency));
    tb_target("commit_latency", real'(latency), 16.0, 0);

    // Section 5.1 of the interface specification makes the bound a rule once
    // the new job's descriptor, first ray and list were read before the commit
    tb_metric("waiting_descriptor_read_from_commit", real'(first_read(
              env.ring.entry_address(waiting.ring_index)) - response_cycle));
    tb_metric("waiting_ray_read_from_commit", real'(first_read(waiting.ray_address(0)
              ) - response_cycle));
    tb_metric("waiting_list_read_from_commit", real'(first_read(waiting.list_address(0)
              ) - response_cycle));
    env.axi.log_reads = 0;
    if (!fetched) begin
      tb_error("the new epoch's job was not fetched before the commit");
    end else begin
      if (!read_ahead)
        tb_error(
            "the first ray record and list of the waiting job were not read before the commit");
      if (latency > 16)
        tb_error($sformatf(
                 "first ray of the new epoch admitted %0d cycles after the COMMIT %s",
                 latency,
                 "response, against at most 16"
                 ));
    end

    // COMMIT_WAIT starts when the commit takes its slot, which the token request marks
    if (env.stats) begin
      tb_metric("commit_wait", real'(wait_count));
      if (chf_probe_log::first_admit_cycle >= 0 && chf_probe_log::token_cycle >= 0) begin
        longint from_slot;
        from_slot = chf_probe_log::first_admit_cycle - chf_probe_log::token_cycle;
        tb_metric("commit_wait_probe", real'(from_slot));
        if (longint'(wait_count) > from_slot + 4 || longint'(wait_count) + 4 < from_slot)
          tb_error(
              $sformatf(
              "COMMIT_WAIT %0d against %0d cycles from slot to admission", wait_count, from_slot));
      end
    end

    // Step rate from the probe samples, 4,000 cycles around against the 4,000 before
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
    if (steps_at[0] < 0 || steps_at[2] < 0 || cycles_at[1] <= cycles_at[0] ||
        cycles_at[2] <= cycles_at[1]) begin
      tb_error("probe samples do not cover the window around the commit");
      return;
    end
    steady = real'(steps_at[1] - steps_at[0]) / real'(cycles_at[1] - cycles_at[0]);
    around = real'(steps_at[2] - steps_at[1]) / real'(cycles_at[2] - cycles_at[1]);
    tb_metric("steady_steps_per_cycle", steady);
    tb_metric("commit_steps_per_cycle", around);
    if (env.stats) begin
      real counter_rate;
      real probe_rate;
      counter_rate = real'(counter_steps[1] - counter_steps[0]) /
          real'(counter_cycles[1] - counter_cycles[0]);
      probe_rate = real'(probe_steps[1] - probe_steps[0]) /
          real'(probe_cycles[1] - probe_cycles[0]);
      tb_metric("counter_steps_per_cycle_after_commit", counter_rate);
      tb_metric("probe_steps_per_cycle_after_commit", probe_rate);
    end
    tb_metric("commit_throughput_ratio", (steady > 0.0) ? around / steady : 0.0);
    tb_target_under(window_outside(half), "commit_throughput_ratio",
                    (steady > 0.0) ? around / steady : 0.0, 0.9, 1);
  endtask

  // With +job_rays a copy of each job holding only its first rays is run, so
  // that the scoreboard never waits for the rest. The results are filed
  // under the case's jobs to meet their expect lines.
  virtual task run_line();
    if (model_only) begin
      super.run_line();
      return;
    end

    foreach (file_jobs[j]) begin
      chf_job job;
      job = file_jobs[j];
      if (job_rays > 0 && int'(job.count) > job_rays) begin
        job             = new();
        job.number      = file_jobs[j].number;
        job.ray_base    = file_jobs[j].ray_base;
        job.list_base   = file_jobs[j].list_base;
        job.result_base = file_jobs[j].result_base;
        job.count       = 32'(job_rays);
        job.seq         = file_jobs[j].seq;
      end
      run_jobs.push_back(job);
    end
    if (job_rays > 0) tb_info($sformatf("first %0d rays of each job", job_rays));

    if (name == "overlap_perf") step_rate();
    else commit_latency();

    foreach (run_jobs[j])
      if (run_jobs[j] != file_jobs[j])
        foreach (run_jobs[j].results[i]) file_jobs[j].results[i] = run_jobs[j].results[i];
  endtask
endclass

function automatic chf_test create_perf_test(string name);
  chf_perf_test    test;
  chf_overlap_test overlap;
  if (name inside {"overlap_perf", "overlap_commit"}) begin
    overlap = new(name);
    return overlap;
  end
  if (!(name inside {"perf", "commit_perf"})) return null;
  test = new(name);
  return test;
endfunction
