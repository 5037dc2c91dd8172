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

  // Brick fills are held until the MSHR file is full. A commit then
  // invalidates the indirection lines, whose fills are held for the rays of
  // a second job, and at last the ray and list reads of two more jobs are
  // held, so that every source has its reads in flight at once.
  task reads_full();
    chf_asset      assets [$];
    chf_job        holder;
    chf_job        second;
    chf_job        jobs   [$];
    chf_range      atlas_hold;
    chf_range      ind_hold;
    chf_range      ray_hold;
    bit     [31:0] atlas_low;
    bit     [31:0] atlas_high;
    bit     [31:0] ind_low;
    bit     [31:0] ind_high;
    bit     [31:0] rays_low;
    bit     [31:0] rays_high;
    int            slots  [$];
    int            mshrs;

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

    // MSHR file full of held brick fills
    atlas_hold = env.mem.add_read_hold(atlas_low, atlas_high);
    holder     = scene_job(96);
    env.submit(holder);
    env.enable(1);
    wait_held(mshrs, atlas_low, atlas_high, 40000, "brick fills");

    // Indirection fills held after an invalidation of every line
    ind_hold = env.mem.add_read_hold(ind_low, ind_high);
    env.set_invalidate(slots, ind_low, 16'((ind_high - ind_low) / 32));
    env.commit_now();
    second = scene_job(96);
    env.submit(second);
    wait_held(1, ind_low, ind_high, 20000, "indirection fills");
    env.wait_cycles(2000);

    // Ray and list reads of the last jobs held
    rays_low = env.scene.alloc(32, 32);
    for (int j = 0; j < 2; j++) jobs.push_back(scene_job(64));
    rays_high = env.scene.alloc(32, 32);
    ray_hold  = env.mem.add_read_hold(rays_low, rays_high);
    foreach (jobs[j]) env.post(jobs[j]);
    env.advance_tail();
    env.wait_cycles(4000);
    tb_info($sformatf(
            "reads outstanding %0d (most %0d), held: %0d brick, %0d indirection, %0d job reads",
            env.axi.outstanding_reads(),
            env.axi.max_reads_outstanding,
            env.axi.held_count(atlas_low, atlas_high),
            env.axi.held_count(ind_low, ind_high),
            env.axi.held_count(rays_low, rays_high)
            ));
    require(env.axi.max_reads_outstanding >= READ_LIMIT, "every read ID outstanding");
    if (env.axi.max_reads_outstanding > READ_LIMIT)
      tb_error($sformatf("%0d reads outstanding", env.axi.max_reads_outstanding));

    env.mem.drop_read_hold(atlas_hold);
    env.mem.drop_read_hold(ind_hold);
    env.mem.drop_read_hold(ray_hold);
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
