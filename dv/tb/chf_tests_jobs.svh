// ============================================================================
// chf_tests_jobs.svh : commits behind many admitted jobs
// ============================================================================

class chf_many_jobs_test extends chf_perf_test;
  localparam longint ADMIT_LIMIT = 20000;
  localparam int MIN_JOBS_IN_FLIGHT = 12;
  localparam int OLDER_RAYS = 64;
  localparam int NEW_RAYS = 32;

  int     small_count;
  int     older_count;
  bit     abort_case;
  bit     watching;
  bit     watcher_idle;
  int     job_done_irqs;
  chf_job small_jobs    [$];
  chf_job older_jobs    [$];
  chf_job fresh;
  chf_job aborted;

  function new(string name);
    super.new(name);
    budget        = 400000;
    small_count   = 16;
    older_count   = 3;
    abort_case    = (name == "commit_many_jobs_abort");
    watching      = 0;
    watcher_idle  = 1;
    job_done_irqs = 0;
    aborted       = null;
    void'($value$plusargs("small_jobs=%d", small_count));
    void'($value$plusargs("older_jobs=%d", older_count));
  endfunction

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

  function bit commit_ready(longint target);
    if (chf_probe_log::admits < target) return 0;
    if (!read_before(env.ring.entry_address(fresh.ring_index), now_cycle)) return 0;
    if (!read_before(fresh.ray_address(0), now_cycle)) return 0;
    return read_before(fresh.list_address(0), now_cycle);
  endfunction

  function int outstanding(chf_job job);
    return int'(job.count) - job.results.num();
  endfunction

  // Status writes are presented in ring order, each job after the one before
  function void check_status_order();
    for (int j = 1; j < env.sb.jobs.size(); j++) begin
      chf_job earlier;
      chf_job later;
      earlier = env.sb.jobs[j-1];
      later   = env.sb.jobs[j];
      if (earlier.status_seen && later.status_seen && later.status_first <= earlier.status_first)
        tb_error($sformatf(
                 "%s: status write presented at %0d, not after that of %s at %0d",
                 later.name(),
                 later.status_first,
                 earlier.name(),
                 earlier.status_first
                 ));
    end
  endfunction

  // ==========================================================================
  // JOB_DONE against RING_HEAD
  // ==========================================================================

  // RING_HEAD is read before each clear, so a JOB_DONE seen after the clear
  // belongs to a completion that the next read of RING_HEAD must show
  task watch_job_done();
    bit [15:0] head;
    bit        seen;
    watcher_idle = 0;
    env.poll_head();
    head = env.last_head;
    env.reg_write_ok(REG_IRQ_STATUS, 32'(1 << IRQ_JOB_DONE));
    while (watching) begin
      env.wait_cycles(2);
      env.irq.wait_level(1, 64, seen);
      if (!seen) continue;
      env.poll_head();
      if (env.last_head == head)
        tb_error($sformatf("JOB_DONE set while RING_HEAD stays at %0d", head));
      job_done_irqs++;
      head = env.last_head;
      env.reg_write_ok(REG_IRQ_STATUS, 32'(1 << IRQ_JOB_DONE));
    end
    watcher_idle = 1;
  endtask

  // ==========================================================================
  // Abort of an admitted job
  // ==========================================================================

  // The job with the most rays still running, so that its status write
  // cannot be under way when the ABORT lands
  task abort_in_flight(string side);
    int most;
    most = -1;
    foreach (small_jobs[j]) begin
      if (outstanding(small_jobs[j]) > most) begin
        most    = outstanding(small_jobs[j]);
        aborted = small_jobs[j];
      end
    end
    require(most >= 4, "an admitted job with rays in flight at the abort");
    env.abort(aborted.ring_index, (most >= 4) ? ABORT_MUST : ABORT_MAYBE, ABORT_AT_RUNNING);
    tb_info($sformatf(
            "ABORT of %s with %0d of %0d rays running, %s the COMMIT",
            aborted.name(),
            most,
            aborted.count,
            side
            ));
  endtask

  // ==========================================================================
  // Commit behind many admitted jobs
  // ==========================================================================

  task commit_many_jobs();
    longint              small_rays;
    longint              target;
    longint              response_cycle;
    longint              latency;
    longint              limit;
    bit           [31:0] admits;
    int                  slots;
    int                  epoch_slots;
    int                  jobs_in_flight;
    int                  base;
    bit                  accepted;
    bit                  fetched;
    bit                  read_ahead;
    bit                  abort_first;
    real                 in_flight;
    chf_occupancy        occupancy;

    perf_scene();
    env.configure_ring(32'h0001_0000, 6);
    env.reg_write_ok(REG_IRQ_ENABLE, 32'(1 << IRQ_JOB_DONE));

    // Small jobs that together fill the slots, then the older jobs and the new epoch
    slots = int'(env.config_word[8:0]);
    epoch_slots = int'(env.config_word[24:22]);
    base = (slots / small_count > 4) ? slots / small_count : 4;
    small_rays = 0;
    for (int j = 0; j < small_count; j++) begin
      small_jobs.push_back(perf_job(env.rng.range(base - 2, base)));
      small_rays += longint'(small_jobs[j].count);
    end
    for (int j = 0; j < older_count; j++) older_jobs.push_back(perf_job(OLDER_RAYS));
    fresh = perf_job(NEW_RAYS, 1);
    tb_info($sformatf(
            "%0d small jobs of %0d rays in all, %0d older jobs of %0d rays",
            small_count,
            small_rays,
            older_count,
            OLDER_RAYS
            ));

    env.axi.log_reads = 1;
    foreach (small_jobs[j]) env.post(small_jobs[j]);
    foreach (older_jobs[j]) env.post(older_jobs[j]);
    env.post(fresh);
    env.advance_tail();
    watching = 1;
    fork
      watch_job_done();
    join_none
    env.enable(1);

    // Commit once the first older job admits, every slot has been taken and
    // the new job's descriptor, first ray record and list have been read
    target = (small_rays + 16 > longint'(slots + 16)) ? small_rays + 16 : longint'(slots + 16);
    limit  = now_cycle + ADMIT_LIMIT;
    while (now_cycle < limit && !commit_ready(target)) env.wait_cycles(8);
    jobs_in_flight = 0;
    foreach (small_jobs[j]) if (outstanding(small_jobs[j]) > 0) jobs_in_flight++;
    tb_metric("commit_jobs_in_flight", real'(jobs_in_flight));
    require(jobs_in_flight >= MIN_JOBS_IN_FLIGHT, $sformatf(
            "%0d small jobs with rays in flight at the commit", MIN_JOBS_IN_FLIGHT));
    if (env.stats) begin
      occupancy = new(env);
      occupancy.read_in_flight(in_flight);
      env.reg_read_value(REG_STAT + 32'(4 * chf_pkg::STAT_ADMITS), admits);
      tb_metric("commit_rays_in_flight", in_flight);
      require(longint'(admits) > small_rays, "every small job admitted before the commit");
      require(in_flight >= real'(slots - epoch_slots - 1),
              "every general ray slot busy at the commit");
    end
    fetched = read_before(env.ring.entry_address(fresh.ring_index), now_cycle);
    read_ahead = read_before(fresh.ray_address(0), now_cycle) &&
        read_before(fresh.list_address(0), now_cycle);

    // ABORT on either side of the COMMIT
    abort_first = env.rng.chance(50);
    env.reg_write_ok(REG_K, 32'd1100);
    if (abort_case && abort_first) abort_in_flight("before");
    chf_probe_log::arm_commit();
    env.commit(accepted);
    response_cycle = env.axil.last_cycle;
    if (!accepted) tb_error("COMMIT refused");
    if (abort_case && !abort_first) abort_in_flight("after");

    limit = now_cycle + ADMIT_LIMIT;
    while (chf_probe_log::first_admit_cycle < 0 && now_cycle < limit) env.wait_cycles(4);
    if (chf_probe_log::first_admit_cycle < 0) begin
      latency = ADMIT_LIMIT;
      tb_info($sformatf(
              "no ray of the new epoch admitted within %0d cycles of the commit", ADMIT_LIMIT));
    end else begin
      latency = chf_probe_log::first_admit_cycle - response_cycle;
    end
    if (!fetched) tb_error("the new epoch's job was not fetched before the commit");
    else if (!read_ahead)
      tb_error(
          "the first ray record and list of the new epoch's job were not read before the commit");
    tb_metric("commit_latency", real'(latency));
    tb_target("commit_latency", real'(latency), 16.0, 0);

    // Completion and the interrupt watcher
    env.wait_done();
    watching = 0;
    wait (watcher_idle);
    env.axi.log_reads = 0;
    tb_metric("job_done_interrupts", real'(job_done_irqs));
    check_status_order();
    require(job_done_irqs > 0, "a JOB_DONE interrupt");
    if (abort_case)
      require(aborted != null && aborted.aborted_results > 0,
              "rays of the aborted job finishing ABORTED");
  endtask

  virtual task run();
    commit_many_jobs();
  endtask
endclass

// ============================================================================
// First ray of a new epoch with the older jobs round the job slots
// ============================================================================

class chf_commit_wrap_test extends chf_many_jobs_test;
  localparam int WAITING_RAYS = 8;
  localparam int FRESH_RAYS = 20;
  localparam int CASES = 12;

  int unclosed_count;

  function new(string name);
    int older;
    super.new(name);
    budget = 300000;
    pick_case(older, unclosed_count);
    if (!$value$plusargs("older_jobs=%d", older_count)) older_count = older;
    void'($value$plusargs("unclosed_jobs=%d", unclosed_count));
  endfunction

  // Every case but those of 1 to 3 and 5 to 7 older jobs has the count
  // modulo four below the unclosed count. The new job then sits in a job slot
  // below that of the oldest unclosed job, where the first-ray window must
  // wrap round the four slots.
  function void pick_case(output int older, output int unclosed);
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    unclosed = 1;
    case ((seed - 1) % CASES)
      0:  older = 4;
      1:  older = 8;
      2:  older = 12;
      3:  older = 16;
      4: begin
        older    = 9;
        unclosed = 2;
      end
      5:  older = 1;
      6:  older = 2;
      7:  older = 3;
      8:  older = 5;
      9:  older = 6;
      10: older = 7;
      default: begin
        older    = 6;
        unclosed = 3;
      end
    endcase
  endfunction

  // Older jobs not yet closed, from the admissions in ring order
  function int unclosed_jobs(longint admitted, output int oldest);
    longint ends;
    int     count;
    ends   = 0;
    count  = 0;
    oldest = -1;
    foreach (older_jobs[j]) begin
      ends += longint'(older_jobs[j].count);
      if (ends > admitted) begin
        count++;
        if (oldest < 0) oldest = older_jobs[j].ring_index;
      end
    end
    return count;
  endfunction

  function int open_older_jobs();
    int count;
    count = 0;
    foreach (older_jobs[j]) if (!older_jobs[j].status_seen) count++;
    return count;
  endfunction

  virtual task run();
    longint        limit;
    longint        admitted;
    longint        accept_cycle;
    longint        response_cycle;
    longint        latency;
    bit     [31:0] wait_count;
    int            slots;
    int            epoch_slots;
    int            open_limit;
    int            closed;
    int            closed_rays;
    int            admitting_rays;
    int            unclosed_seen;
    int            open_seen;
    int            oldest;
    bit            accepted;
    bit            fetched;
    bit            read_ahead;
    real           in_flight;
    chf_occupancy  occupancy;

    perf_scene();
    env.configure_ring(32'h0001_0000, 6);
    slots       = int'(env.config_word[8:0]);
    epoch_slots = int'(env.config_word[24:22]);

    // CONFIG does not give the completion table, so the limit on open jobs
    // comes from the build's configuration
    open_limit = int'(chf_pkg::CHF_CFG.completions) - 1;
    if (unclosed_count < 1 || unclosed_count > 3 || unclosed_count > older_count)
      tb_error($sformatf("%0d unclosed of %0d older jobs is outside the case", unclosed_count,
                         older_count));
    if (older_count > open_limit) begin
      int wrapped;
      wrapped = open_limit;
      while (wrapped % 4 >= unclosed_count) wrapped--;
      tb_info($sformatf("%0d older jobs exceed the %0d open jobs of this build, %0d are posted",
                        older_count, open_limit, wrapped));
      older_count = wrapped;
    end

    // Closed jobs fill most of the general slots and the admitting job the
    // rest, with 32 rays left over once every slot is busy
    closed         = older_count - unclosed_count;
    closed_rays    = (closed > 0) ? slots * 27 / 32 : 0;
    admitting_rays = slots - closed_rays + 32;
    for (int j = 0; j < closed; j++)
      older_jobs.push_back(perf_job(closed_rays / closed + ((j < closed_rays % closed) ? 1 : 0)));
    older_jobs.push_back(perf_job(admitting_rays));
    for (int j = 1; j < unclosed_count; j++) older_jobs.push_back(perf_job(WAITING_RAYS));
    fresh = perf_job(FRESH_RAYS, 1);
    tb_info($sformatf(
            "%0d older jobs, %0d closed of %0d rays in all, one admitting %0d rays, %0d waiting",
            older_count,
            closed,
            closed_rays,
            admitting_rays,
            unclosed_count - 1
            ));

    env.axi.log_reads = 1;
    foreach (older_jobs[j]) env.post(older_jobs[j]);
    env.post(fresh);
    env.advance_tail();
    env.enable(1);

    // Every general slot busy and the new job read ahead
    limit = now_cycle + ADMIT_LIMIT;
    while (now_cycle < limit &&
           !(chf_probe_log::occupied >= slots && commit_ready(longint'(closed_rays) + 1)))
      env.wait_cycles(2);
    tb_metric("commit_slots_occupied", real'(chf_probe_log::occupied));
    require(chf_probe_log::occupied >= slots, "every general ray slot busy at the commit");
    if (env.stats) begin
      occupancy = new(env);
      occupancy.read_in_flight(in_flight);
      tb_metric("commit_rays_in_flight", in_flight);
      require(in_flight >= real'(slots - epoch_slots - 1),
              "every general ray slot busy by the counters at the commit");
    end
    fetched = read_before(env.ring.entry_address(fresh.ring_index), now_cycle);
    read_ahead = read_before(fresh.ray_address(0), now_cycle) &&
        read_before(fresh.list_address(0), now_cycle);
    require(env.slot_free(), "a free epoch slot for the COMMIT");

    env.reg_write_ok(REG_K, 32'd1100);
    chf_probe_log::arm_commit();
    env.commit(accepted);
    accept_cycle   = env.axil.accept_cycle;
    response_cycle = env.axil.last_cycle;
    if (!accepted) tb_error("COMMIT refused");

    // Older jobs at the COMMIT response
    admitted = chf_probe_log::admits;
    if (chf_probe_log::first_admit_cycle >= 0) admitted--;
    unclosed_seen = unclosed_jobs(admitted, oldest);
    open_seen     = open_older_jobs();
    tb_info($sformatf(
            "COMMIT response at %0d: %0d older jobs, %0d not closed (oldest at ring index %0d), %0d not completed, new job at ring index %0d",
            response_cycle,
            older_count,
            unclosed_seen,
            oldest,
            open_seen,
            fresh.ring_index
            ));
    require(unclosed_seen == unclosed_count,
            $sformatf("%0d unclosed older jobs at the commit", unclosed_count));
    require(open_seen == older_count, "every older job still open at the commit");

    limit = now_cycle + ADMIT_LIMIT;
    while (chf_probe_log::first_admit_cycle < 0 && now_cycle < limit) env.wait_cycles(4);
    latency = (chf_probe_log::first_admit_cycle < 0) ? ADMIT_LIMIT :
        chf_probe_log::first_admit_cycle - response_cycle;
    if (env.stats) env.reg_read_value(REG_STAT + 32'(4 * chf_pkg::STAT_COMMIT_WAIT), wait_count);
    if (!fetched) tb_error("the new epoch's job was not fetched before the commit");
    else if (!read_ahead)
      tb_error(
          "the first ray record and list of the new epoch's job were not read before the commit");

    // First ray within 16 cycles of the COMMIT response
    tb_metric("commit_latency", real'(latency));
    tb_target("commit_latency", real'(latency), 16.0, 0);
    if (latency > 16)
      tb_error($sformatf(
               "first ray of %s admitted %0d cycles after the COMMIT response at %0d, against at most 16, with %0d older jobs of which %0d not closed (oldest at ring index %0d)",
               fresh.name(),
               latency,
               response_cycle,
               older_count,
               unclosed_seen,
               oldest
               ));

    // COMMIT_WAIT counts from the take at the write's acceptance
    if (env.stats) begin
      int slack;
      slack = int'(response_cycle - accept_cycle);
      tb_metric("commit_wait", real'(wait_count));
      if (int'(wait_count) > 16 + slack)
        tb_error($sformatf(
                 "COMMIT_WAIT %0d with the response %0d cycles after the acceptance, against at most %0d",
                 wait_count,
                 slack,
                 16 + slack
                 ));
      if (chf_probe_log::first_admit_cycle >= 0 && chf_probe_log::token_cycle >= 0) begin
        longint from_slot;
        from_slot = chf_probe_log::first_admit_cycle - chf_probe_log::token_cycle;
        if (longint'(wait_count) > from_slot + 4 || longint'(wait_count) + 4 < from_slot)
          tb_error($sformatf(
                   "COMMIT_WAIT %0d against %0d cycles from slot to admission", wait_count,
                   from_slot));
      end
    end

    env.wait_done();
    env.axi.log_reads = 0;
    check_status_order();
  endtask
endclass

function automatic chf_test create_many_jobs_test(string name);
  if (name inside {"commit_many_jobs", "commit_many_jobs_abort"}) begin
    chf_many_jobs_test test;
    test = new(name);
    return test;
  end
  if (name == "commit_window_wrap") begin
    chf_commit_wrap_test test;
    test = new(name);
    return test;
  end
  return null;
endfunction
