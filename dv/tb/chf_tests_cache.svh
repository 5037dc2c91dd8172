// ============================================================================
// chf_tests_cache.svh : overfilled sets and a moved atlas
// ============================================================================

// ============================================================================
// Overfilled sets
// ============================================================================

// A baked scene whose bricks fall into a few cache sets. On top of the
// scoreboard's turn checks, the test needs a count of turns and times every
// ray step against W.
class chf_cache_turn_test extends chf_scene_test;
  int min_turns;

  function new(string name);
    super.new(name);
    budget = 6000000;
  endfunction

  virtual task run();
    if (!$value$plusargs("min_turns=%d", min_turns)) min_turns = -1;
    super.run();

    // Two ways a set make the turn common, eight make it rare
    if (min_turns < 0) min_turns = env.config_word[8:0] <= 64 ? 2000 : 1;

    // One commit adds W1 to the wait, which W covers many times over here
    tb_metric("longest_turn", real'(chf_turn_log::turn_so_far()));
    tb_metric("longest_step", real'(chf_turn_log::step_so_far()));
    tb_info($sformatf(
            "%0d turns, longest %0d cycles (slot %0d), longest ray step %0d cycles (slot %0d)",
            chf_turn_log::turns,
            chf_turn_log::turn_so_far(),
            chf_turn_log::longest_turn_slot,
            chf_turn_log::step_so_far(),
            chf_turn_log::longest_step_slot
            ));
    if (chf_turn_log::step_so_far() > chf_turn_log::wait_bound) begin
      tb_error($sformatf(
               "slot %0d took %0d cycles for a ray step, above W = %0d (%s)",
               chf_turn_log::longest_step_slot,
               chf_turn_log::step_so_far(),
               chf_turn_log::wait_bound,
               chf_turn_log::figures()
               ));
    end
    if (chf_turn_log::turns < min_turns) begin
      tb_error($sformatf(
               "%0d turns taken, the test needs at least %0d", chf_turn_log::turns, min_turns));
    end
  endtask
endclass

// ============================================================================
// Moved atlas
// ============================================================================

// Eight bricks on a stride of seven slots behind one instance, and a ninth
// behind a second instance that only the rays after the move sample
class chf_atlas_move_test extends chf_test;
  localparam bit [31:0] OLD_BASE = 32'h8000_0000;
  localparam bit [31:0] NEW_BASE = 32'h9000_0000;
  localparam bit [31:0] BASE_MASK = 32'hFFFF_FE00;
  localparam int FIRST_SLOT = 300;
  localparam int SLOT_STRIDE = 7;
  localparam int FRESH_SLOT = 356;
  localparam int RAYS = 30;
  localparam int FRESH_RAYS = 4;
  localparam real RAISE = 0.35;

  chf_asset moved;
  chf_asset fresh;
  real      center      [3];
  real      fresh_center[3];
  int       slots       [$];

  function new(string name);
    super.new(name);
    center       = '{16.0, 16.0, 16.0};
    fresh_center = '{24.0, 16.0, 16.0};
  endfunction

  // Entry e of the asset moves to slot first + stride * e, written at the
  // builder's atlas base
  function void relocate(chf_asset asset, int first, int stride);
    for (int iz = 0; iz < (1 << asset.log2[2]); iz++)
    for (int iy = 0; iy < (1 << asset.log2[1]); iy++)
    for (int ix = 0; ix < (1 << asset.log2[0]); ix++) begin
      int entry;
      int slot;
      entry = ix + (iy << asset.log2[0]) + (iz << (asset.log2[0] + asset.log2[1]));
      slot  = first + stride * entry;
      env.scene.write_brick(asset, slot, ix, iy, iz);
      env.mem.write16(env.scene.entry_address(asset, ix, iy, iz), 16'h8000 | 16'(slot));
      asset.slots[entry] = slot;
    end
  endfunction

  function void rewrite(chf_asset asset, real raise = RAISE);
    for (int iz = 0; iz < (1 << asset.log2[2]); iz++)
    for (int iy = 0; iy < (1 << asset.log2[1]); iy++)
    for (int ix = 0; ix < (1 << asset.log2[0]); ix++) begin
      int entry;
      entry = ix + (iy << asset.log2[0]) + (iz << (asset.log2[0] + asset.log2[1]));
      env.scene.write_brick(asset, asset.slots[entry], ix, iy, iz, raise);
    end
  endfunction

  // One step taken just off the surface, so that the sample sets the
  // aperture. Ray i starts in octant i mod 8, which is brick i mod 8.
  function void surface_ray(chf_job job, int index, int placement, real center[3], real low,
                            real high);
    real origin   [3];
    real direction[3];
    real length;
    real radius;
    real tmin;
    int  list     [$];
    for (int a = 0; a < 3; a++)
      direction[a] = (((index >> a) & 1) != 0 ? 1.0 : -1.0) * env.rng.uniform(0.5, 1.0);
    length = chf_shape::length3(direction[0], direction[1], direction[2]);
    radius = env.rng.uniform(low, high);
    tmin   = env.rng.uniform(4.0, 8.0);
    for (int a = 0; a < 3; a++) begin
      direction[a] = direction[a] / length;
      origin[a]    = center[a] + (radius - tmin) * direction[a];
    end
    env.scene.write_ray(job.ray_address(index), origin, direction, tmin, tmin + 12.0,
                        32'(index));
    list.push_back(placement);
    env.scene.write_list(job.list_address(index), 1, list);
  endfunction

  function chf_job surface_job(int fresh_rays);
    chf_job job;
    job = env.new_job(RAYS + fresh_rays, env.epochs.current_seq());
    for (int i = 0; i < RAYS; i++) surface_ray(job, i, 0, center, 1.6, 1.8);
    for (int i = RAYS; i < RAYS + fresh_rays; i++) surface_ray(job, i, 1, fresh_center, 0.8, 0.9);
    return job;
  endfunction

  task wait_idle();
    bit [31:0] value;
    for (int polls = 0; polls < 1000; polls++) begin
      env.reg_read_value(REG_STATUS, value);
      if (value[STATUS_IDLE]) return;
      env.wait_cycles(8);
    end
    tb_error("STATUS.IDLE never set after the job completed");
  endtask

  task move_atlas(bit [31:0] base);
    bit [1:0] resp;
    env.reg_write(REG_ATLAS_BASE, base, resp);
    if (resp != chf_pkg::AXI_OKAY)
      tb_error($sformatf("ATLAS_BASE write of %08h with STATUS.IDLE set answered %0d", base, resp));
    env.reg_expect(REG_ATLAS_BASE, base, BASE_MASK, "ATLAS_BASE after its write");
  endtask

  task run_job(chf_job job);
    env.submit(job);
    env.wait_done();
    wait_idle();
  endtask

  function longint slot_read(bit [31:0] base, int slot, int first_log);
    bit [31:0] address;
    address = {base[31:9], 9'd0} + 32'(512 * slot);
    for (int i = first_log; i < env.axi.read_log.size(); i++) begin
      chf_read_burst burst;
      burst = env.axi.read_log[i];
      if (longint'(burst.address) < longint'(address) + 512 &&
          longint'(burst.address) + 32 * longint'(burst.beats) > longint'(address))
        return burst.accept_cycle;
    end
    return -1;
  endfunction

  // Every brick read from the given log entry on lies at the new base
  function void check_reads(chf_job job, int first_log, bit every_slot,
                            bit [31:0] old_base = OLD_BASE, bit [31:0] new_base = NEW_BASE);
    int stale;
    stale = 0;
    for (int i = first_log; i < env.axi.read_log.size(); i++) begin
      chf_read_burst burst;
      burst = env.axi.read_log[i];
      if (burst.address >= old_base && burst.address < old_base + 32'h0010_0000) begin
        stale++;
        if (stale <= 4)
          tb_error($sformatf("%s: brick read at %08h (cycle %0d) lies at the old atlas base %08h",
                             job.name(), burst.address, burst.accept_cycle, old_base));
      end
    end
    if (stale > 4) tb_error($sformatf("%s: %0d brick reads at the old atlas base", job.name(), stale));
    if (!every_slot) return;
    foreach (slots[i])
      if (slot_read(new_base, slots[i], first_log) < 0)
        tb_error($sformatf("%s: slot %0d cached before the move was not read at the new base %08h",
                           job.name(), slots[i], new_base));
    if (slot_read(new_base, FRESH_SLOT, first_log) < 0)
      tb_error($sformatf("%s: slot %0d, first sampled after the move, was not read at %08h",
                         job.name(), FRESH_SLOT, new_base));
  endfunction

  // Every ray after the move must tell the two atlases apart by its
  // visibility, so that a stale brick cannot pass
  task check_distinct(chf_job job, bit [31:0] old_base = OLD_BASE, bit [31:0] new_base = NEW_BASE);
    chf_epoch epoch;
    int       same;
    epoch = env.epochs.find(job.seq);
    same  = 0;
    for (int i = 0; i < int'(job.count); i++) begin
      chf_ray_result at_old;
      chf_ray_result at_new;
      env.model.atlas_base = old_base;
      at_old = env.model.predict(epoch, job.ray_address(i), job.list_address(i));
      env.model.atlas_base = new_base;
      at_new = env.model.predict(epoch, job.ray_address(i), job.list_address(i));
      if (at_old.bricks.size() == 0 || at_new.visibility == at_old.visibility) begin
        same++;
        tb_info($sformatf("%s ray %0d: %s at the old base, %s at the new base", job.name(), i,
                          at_old.image(), at_new.image()));
      end
    end
    env.model.atlas_base = env.atlas_base;
    require(same == 0, "a visibility on every ray that differs between the two atlases");
  endtask

  // Results of the job that fit the bricks at the old base
  function int stale_results(chf_job job, bit [31:0] old_base = OLD_BASE);
    chf_epoch epoch;
    int       count;
    epoch = env.epochs.find(job.seq);
    count = 0;
    env.model.atlas_base = old_base;
    foreach (job.results[i]) begin
      chf_ray_result at_old;
      at_old = env.model.predict(epoch, job.ray_address(i), job.list_address(i));
      if (job.results[i] == at_old.value()) count++;
    end
    env.model.atlas_base = env.atlas_base;
    return count;
  endfunction

  // Bricks at the old base
  task build_scene();
    env.scene.atlas_base = OLD_BASE;
    env.standard_setup();
    moved = env.scene.bake_one(SHAPE_SPHERE, 0.7, 0.0, 0.0, 1, 1, 1);
    fresh = env.scene.bake_one(SHAPE_SPHERE, 0.35, 0.0, 0.0, 0, 0, 0);
    relocate(moved, FIRST_SLOT, SLOT_STRIDE);
    relocate(fresh, FRESH_SLOT, 1);
    foreach (moved.slots[i]) slots.push_back(moved.slots[i]);
    void'(env.scene.place(moved, center[0], center[1], center[2], 0.5, 0.0, 0.9));
    void'(env.scene.place(fresh, fresh_center[0], fresh_center[1], fresh_center[2], 0.5, 0.0,
                          0.9));
  endtask

  // One-step rays under epoch 1
  task start_epoch();
    env.load_instances();
    env.set_params(16'd256, 16'd0, 16'd1, 16'd16384);
    env.commit_now();
    env.axi.log_reads = 1;
    env.enable(1);
  endtask

  virtual task run();
    chf_job        first;
    chf_job        second;
    chf_job        third;
    bit            sampled  [bit [31:0]];
    int            none     [$];
    int            log_start;
    int            stale;

    // Every ray of the second job fails on a stale cache, so the limit leaves
    // room for the test's own checks after them
    if (error_limit < 100) error_limit = 100;
    build_scene();
    start_epoch();

    // Epoch 1 caches the eight bricks
    first = surface_job(0);
    run_job(first);
    foreach (first.predicted[i])
      foreach (first.predicted[i].bricks[b]) sampled[first.predicted[i].bricks[b]] = 1;
    foreach (slots[i])
      require(sampled.exists(OLD_BASE + 32'(512 * slots[i])),
              $sformatf("a sample of slot %0d before the move", slots[i]));

    // New bricks for the same slots at the new base
    move_atlas(NEW_BASE);
    env.scene.atlas_base = NEW_BASE;
    rewrite(moved);
    rewrite(fresh);

    // Epoch 2, the same instances and table
    env.set_invalidate(none);
    env.commit_now();
    second = surface_job(FRESH_RAYS);
    check_distinct(second);
    log_start = env.axi.read_log.size();
    run_job(second);
    stale = stale_results(second);
    if (stale > 0)
      tb_error($sformatf("%s: %0d of %0d results fit the bricks at the old base %08h",
                         second.name(), stale, second.count, OLD_BASE));
    check_reads(second, log_start, 1);

    // A write of the value already held
    move_atlas(NEW_BASE);
    env.commit_now();
    third = surface_job(FRESH_RAYS);
    check_distinct(third);
    log_start = env.axi.read_log.size();
    run_job(third);
    stale = stale_results(third);
    if (stale > 0)
      tb_error($sformatf("%s: %0d of %0d results fit the bricks at the old base %08h",
                         third.name(), stale, third.count, OLD_BASE));
    check_reads(third, log_start, 0);
    env.axi.log_reads = 0;
  endtask
endclass

// ============================================================================
// Atlas move edges
// ============================================================================

// The atlas_move scene with two more single-brick instances, one whose brick
// fill fails and one whose indirection fill fails. The base visits five
// values and the bricks alternate between plain and raised at each.
class chf_atlas_move_edges_test extends chf_atlas_move_test;
  localparam bit [31:0] THIRD_BASE = 32'hA000_0000;
  localparam bit [31:0] FOURTH_BASE = 32'hB000_0000;
  localparam bit [31:0] FIFTH_BASE = 32'hC000_0000;
  localparam bit [31:0] LOW_BITS = 32'h0000_0100;
  localparam bit [31:0] ATLAS_LOW = 32'h8000_0000;
  localparam bit [31:0] ATLAS_HIGH = 32'hD000_0000;
  localparam int BAD_BRICK_SLOT = 363;
  localparam int BAD_LINE_SLOT = 370;
  localparam int EDGE_RAYS = 4;
  localparam int HELD_RAYS = 8;

  chf_asset  bad_brick;
  chf_asset  bad_line;
  real       brick_center[3];
  real       line_center [3];
  bit [31:0] line_address;

  function new(string name);
    super.new(name);
    budget       = 600000;
    brick_center = '{8.0, 16.0, 16.0};
    line_center  = '{16.0, 24.0, 16.0};
  endfunction

  // ==========================================================================
  // Jobs and reads
  // ==========================================================================

  function chf_job spot_job(int count, int placement, real spot[3], real low, real high);
    chf_job job;
    job = env.new_job(count, env.epochs.current_seq());
    for (int i = 0; i < count; i++) surface_ray(job, i, placement, spot, low, high);
    return job;
  endfunction

  // The same ray records and lists in a new job of the current epoch
  function chf_job repeat_job(chf_job source);
    chf_job job;
    job = env.new_job(int'(source.count), env.epochs.current_seq());
    for (int i = 0; i < int'(source.count); i++) begin
      env.mem.write_beat(job.ray_address(i), env.mem.read_beat(source.ray_address(i)));
      env.mem.write_beat(job.list_address(i), env.mem.read_beat(source.list_address(i)));
    end
    return job;
  endfunction

  function chf_job fault_job();
    chf_job job;
    job = env.new_job(2 * EDGE_RAYS, env.epochs.current_seq());
    for (int i = 0; i < EDGE_RAYS; i++) begin
      surface_ray(job, i, 2, brick_center, 0.8, 0.9);
      surface_ray(job, EDGE_RAYS + i, 3, line_center, 0.8, 0.9);
    end
    return job;
  endfunction

  function void lay_atlas(bit [31:0] base, real raise);
    env.scene.atlas_base = base;
    rewrite(moved, raise);
    rewrite(fresh, raise);
    rewrite(bad_brick, raise);
    rewrite(bad_line, raise);
  endfunction

  function int reads_in(bit [31:0] low, bit [31:0] high, int first_log);
    int count;
    count = 0;
    for (int i = first_log; i < env.axi.read_log.size(); i++) begin
      chf_read_burst burst;
      burst = env.axi.read_log[i];
      if (longint'(burst.address) < longint'(high) &&
          longint'(burst.address) + 32 * longint'(burst.beats) > longint'(low))
        count++;
    end
    return count;
  endfunction

  function int table_reads(int first_log);
    return reads_in(env.scene.ind_base, env.scene.ind_base + 32'h1000, first_log);
  endfunction

  function int failures(chf_job job, int cause);
    int count;
    count = 0;
    foreach (job.predicted[i])
      if (job.predicted[i].status == ST_MEM_ERROR && job.predicted[i].cause == cause) count++;
    return count;
  endfunction

  // Results that sampled the brick at this address without an error
  function int good_samples(chf_job job, bit [31:0] address);
    int count;
    count = 0;
    foreach (job.predicted[i])
      if (job.predicted[i].status != ST_MEM_ERROR && job.predicted[i].uses_brick(address)) count++;
    return count;
  endfunction

  task check_moved(chf_job job, int first_log, bit [31:0] old_base, bit [31:0] new_base);
    int stale;
    stale = stale_results(job, old_base);
    if (stale > 0)
      tb_error($sformatf("%s: %0d of %0d results fit the bricks at the old base %08h", job.name(),
                         stale, job.count, old_base));
    check_reads(job, first_log, 1, old_base, new_base);
    if (table_reads(first_log) > 0)
      tb_error($sformatf("%s: %0d indirection reads after the move to %08h, which keeps the lines",
                         job.name(), table_reads(first_log), new_base));
  endtask

  // ==========================================================================
  // Registers
  // ==========================================================================

  task clear_refusal();
    env.reg_write_ok(REG_ERROR_STATUS, 32'h200);
    env.reg_expect(REG_ERROR_STATUS, 0, 32'h200, "ERROR_STATUS bit 9 after its clear");
    env.irq_error_cleared = 1;
  endtask

  task refused_move(bit [31:0] base, bit [31:0] held, string when);
    bit [1:0] resp;
    env.reg_write(REG_ATLAS_BASE, base, resp);
    if (resp != chf_pkg::AXI_SLVERR)
      tb_error($sformatf("ATLAS_BASE write of %08h %s answered %0d at cycle %0d, expected SLVERR",
                         base, when, resp, env.axil.accept_cycle));
    env.reg_expect(REG_ATLAS_BASE, held, '1, $sformatf("ATLAS_BASE after the write %s", when));
    env.reg_expect(REG_ERROR_STATUS, 32'h200, 32'h200,
                   $sformatf("ERROR_STATUS after the write %s", when));
    env.sb.required_errors[EB_REG_REFUSED] = 1'b1;
  endtask

  task wait_retired(bit [7:0] seq);
    for (int polls = 0; polls < 500; polls++) begin
      env.poll_retired_register();
      if (env.retired_valid && env.last_retired == seq) return;
      env.wait_cycles(16);
    end
    tb_error($sformatf("EPOCH_RETIRED never reached epoch %0d", seq));
  endtask

  // ==========================================================================
  // Refused while a fill is outstanding
  // ==========================================================================

  // The parked rays leave by abort, and their fill stays held
  task refuse_in_fill(output chf_job after);
    chf_job          parked;
    chf_range        hold;
    bit       [31:0] low;
    int              waited;
    int              log_start;
    low    = OLD_BASE + 32'(512 * FRESH_SLOT);
    hold   = env.mem.add_read_hold(low, low + 512);
    parked = spot_job(EDGE_RAYS, 1, fresh_center, 0.8, 0.9);
    env.submit(parked);
    waited = 0;
    while (env.axi.held_count(low, low + 512) == 0 && waited < 20000) begin
      env.wait_cycles(8);
      waited += 8;
    end
    require(env.axi.held_count(low, low + 512) > 0, "a held fill of the fresh brick");
    env.wait_cycles(400);
    env.abort(parked.ring_index, ABORT_MUST, ABORT_AT_RUNNING);
    env.wait_done(20000);
    require(parked.completed && parked.aborted_results > 0, "an aborted ray on a held fill");

    env.reg_expect(REG_STATUS, 0, 32'h1, "STATUS.IDLE with the aborted ray's fill held");
    refused_move(NEW_BASE, OLD_BASE, "with a brick fill outstanding");
    env.reg_expect(REG_STATUS, 0, 32'h1, "STATUS.IDLE after the refused write");
    require(env.axi.held_count(low, low + 512) > 0, "the fill still held after the refused write");

    env.mem.drop_read_hold(hold);
    void'(env.axi.release_reads(low, low + 512));
    wait_idle();
    move_atlas(NEW_BASE);
    lay_atlas(NEW_BASE, RAISE);
    after = surface_job(FRESH_RAYS);
    check_distinct(after, OLD_BASE, NEW_BASE);
    log_start = env.axi.read_log.size();
    run_job(after);
    check_moved(after, log_start, OLD_BASE, NEW_BASE);
  endtask

  // ==========================================================================
  // Ignored bits
  // ==========================================================================

  task ignored_bits(chf_job warm);
    chf_job        again;
    bit     [31:0] start_counts[14];
    bit     [31:0] end_counts  [14];
    int            log_start;
    if (env.stats) env.read_stats(start_counts);
    move_atlas(NEW_BASE | LOW_BITS);
    env.reg_expect(REG_ATLAS_BASE, NEW_BASE, '1, "ATLAS_BASE after a write of bits 8:0");
    again     = repeat_job(warm);
    log_start = env.axi.read_log.size();
    run_job(again);
    if (reads_in(ATLAS_LOW, ATLAS_HIGH, log_start) + table_reads(log_start) > 0)
      tb_error($sformatf("%s: %0d brick and %0d indirection reads after a write of bits 8:0",
                         again.name(), reads_in(ATLAS_LOW, ATLAS_HIGH, log_start),
                         table_reads(log_start)));
    if (!env.stats) return;
    env.read_stats(end_counts);
    require(end_counts[6] - start_counts[6] >= again.count, "a lookup for every repeated ray");
    if (end_counts[8] != start_counts[8] || end_counts[11] != start_counts[11])
      tb_error($sformatf("%s: MISSES %0d to %0d and FILLS %0d to %0d over a write of bits 8:0",
                         again.name(), start_counts[8], end_counts[8], start_counts[11], end_counts[11]));
  endtask

  // ==========================================================================
  // Refused after a COMMIT
  // ==========================================================================

  task refuse_after_commit(chf_job warm);
    chf_job again;
    chf_job after;
    bit     accepted;
    int     log_start;
    clear_refusal();
    env.commit(accepted);
    if (!accepted) tb_error("COMMIT with a free epoch slot refused");
    refused_move(THIRD_BASE, NEW_BASE, "straight after a COMMIT");
    env.reg_expect(REG_EPOCH_CURRENT, 32'(env.epochs.commits), 32'hFF,
                   "EPOCH_CURRENT after a COMMIT into a free slot");
    env.wait_staging_free();
    wait_idle();

    // The refused write removed no brick
    again     = repeat_job(warm);
    log_start = env.axi.read_log.size();
    run_job(again);
    if (reads_in(ATLAS_LOW, ATLAS_HIGH, log_start) + table_reads(log_start) > 0)
      tb_error($sformatf("%s: %0d brick and %0d indirection reads after a refused write",
                         again.name(), reads_in(ATLAS_LOW, ATLAS_HIGH, log_start),
                         table_reads(log_start)));

    move_atlas(THIRD_BASE);
    lay_atlas(THIRD_BASE, 0.0);
    after = surface_job(FRESH_RAYS);
    check_distinct(after, NEW_BASE, THIRD_BASE);
    log_start = env.axi.read_log.size();
    run_job(after);
    check_moved(after, log_start, NEW_BASE, THIRD_BASE);
  endtask

  // ==========================================================================
  // Taken while a COMMIT is held
  // ==========================================================================

  // With CONTROL.ENABLE clear no posted job is looked up, so every
  // superseded epoch keeps its slot and the last COMMIT is held
  task move_under_held_commit();
    chf_job waiting[$];
    chf_job late;
    bit     accepted;
    int     log_start;
    env.enable(0);
    wait_idle();
    wait_retired(env.epochs.current_seq() - 8'd1);
    for (int e = 1; e < env.epoch_slots(); e++) begin
      chf_job job;
      job = spot_job(HELD_RAYS, 0, center, 1.6, 1.8);
      env.submit(job);
      waiting.push_back(job);
      env.reg_write_ok(REG_K, 32'(256 + 64 * e));
      env.commit_now();
    end
    wait_idle();
    env.commit(accepted);
    if (!accepted) tb_error("COMMIT with every epoch slot live refused");
    env.reg_expect(REG_STATUS, 32'h5, 32'h5, "STATUS.IDLE and COMMIT_PENDING with the COMMIT held");

    move_atlas(FOURTH_BASE);
    lay_atlas(FOURTH_BASE, RAISE);
    late = surface_job(FRESH_RAYS);
    foreach (waiting[i]) check_distinct(waiting[i], THIRD_BASE, FOURTH_BASE);
    check_distinct(late, THIRD_BASE, FOURTH_BASE);
    log_start = env.axi.read_log.size();
    env.submit(late);
    env.enable(1);
    env.wait_done();
    wait_idle();
    env.reg_expect(REG_EPOCH_CURRENT, 32'(env.epochs.commits), 32'hFF,
                   "EPOCH_CURRENT after the held COMMIT took its slot");
    env.reg_expect(REG_STATUS, 32'h1, 32'h7, "STATUS after the held epoch's job");
    foreach (waiting[i])
      if (stale_results(waiting[i], THIRD_BASE) > 0)
        tb_error($sformatf("%s: results fit the bricks at the old base %08h", waiting[i].name(),
                           THIRD_BASE));

    // Only the held epoch's rays sample the fresh slot
    check_moved(late, log_start, THIRD_BASE, FOURTH_BASE);
  endtask

  // ==========================================================================
  // Error lines
  // ==========================================================================

  task error_lines();
    chf_job          first;
    chf_job          kept;
    chf_job          after;
    chf_range        brick_error;
    chf_range        line_error;
    bit       [31:0] brick_low;
    int              log_start;

    // A failing beat of one brick and a failing indirection line
    brick_low   = FOURTH_BASE + 32'(512 * BAD_BRICK_SLOT);
    brick_error = env.mem.add_read_error(brick_low + 32'h40, brick_low + 32'h60);
    line_error  = env.mem.add_read_error(line_address, line_address + 32);
    first       = fault_job();
    run_job(first);
    require(failures(first, EB_BRICK_READ) > 0, "a ray failed on the brick fill");
    require(failures(first, EB_IND_READ) > 0, "a ray failed on the indirection fill");
    env.reg_expect(REG_ERROR_STATUS, 32'h18, 32'h18, "ERROR_STATUS after the failed fills");

    // The memory now answers OKAY, so only the cached error lines fail the rays
    env.mem.drop_read_error(brick_error);
    env.mem.drop_read_error(line_error);
    env.model.error_slots[15'(BAD_BRICK_SLOT)] = 1;
    env.model.error_lines[line_address]   = 1;
    kept      = repeat_job(first);
    log_start = env.axi.read_log.size();
    run_job(kept);
    require(failures(kept, EB_BRICK_READ) > 0, "a ray on the kept brick error line");
    require(failures(kept, EB_IND_READ) > 0, "a ray on the kept indirection error line");
    if (reads_in(brick_low, brick_low + 512, log_start) + table_reads(log_start) > 0)
      tb_error($sformatf("%s: error lines read again before the move", kept.name()));

    // The move drops the brick error line and keeps the indirection one
    move_atlas(FIFTH_BASE);
    lay_atlas(FIFTH_BASE, 0.0);
    after     = repeat_job(first);
    log_start = env.axi.read_log.size();
    run_job(after);
    require(good_samples(after, FIFTH_BASE + 32'(512 * BAD_BRICK_SLOT)) > 0,
            "a normal result on the brick that failed before the move");
    require(failures(after, EB_IND_READ) > 0, "a ray on the indirection error line after the move");
    if (slot_read(FIFTH_BASE, BAD_BRICK_SLOT, log_start) < 0)
      tb_error($sformatf("%s: slot %0d was not read at the new base %08h", after.name(),
                         BAD_BRICK_SLOT, FIFTH_BASE));
    if (reads_in(FOURTH_BASE, FOURTH_BASE + 32'h0010_0000, log_start) > 0)
      tb_error($sformatf("%s: brick reads at the old base %08h", after.name(), FOURTH_BASE));
    if (table_reads(log_start) > 0)
      tb_error($sformatf("%s: %0d indirection reads after the move, which keeps the lines",
                         after.name(), table_reads(log_start)));
  endtask

  // Neither error line can have been evicted or invalidated. CONFIG does not
  // give the indirection ways, so they come from the build configuration.
  task check_residence();
    bit lines[bit [31:0]];
    int brick_set;
    foreach (env.axi.read_log[i]) begin
      chf_read_burst burst;
      burst = env.axi.read_log[i];
      if (burst.address >= env.scene.ind_base && burst.address < env.scene.ind_base + 32'h1000)
        lines[burst.address] = 1;
    end
    require(lines.size() <= int'(chf_pkg::CHF_CFG.ind_ways),
            $sformatf("at most %0d indirection lines, not %0d", chf_pkg::CHF_CFG.ind_ways,
                      lines.size()));
    brick_set = BAD_BRICK_SLOT % 16;
    foreach (env.scene.assets[a])
      foreach (env.scene.assets[a].slots[e])
        if (env.scene.assets[a].slots[e] != BAD_BRICK_SLOT &&
            env.scene.assets[a].slots[e] % 16 == brick_set)
          tb_error($sformatf("slot %0d shares cache set %0d with the failing brick",
                             env.scene.assets[a].slots[e], brick_set));
  endtask

  virtual task run();
    chf_job warm;
    chf_job sampled;
    if (error_limit < 100) error_limit = 100;
    env.poll_retired = 1;

    build_scene();
    bad_brick = env.scene.bake_one(SHAPE_SPHERE, 0.35, 0.0, 0.0, 0, 0, 0);
    bad_line  = env.scene.bake_one(SHAPE_SPHERE, 0.35, 0.0, 0.0, 0, 0, 0);
    relocate(bad_brick, BAD_BRICK_SLOT, 1);
    relocate(bad_line, BAD_LINE_SLOT, 1);
    void'(env.scene.place(bad_brick, brick_center[0], brick_center[1], brick_center[2], 0.5, 0.0,
                          0.9));
    void'(env.scene.place(bad_line, line_center[0], line_center[1], line_center[2], 0.5, 0.0,
                          0.9));
    line_address = env.scene.entry_address(bad_line, 0, 0, 0) & ~32'h1F;
    start_epoch();

    warm = surface_job(0);
    run_job(warm);
    refuse_in_fill(sampled);
    ignored_bits(sampled);
    refuse_after_commit(sampled);
    move_under_held_commit();
    error_lines();
    check_residence();
    env.axi.log_reads = 0;
  endtask
endclass

function automatic chf_test create_cache_test(string name);
  case (name)
    "cache_turns": begin
      chf_cache_turn_test test;
      test = new(name);
      return test;
    end
    "atlas_move": begin
      chf_atlas_move_test test;
      test = new(name);
      return test;
    end
    "atlas_move_edges": begin
      chf_atlas_move_edges_test test;
      test = new(name);
      return test;
    end
    default: return null;
  endcase
endfunction
