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

  function void rewrite(chf_asset asset);
    for (int iz = 0; iz < (1 << asset.log2[2]); iz++)
    for (int iy = 0; iy < (1 << asset.log2[1]); iy++)
    for (int ix = 0; ix < (1 << asset.log2[0]); ix++) begin
      int entry;
      entry = ix + (iy << asset.log2[0]) + (iz << (asset.log2[0] + asset.log2[1]));
      env.scene.write_brick(asset, asset.slots[entry], ix, iy, iz, RAISE);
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
  function void check_reads(chf_job job, int first_log, bit every_slot);
    int stale;
    stale = 0;
    for (int i = first_log; i < env.axi.read_log.size(); i++) begin
      chf_read_burst burst;
      burst = env.axi.read_log[i];
      if (burst.address >= OLD_BASE && burst.address < OLD_BASE + 32'h0010_0000) begin
        stale++;
        if (stale <= 4)
          tb_error($sformatf("%s: brick read at %08h (cycle %0d) lies at the old atlas base %08h",
                             job.name(), burst.address, burst.accept_cycle, OLD_BASE));
      end
    end
    if (stale > 4) tb_error($sformatf("%s: %0d brick reads at the old atlas base", job.name(), stale));
    if (!every_slot) return;
    foreach (slots[i])
      if (slot_read(NEW_BASE, slots[i], first_log) < 0)
        tb_error($sformatf("%s: slot %0d cached before the move was not read at the new base %08h",
                           job.name(), slots[i], NEW_BASE));
    if (slot_read(NEW_BASE, FRESH_SLOT, first_log) < 0)
      tb_error($sformatf("%s: slot %0d, first sampled after the move, was not read at %08h",
                         job.name(), FRESH_SLOT, NEW_BASE));
  endfunction

  // Every ray after the move must tell the two atlases apart by its
  // visibility, so that a stale brick cannot pass
  task check_distinct(chf_job job);
    chf_epoch epoch;
    int       same;
    epoch = env.epochs.find(job.seq);
    same  = 0;
    for (int i = 0; i < int'(job.count); i++) begin
      chf_ray_result at_old;
      chf_ray_result at_new;
      env.model.atlas_base = OLD_BASE;
      at_old = env.model.predict(epoch, job.ray_address(i), job.list_address(i));
      env.model.atlas_base = NEW_BASE;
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
  function int stale_results(chf_job job);
    chf_epoch epoch;
    int       count;
    epoch = env.epochs.find(job.seq);
    count = 0;
    env.model.atlas_base = OLD_BASE;
    foreach (job.results[i]) begin
      chf_ray_result at_old;
      at_old = env.model.predict(epoch, job.ray_address(i), job.list_address(i));
      if (job.results[i] == at_old.value()) count++;
    end
    env.model.atlas_base = env.atlas_base;
    return count;
  endfunction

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

    // Bricks at the old base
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
    env.load_instances();
    env.set_params(16'd256, 16'd0, 16'd1, 16'd16384);
    env.commit_now();
    env.axi.log_reads = 1;
    env.enable(1);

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
    default: return null;
  endcase
endfunction
