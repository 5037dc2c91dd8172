// ============================================================================
// chf_tests_cover.svh : read limit and abort at admission close
// ============================================================================

class chf_cover_test extends chf_test;
  localparam int READ_LIMIT = 32;
  localparam int CLOSE_RAYS = 6;
  localparam int CLOSE_SWEEP = 48;

  function new(string name);
    super.new(name);
    budget = 600000;
  endfunction

  task wait_held(int count, bit [31:0] low, bit [31:0] high, int timeout, string what);
    int waited;
    waited = 0;
    while (env.axi.held_count(low, high) < count && waited < timeout) begin
      env.wait_cycles(4);
      waited += 4;
    end
    if (env.axi.held_count(low, high) < count)
      tb_error($sformatf("%s: %0d of %0d reads held after %0d cycles", what,
                         env.axi.held_count(low, high), count, timeout));
  endtask

  function int reads_in(bit [31:0] low, bit [31:0] high);
    int count;
    count = 0;
    foreach (env.axi.reads[i]) if (env.axi.in_range(env.axi.reads[i], low, high)) count++;
    return count;
  endfunction

  task wait_job(chf_job job, int timeout = 60000);
    int waited;
    waited = 0;
    while (!job.completed && waited < timeout) begin
      env.poll_head();
      env.wait_cycles(4);
      waited += 8;
    end
    if (!job.completed) tb_error($sformatf("%s not completed after %0d cycles", job.name(), timeout));
  endtask

  // ==========================================================================
  // Every read ID outstanding
  // ==========================================================================

  // Both caches share the MSHR file, so fills alone reach at most the MSHR
  // count. Brick fills and the fills of the last indirection line are held
  // until every MSHR is in use, and the ray and list reads of the three jobs
  // fetched behind the holder are then held until every read ID is out.
  task reads_full();
    chf_asset      assets [$];
    chf_job        holder;
    chf_job        jobs   [$];
    chf_range      atlas_hold;
    chf_range      ind_hold;
    chf_range      job_hold;
    bit     [31:0] atlas_low;
    bit     [31:0] atlas_high;
    bit     [31:0] ind_low;
    bit     [31:0] ind_high;
    bit     [31:0] ind_split;
    bit     [31:0] ring_low;
    bit     [31:0] ring_high;
    bit     [31:0] jobs_low;
    bit     [31:0] jobs_high;
    int            mshrs;
    int            fills;
    int            waited;
    int            most;
    int            peak   [4];

    env.standard_setup();
    mshrs = int'(env.config_word[21:17]);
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
    env.axi.read_latency = 40;
    atlas_low  = env.scene.atlas_base;
    atlas_high = env.scene.atlas_base + 32'(512 * env.scene.next_slot);
    ind_low    = env.scene.ind_base & ~32'h1F;
    ind_high   = (env.scene.ind_base + 32'(2 * env.scene.next_entry) + 32'h1F) & ~32'h1F;
    ind_split  = (ind_high - ind_low > 32) ? ind_high - 32 : ind_high;
    ring_low   = 32'h0001_0000;
    ring_high  = ring_low + 32'(32 * env.ring.entries());

    // Every MSHR held by a fill
    atlas_hold = env.mem.add_read_hold(atlas_low, atlas_high);
    ind_hold   = env.mem.add_read_hold(ind_split, ind_high);
    holder     = scene_job(96);
    env.submit(holder);
    env.enable(1);
    waited = 0;
    fills  = 0;
    while (fills < mshrs && waited < 40000) begin
      env.wait_cycles(4);
      waited += 4;
      fills = env.axi.held_count(atlas_low, atlas_high) + env.axi.held_count(ind_split, ind_high);
    end
    tb_info($sformatf("fills held after %0d cycles: %0d brick, %0d indirection of %0d MSHRs",
                      waited, env.axi.held_count(atlas_low, atlas_high),
                      env.axi.held_count(ind_split, ind_high), mshrs));
    if (fills < mshrs) tb_error($sformatf("fills: %0d of %0d MSHRs held", fills, mshrs));

    // Job reads of the jobs fetched ahead held
    jobs_low = env.scene.alloc(32, 32);
    for (int j = 0; j < 3; j++) jobs.push_back(scene_job(64));
    jobs_high = env.scene.alloc(32, 32);
    job_hold  = env.mem.add_read_hold(jobs_low, jobs_high);
    foreach (jobs[j]) env.post(jobs[j]);
    env.advance_tail();
    waited = 0;
    most   = 0;
    while (most < READ_LIMIT && waited < 20000) begin
      env.wait_cycles(1);
      waited++;
      if (env.axi.outstanding_reads() > most) begin
        most = env.axi.outstanding_reads();
        peak = {reads_in(atlas_low, atlas_high), reads_in(ind_low, ind_high),
                reads_in(ring_low, ring_high), reads_in(jobs_low, jobs_high)};
      end
    end
    tb_info($sformatf(
            "reads outstanding %0d (most %0d) after %0d cycles: %0d brick, %0d indirection, %0d descriptor, %0d ray or list",
            most, env.axi.max_reads_outstanding, waited, peak[0], peak[1], peak[2], peak[3]));
    require(env.axi.max_reads_outstanding >= READ_LIMIT, "every read ID outstanding");
    if (env.axi.max_reads_outstanding > READ_LIMIT)
      tb_error($sformatf("%0d reads outstanding", env.axi.max_reads_outstanding));

    env.mem.drop_read_hold(atlas_hold);
    env.mem.drop_read_hold(ind_hold);
    env.mem.drop_read_hold(job_hold);
    void'(env.axi.release_reads());
    env.wait_done();
  endtask

  // ==========================================================================
  // Abort across the closing of admission
  // ==========================================================================

  // The cycle in which a job admits its last ray is not visible at the ports.
  // The job's ray and list reads are released together, and the ABORT write
  // moves one cycle per trial across the admissions, so one trial meets the
  // closing cycle. The admitted count tells the two sides of it apart.
  task abort_close();
    chf_job        job;
    chf_range      hold;
    bit     [31:0] low;
    bit     [31:0] high;
    int            short_trials;
    int            whole_trials;
    int            admitted;
    int            released;

    setup_scene(8);
    env.axi.read_latency = 20;
    env.enable(1);
    short_trials = 0;
    whole_trials = 0;
    for (int offset = 0; offset < CLOSE_SWEEP; offset++) begin
      low  = env.scene.alloc(32, 32);
      job  = scene_job(CLOSE_RAYS, 8);
      high = env.scene.alloc(32, 32);
      hold = env.mem.add_read_hold(low, high);
      env.submit(job);

      // Lead record and list, then the bursts of rays 1 onwards
      wait_held(2, low, high, 4000, "ray and list reads");
      env.wait_cycles(300);
      env.mem.drop_read_hold(hold);
      released = env.axi.release_reads(low, high);
      env.wait_cycles(offset);
      env.abort(job.ring_index, ABORT_MUST, ABORT_AT_RUNNING);
      wait_job(job);
      admitted = job.results.num();
      tb_info($sformatf("abort offset %0d: %0d reads released, %0d of %0d rays admitted, %0d aborted",
                        offset, released, admitted, CLOSE_RAYS, job.aborted_results));
      if (admitted < CLOSE_RAYS) short_trials++;
      else whole_trials++;
    end
    tb_info($sformatf("%0d trials cut admission short, %0d admitted every ray",
                      short_trials, whole_trials));
    require(short_trials > 0 && whole_trials > 0, "an abort on each side of the closing cycle");
  endtask

  virtual task run();
    case (name)
      "reads_full":  reads_full();
      "abort_close": abort_close();
      default:       tb_error($sformatf("no cover case %s", name));
    endcase
  endtask
endclass

function automatic chf_test create_cover_test(string name);
  chf_cover_test test;
  if (!(name inside {"reads_full", "abort_close"})) return null;
  test = new(name);
  return test;
endfunction
