// ============================================================================
// chf_tests_protocol.svh : brick cache protocol counterexamples C1 to C5
// ============================================================================

class chf_protocol_test extends chf_test;
  localparam int CROWDED_SET = 3;
  localparam int SWEEP_HALF = 20;
  localparam int SWEEP_NEAR = 4;
  localparam int PIN_REACH = 600;
  // Cycles from the release of a fill to its last beat on an idle R channel
  localparam int FILL_SPAN = 18;
  // Rays aimed at the grid's corner bricks, outside the world box, must still
  // select the instance, so its margin exceeds the grid's clearance
  localparam string CORNER_REASON = "margin above the clearance for the corner bricks";

  chf_asset            grid;
  chf_placement        placement;
  int                  mshrs;
  int                  ways;
  int                  cursor;
  int                  set_bricks [$];
  bit           [31:0] atlas_low;
  bit           [31:0] atlas_high;

  function new(string name);
    super.new(name);
    budget = 300000;
  endfunction

  // ==========================================================================
  // Brick grid
  // ==========================================================================

  // Entry e of the 8 x 8 x 2 grid starts on slot e, so it sits in set e % 16.
  // Set 15 is left to the warm-up rays, one per indirection line.
  task grid_setup(int crowded_set = -1);
    int warm[$];
    chf_job job;
    env.standard_setup();
    mshrs = int'(env.config_word[21:17]);
    ways = int'(env.config_word[16:13]);
    env.axi.read_latency = 24;
    env.axi.log_reads = 1;
    grid = env.scene.bake_one(SHAPE_SPHERE, 2.5, 0.0, 0.0, 3, 3, 1);

    // The sphere overfills the two-brick slab so that every entry is present
    placement = env.scene.place(grid, 20.0, 20.0, 20.0, 0.5, 0.0, 0.9, .illegal(CORNER_REASON));

    foreach (grid.slots[e])
      if (grid.slots[e] != e)
        tb_error($sformatf("grid entry %0d baked on slot %0d", e, grid.slots[e]));
    atlas_low  = env.scene.slot_address(0);
    atlas_high = env.scene.slot_address(512);
    cursor     = 0;
    if (crowded_set >= 0) crowd_set(crowded_set);
    env.load_instances();
    default_params(16);
    env.commit_now();

    // Indirection lines warm
    for (int line = 0; line < grid.entries() / 16; line++) warm.push_back(16 * line + 15);
    job = brick_job(warm);
    env.submit(job);
    env.enable(1);
    env.wait_done();
    tb_info($sformatf("%0d MSHRs, %0d ways", mshrs, ways));
  endtask

  // The set gets one brick more than it has ways. Bricks are moved before the
  // first indirection read, so that no stale entry is cached.
  function void crowd_set(int set);
    int moved;
    set_bricks.delete();
    for (int e = set; e < grid.entries() && set_bricks.size() <= ways; e += 16)
    set_bricks.push_back(e);
    moved = 0;
    while (set_bricks.size() <= ways) begin
      int entry;
      entry = set + 1 + 16 * moved;
      move_brick(entry, grid.entries() + 16 * moved + set);
      set_bricks.push_back(entry);
      moved++;
    end
  endfunction

  function void coordinates_of(int entry, output int coordinate[3]);
    coordinate[0] = entry & ((1 << grid.log2[0]) - 1);
    coordinate[1] = (entry >> grid.log2[0]) & ((1 << grid.log2[1]) - 1);
    coordinate[2] = entry >> (grid.log2[0] + grid.log2[1]);
  endfunction

  function void move_brick(int entry, int slot);
    int coordinate[3];
    coordinates_of(entry, coordinate);
    env.scene.write_brick(grid, slot, coordinate[0], coordinate[1], coordinate[2]);
    env.mem.write16(env.scene.entry_address(grid, coordinate[0], coordinate[1], coordinate[2]),
                    16'h8000 | 16'(slot));
    grid.slots[entry] = slot;
  endfunction

  function bit [31:0] brick_address(int entry);
    return env.scene.slot_address(grid.slots[entry]);
  endfunction

  function int held_on(int entry);
    return env.axi.held_count(brick_address(entry), brick_address(entry) + 512);
  endfunction

  function bit in_set(bit [31:0] address, int set);
    if (address < atlas_low || address >= atlas_high) return 0;
    return int'(((address - atlas_low) >> 9) & 32'hF) == set;
  endfunction

  // Next unused entries outside set 15
  function void take_entries(int count, ref int entries[$]);
    entries.delete();
    while (entries.size() < count && cursor < grid.entries()) begin
      if (cursor % 16 != 15) entries.push_back(cursor);
      cursor++;
    end
    if (entries.size() < count) tb_error("grid has too few bricks for the test");
  endfunction

  // ==========================================================================
  // Rays
  // ==========================================================================

  // Grid coordinates are turned into world ones through the unrotated placement
  function void grid_ray(chf_job job, int index, real grid_point[3], real direction[3], real tmax);
    real origin[3];
    for (int a = 0; a < 3; a++)
    origin[a] = placement.center[a] +
          (grid_point[a] - real'(1 << grid.log2[a]) / 2.0) / placement.scale;
    env.scene.write_ray(job.ray_address(index), origin, direction, 0.0, tmax, 32'(index));
    env.scene.write_list(job.list_address(index), 1, '{0});
  endfunction

  // Short rays from near the brick center that finish inside the brick
  function chf_job brick_job(int entries[$], int per_brick = 1);
    chf_job job;
    job = env.new_job(entries.size() * per_brick, env.epochs.current_seq());
    foreach (entries[n]) begin
      int coordinate[3];
      coordinates_of(entries[n], coordinate);
      for (int r = 0; r < per_brick; r++) begin
        real point[3];
        point[0] = coordinate[0] + 0.5 + env.rng.uniform(-0.2, 0.2);
        point[1] = coordinate[1] + 0.5 + env.rng.uniform(-0.2, 0.2);
        point[2] = coordinate[2] + 0.3;
        grid_ray(job, n * per_brick + r, point, '{0.0, 0.0, 1.0}, 0.4);
      end
    end
    check_targets(job, entries, per_brick, env.epochs.find(job.seq));
    return job;
  endfunction

  // Every ray must sample its own brick and no other
  function void check_targets(chf_job job, int entries[$], int per_brick, chf_epoch epoch);
    for (int i = 0; i < int'(job.count); i++) begin
      chf_ray_result        dry;
      bit            [31:0] target;
      target = brick_address(entries[i/per_brick]);
      dry    = env.model.predict(epoch, job.ray_address(i), job.list_address(i));
      if (dry.bricks.size() != 1 || dry.bricks[0] != target)
        tb_error(
            $sformatf(
            "%s ray %0d samples %0d bricks, not only %08h", job.name(), i, dry.bricks.size(), target
            ));
    end
  endfunction

  // ==========================================================================
  // Waits
  // ==========================================================================

  task wait_held(int count, bit [31:0] low, bit [31:0] high, int timeout, string what);
    int waited;
    int held;
    waited = 0;
    held   = env.axi.held_count(low, high);
    while (held < count && waited < timeout) begin
      env.wait_cycles(4);
      waited += 4;
      held = env.axi.held_count(low, high);
    end
    if (held < count)
      tb_error($sformatf("%s: %0d of %0d reads held after %0d cycles", what, held, count, timeout));
  endtask

  task wait_job(chf_job job, int timeout = 40000);
    int waited;
    waited = 0;
    while (!job.completed && waited < timeout) begin
      env.poll_head();
      env.wait_cycles(4);
      waited += 8;
    end
    if (!job.completed)
      tb_error($sformatf("%s not completed after %0d cycles", job.name(), timeout));
  endtask

  task wait_returned(chf_read_burst burst, int timeout = 4000);
    int waited;
    waited = 0;
    while (burst.done_cycle < 0 && waited < timeout) begin
      env.wait_cycles(1);
      waited++;
    end
    if (burst.done_cycle < 0)
      tb_error($sformatf(
               "released read of %08h not returned after %0d cycles", burst.address, timeout));
  endtask

  task release_one(bit [31:0] low, bit [31:0] high);
    chf_read_burst burst;
    burst = env.axi.release_read(low, high);
    if (burst == null) tb_error($sformatf("no held read in %08h to %08h", low, high));
    else wait_returned(burst);
  endtask

  task drain_brick(int entry);
    while (held_on(entry) > 0) release_one(brick_address(entry), brick_address(entry) + 512);
  endtask

  // Latest read of the address accepted at or after the cycle
  function chf_read_burst find_read(bit [31:0] address, longint after);
    for (int i = env.axi.read_log.size() - 1; i >= 0; i--) begin
      if (env.axi.read_log[i].accept_cycle < after) break;
      if (env.axi.read_log[i].address == address) return env.axi.read_log[i];
    end
    return null;
  endfunction

  task wait_read(bit [31:0] address, longint after, int timeout, output chf_read_burst burst);
    int waited;
    waited = 0;
    burst  = find_read(address, after);
    while (burst == null && waited < timeout) begin
      env.wait_cycles(1);
      waited++;
      burst = find_read(address, after);
    end
  endtask

  task wait_retired(bit [7:0] seq, int timeout = 20000);
    chf_epoch epoch;
    int       waited;
    epoch  = env.epochs.find(seq);
    waited = 0;
    while (!epoch.retired_seen && waited < timeout) begin
      env.poll_retired_register();
      env.wait_cycles(16);
      waited += 24;
    end
    if (!epoch.retired_seen) tb_error($sformatf("epoch %0d never retired", seq));
  endtask

  // Only the MSHR file limits the count: every brick of these tests has a
  // set with free ways
  task expect_file_full(string what, int timeout = 4000);
    wait_held(mshrs, atlas_low, atlas_high, timeout, what);
    if (env.axi.held_count() > mshrs)
      tb_error($sformatf(
               "%s: %0d brick fills outstanding with %0d MSHRs", what, env.axi.held_count(), mshrs
               ));
  endtask

  // Fresh bricks and the given ones after the last hold
  task finish_clean(chf_range hold, int again[$] = '{});
    chf_job job;
    int     entries[$];
    env.mem.drop_read_hold(hold);
    void'(env.axi.release_reads());
    env.wait_done();
    take_entries(12, entries);
    foreach (again[i]) entries.push_back(again[i]);
    job = brick_job(entries, 2);
    env.submit(job);
    env.wait_done();
  endtask

  // ==========================================================================
  // C1, reservation kept by a freed ray slot
  // ==========================================================================

  // A reservation held by a freed slot is not visible at the ports. Its
  // consequence is an MSHR that is never allocated again, so the survivors,
  // admitted before the abort, must get back every MSHR.
  task proto_c1();
    chf_job   aborted;
    chf_job   survivor;
    chf_range hold;
    int       first    [$];
    int       second   [$];
    int       poisoned;
    longint   dropped;

    grid_setup();
    hold = env.mem.add_read_hold(atlas_low, atlas_high);
    take_entries(mshrs + 4, first);
    take_entries(mshrs + 4, second);

    // Full MSHR file with waiters of the job to abort
    aborted = brick_job(first, 2);
    env.submit(aborted);
    expect_file_full("MSHR file filled by the job to abort", 20000);
    survivor = brick_job(second, 1);
    env.submit(survivor);
    env.wait_cycles(1500);
    expect_file_full("survivors parked on the full file");

    // Poisoned MSHR, its rays replay into the full-file mask
    poisoned = -1;
    foreach (first[i]) if (poisoned < 0 && held_on(first[i]) > 0) poisoned = first[i];
    env.set_invalidate('{grid.slots[poisoned]});
    env.commit_now();
    env.wait_cycles(1000);
    if (env.axi.held_count() != mshrs)
      tb_error($sformatf(
               "%0d brick fills outstanding after the invalidate, expected %0d",
               env.axi.held_count(),
               mshrs
               ));

    // Abort while rays wait on the full file
    env.abort(aborted.ring_index, ABORT_MUST, ABORT_AT_RUNNING);
    wait_job(aborted);
    require(aborted.aborted_results > 0, "aborted rays");
    if (survivor.results.num() != 0) tb_error("survivors finished with their fills held");

    // Dropped fill first, then every fill of the aborted job
    release_one(brick_address(poisoned), brick_address(poisoned) + 512);
    dropped = env.tb.cycle;
    foreach (first[i]) drain_brick(first[i]);
    expect_file_full("MSHRs allocated again by the survivors");
    tb_info($sformatf("survivors hold %0d brick fills", env.axi.held_count()));
    finish_clean(hold, '{poisoned});
    if (find_read(brick_address(poisoned), dropped) == null)
      tb_error("invalidated brick not read again after its dropped fill");
  endtask

  // ==========================================================================
  // C2, released reservation left idle
  // ==========================================================================

  // Whether an aborted holder returns with a reservation is decided inside the
  // unit. The three holder jobs are aborted at spread points of the release
  // train to make it likely. An idle released reservation leaves an MSHR free
  // while waiters park, which the final count shows.
  task proto_c2();
    chf_job   holders [3];
    chf_job   waiters;
    chf_range hold;
    int       first   [$];
    int       second  [$];
    int       slots   [$];

    grid_setup();
    hold = env.mem.add_read_hold(atlas_low, atlas_high);
    take_entries(mshrs, first);
    take_entries(mshrs + 8, second);

    // Every MSHR taken by the holders, then more waiters than MSHRs
    for (int j = 0; j < 3; j++) begin
      int part[$];
      foreach (first[i]) if (i % 3 == j) part.push_back(first[i]);
      holders[j] = brick_job(part, 2);
      env.post(holders[j]);
    end
    env.advance_tail();
    expect_file_full("MSHR file filled by the holders", 20000);
    waiters = brick_job(second, 1);
    env.submit(waiters);
    env.wait_cycles(1500);
    expect_file_full("waiters parked on the full file");

    // Every MSHR poisoned, the holders replay into the full-file mask
    foreach (first[i]) slots.push_back(grid.slots[first[i]]);
    env.set_invalidate(slots);
    env.commit_now();
    env.wait_cycles(1000);
    if (env.axi.held_count() != mshrs)
      tb_error($sformatf(
               "%0d brick fills outstanding after poisoning %0d MSHRs", env.axi.held_count(), mshrs
               ));

    // Dropped fills return one by one while the holders are aborted
    fork
      begin
        foreach (first[i]) begin
          void'(env.axi.release_read(brick_address(first[i]), brick_address(first[i]) + 512));
          env.wait_cycles(20);
        end
      end
      begin
        for (int j = 0; j < 3; j++) begin
          env.wait_cycles(40 + 90 * j);
          env.abort(holders[j].ring_index, ABORT_MUST, ABORT_AT_RUNNING);
        end
      end
    join
    for (int j = 0; j < 3; j++) wait_job(holders[j]);
    if (waiters.results.num() != 0) tb_error("waiters finished with their fills held");

    // Every freed MSHR reaches a waiter
    expect_file_full("MSHRs taken again after the holders left");
    finish_clean(hold);
    require(waiters.results.num() == int'(waiters.count), "every waiter finishing");
  endtask

  // ==========================================================================
  // C3, poisoned MSHR freed at the invalidate
  // ==========================================================================

  // Rays from the +x face of a brick that the sphere surface crosses, toward
  // its center, so that the result depends on the brick content
  function chf_job surface_job(int entry, int count, bit [7:0] seq);
    chf_job job;
    int     coordinate[3];
    coordinates_of(entry, coordinate);
    job = env.new_job(count, seq);
    for (int i = 0; i < count; i++) begin
      real point[3];
      point[0] = coordinate[0] + 0.95;
      point[1] = coordinate[1] + 0.5 + env.rng.uniform(-0.25, 0.25);
      point[2] = coordinate[2] + 0.5 + env.rng.uniform(-0.25, 0.25);
      grid_ray(job, i, point, '{-1.0, env.rng.uniform(-0.05, 0.05), 0.0}, 1.5);
    end
    return job;
  endfunction

  task proto_c3();
    chf_job               earlier;
    chf_job               later;
    chf_range             hold;
    chf_epoch             first_epoch;
    chf_read_burst        fresh;
    chf_ray_result        old_result   [$];
    int                   entry;
    int                   coordinate   [3];
    int                   differ;
    bit            [31:0] low;
    bit            [31:0] high;
    longint               commit_cycle;

    grid_setup();
    entry = 6 + 8 * 4;
    coordinates_of(entry, coordinate);
    low         = brick_address(entry);
    high        = low + 512;
    hold        = env.mem.add_read_hold(low, high);
    first_epoch = env.epochs.find(env.epochs.current_seq());

    // Old fill held, its rays leave by abort
    earlier     = surface_job(entry, 4, env.epochs.current_seq());
    check_targets(earlier, '{entry}, 4, first_epoch);
    env.submit(earlier);
    wait_held(1, low, high, 20000, "fill of the brick to rewrite");
    env.abort(earlier.ring_index, ABORT_MUST, ABORT_AT_RUNNING);
    wait_job(earlier);

    // No epoch reaches the brick, so it may be rewritten
    env.reg_write_ok(REG_INST_COUNT, 32'd0);
    env.commit_now();
    wait_retired(first_epoch.seq);
    void'(env.mem.add_forbidden(low, high, env.tb.cycle));
    later = surface_job(entry, 8, 8'(env.epochs.current_seq() + 1));
    check_targets(later, '{entry}, 8, first_epoch);
    for (int i = 0; i < 8; i++)
      old_result.push_back(env.model.predict(
                           first_epoch, later.ray_address(i), later.list_address(i)));
    env.scene.write_brick(grid, grid.slots[entry], coordinate[0], coordinate[1], coordinate[2],
                          0.2);
    check_targets(later, '{entry}, 8, first_epoch);
    differ = 0;
    for (int i = 0; i < 8; i++) begin
      chf_ray_result dry;
      dry = env.model.predict(first_epoch, later.ray_address(i), later.list_address(i));
      if (dry.value() != old_result[i].value()) differ++;
    end
    require(differ > 0, "rays whose result depends on the rewrite");

    // Invalidate against the held fill, then a new miss at once
    env.mem.forbidden.delete();
    env.reg_write_ok(REG_INST_COUNT, 32'd1);
    env.set_invalidate('{grid.slots[entry]});
    commit_cycle = env.tb.cycle;
    env.commit_now();
    env.submit(later);
    wait_held(2, low, high, 6000, "fresh fill beside the poisoned one");
    fresh = find_read(low, commit_cycle);
    if (fresh == null) tb_error("brick not read again after its invalidate");

    // Old response first, the new rays must still wait for their own
    release_one(low, high);
    env.wait_cycles(300);
    if (later.results.num() != 0)
      tb_error($sformatf("%0d rays finished on the dropped fill", later.results.num()));
    env.mem.drop_read_hold(hold);
    void'(env.axi.release_reads());
    env.wait_done();
    require(later.results.num() == 8 && later.aborted_results == 0, "results of the new rays");
  endtask

  // ==========================================================================
  // C4, no victim way
  // ==========================================================================

  task watch_set(int set, ref bit running, ref int most);
    most = 0;
    while (running) begin
      int live;
      @(posedge env.tb.clk_i);
      live = 0;
      foreach (env.axi.reads[i]) if (in_set(env.axi.reads[i].address, set)) live++;
      if (live > most) most = live;
    end
  endtask

  task proto_c4();
    chf_job               job;
    chf_range             hold;
    chf_read_burst        late;
    bit                   running;
    int                   most;
    int                   missing;
    int                   released;
    bit            [31:0] address;

    grid_setup(CROWDED_SET);
    hold    = env.mem.add_read_hold(atlas_low, atlas_high);
    running = 1;
    fork
      watch_set(CROWDED_SET, running, most);
    join_none

    // Every way held, one brick left over
    job = brick_job(set_bricks, 2);
    env.submit(job);
    wait_held(ways, atlas_low, atlas_high, 20000, "fills holding every way");
    env.wait_cycles(2000);
    if (env.axi.held_count() != ways)
      tb_error($sformatf("%0d fills outstanding in a set of %0d ways", env.axi.held_count(), ways));
    missing = -1;
    foreach (set_bricks[i]) if (held_on(set_bricks[i]) == 0) missing = set_bricks[i];
    if (missing < 0) begin
      tb_error("every brick of the crowded set was read");
      return;
    end
    if (job.results.num() != 0) tb_error("rays finished with every fill held");

    // Fills return one at a time until the last brick is read
    address  = brick_address(missing);
    released = 0;
    late     = null;
    while (late == null && env.axi.held_count() > 0) begin
      release_one(atlas_low, atlas_high);
      released++;
      wait_read(address, 0, 800, late);
    end
    if (late == null) tb_error("brick left over never read after the ways freed");
    else
      tb_info($sformatf("left-over brick %08h read after %0d fills returned", address, released));
    env.mem.drop_read_hold(hold);
    void'(env.axi.release_reads());
    env.wait_done();
    running = 0;
    env.wait_cycles(2);
    if (most > ways)
      tb_error($sformatf(
               "%0d fills of set %0d outstanding at once with %0d ways", most, CROWDED_SET, ways));
    require(released > 0, "a wait for a way");
  endtask

  // ==========================================================================
  // C5, full-file join in the freeing cycle
  // ==========================================================================

  // The join cycle is not visible at the ports. The probe's ray record is
  // released at a fixed point and the last beat of the owner's fill moves one
  // cycle per trial across the probe's allocation, so one trial lands on the
  // freeing cycle. A probe that joins there unreserved stays parked, because
  // the other MSHRs hold poisoned fills that do not return during the sweep.
  task c5_trial(int offset, int x_entry, int z_entry, output int latency, output int last_beat);
    chf_job               owner;
    chf_job               probe;
    chf_range             fill_hold;
    chf_range             record_hold;
    chf_read_burst        fill;
    chf_read_burst        record;
    chf_read_burst        miss;
    bit            [31:0] x_low;
    bit            [31:0] z_low;
    int                   lead;
    longint               start;

    x_low     = brick_address(x_entry);
    z_low     = brick_address(z_entry);
    fill_hold = env.mem.add_read_hold(x_low, x_low + 512);
    owner     = brick_job('{x_entry});
    env.submit(owner);
    wait_held(1, x_low, x_low + 512, 4000, "fill that fills the MSHR file");
    probe       = brick_job('{z_entry});
    record_hold = env.mem.add_read_hold(probe.ray_address(0), probe.ray_address(1));
    env.submit(probe);
    wait_held(1, probe.ray_address(0), probe.ray_address(1), 4000, "ray record of the probe");
    env.wait_cycles(300);
    env.mem.drop_read_hold(fill_hold);
    env.mem.drop_read_hold(record_hold);

    // Both releases relative to the ray record
    lead  = (offset < 0) ? 0 - offset : 0;
    start = env.tb.cycle + longint'(lead);
    fill  = null;
    fork
      begin
        env.wait_cycles(lead);
        record = env.axi.release_read(probe.ray_address(0), probe.ray_address(1));
        if (record == null) tb_error("ray record of the probe was not held");
      end
      begin
        if (offset > 0) env.wait_cycles(offset);
        fill = env.axi.release_read(x_low, x_low + 512);
      end
    join
    wait_read(z_low, start, 3000, miss);
    if (miss == null) begin
      tb_error($sformatf(
               "fill release offset %0d: probe parked with a free MSHR, no read of %08h by cycle %0d",
               offset,
               z_low,
               env.tb.cycle
               ));
      release_one(atlas_low, atlas_high);
      wait_read(z_low, start, 3000, miss);
    end
    if (fill == null) begin
      tb_error($sformatf("fill of %08h was not held", x_low));
      last_beat = 0;
    end else begin
      wait_returned(fill);
      last_beat = int'(fill.done_cycle - start);
    end
    latency = (miss != null) ? int'(miss.accept_cycle - start) : -1;
    wait_job(owner);
    wait_job(probe);
  endtask

  task proto_c5();
    chf_job        fillers;
    chf_range      hold;
    int            entries        [$];
    int            pairs          [$];
    int            slots          [$];
    int            latency;
    int            last_beat;
    int            direct;
    int            woken;
    int            boundary;
    int unsigned   direct_latency;
    chf_job        probe;
    chf_range      record_hold;
    chf_read_burst miss;
    longint        start;

    grid_setup();

    // Every MSHR but one holds a poisoned fill with no waiter
    hold = env.mem.add_read_hold(atlas_low, atlas_high);
    take_entries(mshrs - 1, entries);
    fillers = brick_job(entries, 1);
    env.submit(fillers);
    wait_held(mshrs - 1, atlas_low, atlas_high, 20000, "filler fills");
    env.abort(fillers.ring_index, ABORT_MUST, ABORT_AT_RUNNING);
    wait_job(fillers);
    foreach (entries[i]) slots.push_back(grid.slots[entries[i]]);
    env.set_invalidate(slots);
    env.commit_now();
    env.mem.drop_read_hold(hold);

    // Latency from the ray record to the brick read with a free MSHR
    take_entries(1, entries);
    probe       = brick_job(entries);
    record_hold = env.mem.add_read_hold(probe.ray_address(0), probe.ray_address(1));
    env.submit(probe);
    wait_held(1, probe.ray_address(0), probe.ray_address(1), 4000, "ray record of the probe");
    env.wait_cycles(300);
    env.mem.drop_read_hold(record_hold);
    start = env.tb.cycle;
    void'(env.axi.release_read(probe.ray_address(0), probe.ray_address(1)));
    wait_read(brick_address(entries[0]), start, 3000, miss);
    if (miss == null) begin
      tb_error("probe brick never read with a free MSHR");
      return;
    end
    direct_latency = int'(miss.accept_cycle - start);
    wait_job(probe);
    tb_info($sformatf("probe brick read %0d cycles after its ray record", direct_latency));

    // The MSHR frees when its owner's next pass ends the pin, some cycles
    // after the last beat, so the freeing cycle is found by a bisection of the
    // fill's release offset before the sweep crosses it
    take_entries(2 * (2 * SWEEP_HALF + 1), pairs);
    direct   = 0;
    woken    = 0;
    boundary = 0;
    begin
      int low;
      int high;
      int trial;
      low   = int'(direct_latency) - FILL_SPAN - PIN_REACH;
      high  = int'(direct_latency) - FILL_SPAN + SWEEP_HALF;
      trial = 0;
      while (high - low > 1 && trial < 2 * SWEEP_HALF - 2 * SWEEP_NEAR) begin
        int middle;
        middle = (low + high) / 2;
        c5_trial(middle, pairs[2*trial], pairs[2*trial+1], latency, last_beat);
        trial++;
        if (latency >= 0 && latency <= int'(direct_latency) + 1) low = middle;
        else high = middle;
      end
      for (int step = -SWEEP_NEAR; step <= SWEEP_NEAR; step++) begin
        int offset;
        offset = high + step;
        c5_trial(offset, pairs[2*trial], pairs[2*trial+1], latency, last_beat);
        trial++;
        if (latency >= 0 && latency <= int'(direct_latency) + 1) direct++;
        else if (latency > int'(direct_latency) + 1) begin
          if (woken == 0) boundary = last_beat;
          woken++;
        end
        tb_debug(
            $sformatf(
            "offset %0d: last fill beat at %0d, probe brick read at %0d", offset, last_beat, latency
            ));
      end
    end
    tb_info($sformatf(
            "sweep: %0d probes allocated at once, %0d woken, first woken with the last beat at %0d",
            direct,
            woken,
            boundary
            ));
    require(direct > 0 && woken > 0, "both sides of the freeing cycle");
    finish_clean(hold);
  endtask

  virtual task run();
    case (name)
      "proto_c1": proto_c1();
      "proto_c2": proto_c2();
      "proto_c3": proto_c3();
      "proto_c4": proto_c4();
      "proto_c5": proto_c5();
      default:    tb_error($sformatf("no protocol case %s", name));
    endcase
  endtask
endclass

function automatic chf_test create_protocol_test(string name);
  chf_protocol_test test;
  if (!(name inside {"proto_c1", "proto_c2", "proto_c3", "proto_c4", "proto_c5"})) return null;
  test = new(name);
  return test;
endfunction
