// ============================================================================
// chf_env.svh : testbench environment and register sequences
// ============================================================================

class chf_env;
  virtual chf_tb_if          tb;
  virtual chf_axi_if         axi_vif;
  virtual chf_axil_if        axil_vif;

  chf_rng                    rng;
  chf_mem_model              mem;
  chf_axi_slave              axi;
  chf_axil_master            axil;
  chf_irq_monitor            irq;
  chf_ref_model              model;
  chf_epoch_log              epochs;
  chf_job_ring               ring;
  chf_scoreboard             sb;
  chf_scene_builder          scene;

  bit                 [31:0] staging           [512];
  bit                 [31:0] config_word;
  bit                        smooth;
  bit                        stats;
  bit                 [10:0] allowed_errors;
  bit                        irq_error_cleared;
  int unsigned               job_count;
  bit                 [31:0] atlas_base;
  bit                 [15:0] last_head;
  bit                 [ 7:0] last_retired;
  bit                        retired_valid;
  bit                 [ 7:0] retired_order     [  $];
  bit                        poll_retired;
  bit                        model_only;
  longint                    write_hold_from;

  function new(virtual chf_tb_if tb, virtual chf_axi_if axi_vif, virtual chf_axil_if axil_vif,
               bit [63:0] seed);
    this.tb       = tb;
    this.axi_vif  = axi_vif;
    this.axil_vif = axil_vif;
    rng           = new(seed);
    mem           = new();
    axi           = new(axi_vif, tb, mem, seed ^ 64'hA5A5_0001);
    axil          = new(axil_vif, tb, seed ^ 64'hA5A5_0002);
    irq           = new(tb);
    model         = new(mem);
    epochs        = new();
    ring          = new(mem);
    sb            = new(model, epochs, ring);
    scene         = new(mem, rng);
    axi.observer  = sb;
    chf_turn_log::clear();
    write_hold_from = -1;
    clear_state();
  endfunction

  function void clear_state();
    foreach (staging[i]) staging[i] = '0;
    epochs.clear();
    sb.clear();
    irq.clear();
    ring.tail         = 0;
    allowed_errors    = '0;
    irq_error_cleared = 0;
    job_count         = 0;
    atlas_base        = 0;
    last_head         = 0;
    last_retired      = 0;
    retired_valid     = 0;
    poll_retired      = 0;
    model_only        = 0;
    retired_order.delete();
    model.atlas_base = 0;
    model.error_slots.delete();
    model.error_lines.delete();
  endfunction

  task start();
    axil.drive_idle();
    fork
      axi.run();
      irq.run();
      track_latency();
    join_none
  endtask

  task wait_cycles(int cycles);
    repeat (cycles) @(posedge tb.clk_i);
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================

  // The reset edge falls between clock edges because it is asynchronous
  task reset_dut(int cycles = 8);
    @(negedge tb.clk_i);
    #2;
    tb.rst_n = 1'b0;
    axil.drive_idle();
    repeat (cycles) @(posedge tb.clk_i);
    @(negedge tb.clk_i);
    tb.rst_n = 1'b1;
    clear_state();
    wait_cycles(8);
  endtask

  task read_config();
    bit [31:0] value;
    reg_read_value(REG_CONFIG, value);
    config_word        = value;
    smooth             = value[CONFIG_SMOOTH];
    stats              = value[CONFIG_STATISTICS];
    model.smooth_build = smooth;
    chf_turn_log::size(value);
    tb_info($sformatf("CONFIG %08h: smooth blending %0d, statistics %0d", value, smooth, stats));
  endtask

  // ==========================================================================
  // Memory latency for the turn bound
  // ==========================================================================

  // Held reads and held writes count as latency for as long as they are held.
  // Random ready and valid gaps and reordering have no maximum and are not
  // counted.
  function int memory_latency();
    longint latency;
    longint response;
    latency = axi.random_latency ? axi.latency_max : axi.read_latency;
    foreach (mem.slow_ranges[i])
    if (mem.slow_ranges[i].latency > latency) latency = mem.slow_ranges[i].latency;
    foreach (axi.held_reads[i]) begin
      chf_read_burst burst;
      longint        ready;
      burst = axi.held_reads[i];
      ready = burst.ready_cycle > tb.cycle ? burst.ready_cycle : tb.cycle;
      if (ready - burst.accept_cycle > latency) latency = ready - burst.accept_cycle;
    end
    response = axi.b_latency_max > axi.b_latency ? axi.b_latency_max : axi.b_latency;
    if (response > latency) latency = response;
    if (write_hold_from >= 0 && tb.cycle - write_hold_from + response > latency)
      latency = tb.cycle - write_hold_from + response;
    return int'(latency);
  endfunction

  task track_latency();
    forever begin
      @(posedge tb.clk_i);
      if (!axi.writes_held()) write_hold_from = -1;
      else if (write_hold_from < 0) write_hold_from = tb.cycle;
      chf_turn_log::note_latency(memory_latency());
    end
  endtask

  // ==========================================================================
  // Registers
  // ==========================================================================

  // Without the unit, writes only update the testbench's copy of the staging bank
  task reg_write(bit [31:0] offset, bit [31:0] value, output bit [1:0] resp);
    if (model_only) resp = chf_pkg::AXI_OKAY;
    else axil.write(offset, value, resp);
    if (resp == chf_pkg::AXI_OKAY && is_staging_offset(offset)) staging[offset[10:2]] = value;
    if (offset == REG_ATLAS_BASE && resp == chf_pkg::AXI_OKAY) begin
      atlas_base = value;
      model.write_atlas_base(value);
    end
  endtask

  task reg_write_ok(bit [31:0] offset, bit [31:0] value);
    bit [1:0] resp;
    reg_write(offset, value, resp);
    if (resp != chf_pkg::AXI_OKAY)
      tb_error($sformatf("write of %08h to %03h answered %0d", value, offset, resp));
  endtask

  task reg_read(bit [31:0] offset, output bit [31:0] value, output bit [1:0] resp);
    int unsigned accepted;
    accepted = epochs.commits;
    axil.read(offset, value, resp);
    if (resp == chf_pkg::AXI_OKAY) note_take(offset, value, accepted);
  endtask

  task reg_read_value(bit [31:0] offset, output bit [31:0] value);
    bit [1:0] resp;
    reg_read(offset, value, resp);
    if (resp != chf_pkg::AXI_OKAY) tb_error($sformatf("read of %03h answered %0d", offset, resp));
  endtask

  task reg_expect(bit [31:0] offset, bit [31:0] expected, bit [31:0] mask, string what);
    bit [31:0] value;
    reg_read_value(offset, value);
    if ((value & mask) != (expected & mask))
      tb_error($sformatf(
               "%s: register %03h reads %08h, expected %08h under mask %08h",
               what,
               offset,
               value,
               expected,
               mask
               ));
  endtask

  // ==========================================================================
  // Epochs
  // ==========================================================================

  task commit(output bit accepted);
    bit [1:0] resp;
    if (model_only) resp = chf_pkg::AXI_OKAY;
    else axil.write(REG_COMMIT, 32'h1, resp);
    accepted = (resp == chf_pkg::AXI_OKAY);
    if (accepted) begin
      chf_epoch epoch;
      epoch = new();
      epoch.words = staging;
      epoch.taken = model_only || slot_free();
      void'(epochs.add(epoch, tb.cycle));
      cover_hit(COVER_EPOCHS, live_epochs());
      tb_debug($sformatf("commit of epoch %0d", epoch.seq));
    end
  endtask

  function int live_epochs();
    int live;
    live = 0;
    foreach (epochs.epochs[i]) if (!epochs.epochs[i].retired_seen) live++;
    return live;
  endfunction

  // ==========================================================================
  // Slot takes seen by software
  // ==========================================================================

  function int epoch_slots();
    return (config_word[24:22] == 0) ? chf_pkg::MAX_EPOCHS : int'(config_word[24:22]);
  endfunction

  function int takes();
    int count;
    count = 0;
    foreach (epochs.epochs[i]) if (epochs.epochs[i].taken) count++;
    return count;
  endfunction

  // A slot is surely free while fewer taken epochs than slots are not yet
  // read back as retired
  function bit slot_free();
    int live;
    live = 0;
    foreach (epochs.epochs[i]) if (epochs.epochs[i].taken && !epochs.epochs[i].retired_seen) live++;
    return live < epoch_slots();
  endfunction

  // COMMIT_PENDING read clear, or EPOCH_CURRENT read at an epoch's number,
  // shows that the COMMITs accepted before the read took their slots
  function void note_take(bit [31:0] offset, bit [31:0] value, int unsigned accepted);
    bit done;
    done = offset == REG_STATUS && !value[STATUS_COMMIT_PENDING];
    foreach (epochs.epochs[i]) begin
      chf_epoch epoch;
      epoch = epochs.epochs[i];
      if (epoch.number > accepted) continue;
      if (done || (offset == REG_EPOCH_CURRENT && epoch.seq == value[7:0]))
        for (int j = 0; j <= i; j++) epochs.epochs[j].taken = 1;
    end
  endfunction

  task wait_staging_free(int timeout = 20000);
    bit [31:0] value;
    int        polls;
    polls = 0;
    if (model_only) return;
    forever begin
      reg_read_value(REG_STATUS, value);
      if (!value[STATUS_STAGING_BUSY]) break;
      if (++polls * 8 > timeout) begin
        tb_error("STATUS.STAGING_BUSY never cleared");
        break;
      end
      wait_cycles(4);
    end
  endtask

  task commit_now();
    bit accepted;
    commit(accepted);
    if (!accepted) tb_error("COMMIT refused");
    wait_staging_free();
  endtask

  task set_params(bit [15:0] k, bit [15:0] epsilon, bit [15:0] limit, bit [15:0] scale,
                  bit [31:0] radius = 0, bit [31:0] factor = 0);
    reg_write_ok(REG_K, {16'd0, k});
    reg_write_ok(REG_EPSILON, {16'd0, epsilon});
    reg_write_ok(REG_STEP_LIMIT, {16'd0, limit});
    reg_write_ok(REG_STEP_SCALE, {16'd0, scale});
    reg_write_ok(REG_BLEND_RADIUS, radius);
    reg_write_ok(REG_BLEND_FACTOR, factor);
  endtask

  // Blend radius in world units, with the factor 1 / (4 r)
  task set_blend(real radius);
    bit [31:0] r;
    bit [31:0] q;
    r = (radius > 0.0) ? chf_scene_builder::fix16(radius) : 0;
    q = (radius > 0.0) ? chf_scene_builder::fix16(1.0 / (4.0 * radius)) : 0;
    reg_write_ok(REG_BLEND_RADIUS, r);
    reg_write_ok(REG_BLEND_FACTOR, q);
  endtask

  task write_instance(int index, bit [31:0] words[16]);
    for (int w = 0; w < 16; w++) reg_write_ok(REG_INSTANCE + 32'(64 * index + 4 * w), words[w]);
  endtask

  task load_instances(int first = 0);
    for (int n = first; n < scene.instances.size() && n < 16; n++)
      write_instance(n, scene.instances[n].words);
    reg_write_ok(REG_INST_COUNT, 32'(scene.instances.size() > 16 ? 16 : scene.instances.size()));
    reg_write_ok(REG_IND_BASE, scene.ind_base);
  endtask

  task set_invalidate(int slots[$], bit [31:0] line_base = 0, bit [15:0] lines = 0);
    for (int i = 0; i < 16; i++)
      reg_write_ok(REG_INVAL + 32'(4 * i),
                   (i < slots.size()) ? (32'h8000_0000 | 32'(slots[i])) : 32'd0);
    reg_write_ok(REG_IND_INVAL_BASE, line_base);
    reg_write_ok(REG_IND_INVAL_LINES, {16'd0, lines});
  endtask

  // ==========================================================================
  // Ring and jobs
  // ==========================================================================

  task configure_ring(bit [31:0] base, int log2_size);
    ring.base      = base;
    ring.log2_size = log2_size;
    ring.tail      = 0;
    reg_write_ok(REG_RING_BASE, base);
    reg_write_ok(REG_RING_SIZE, 32'(log2_size));
  endtask

  task set_atlas(bit [31:0] base);
    scene.atlas_base = base;
    reg_write_ok(REG_ATLAS_BASE, base);
  endtask

  task standard_setup(int ring_log2 = 4);
    read_config();
    configure_ring(32'h0001_0000, ring_log2);
    set_atlas(scene.atlas_base);
    reg_write_ok(REG_IRQ_ENABLE, 32'h7);
  endtask

  function chf_job new_job(int count, bit [7:0] seq);
    chf_job job;
    job             = new();
    job.number      = job_count++;
    job.count       = 32'(count);
    job.seq         = seq;
    job.tag         = 16'(rng.next32());
    job.ray_base    = scene.alloc(32 * (count + 1), 32);
    job.list_base   = scene.alloc(32 * (count + 1), 32);
    job.result_base = scene.alloc(8 * (count + 1), 8);
    mem.fill_zero(job.result_base & ~32'h1F, 8 * count + 64);
    return job;
  endfunction

  // Policy from what software knows at posting time
  function int epoch_policy(bit [7:0] seq);
    chf_epoch epoch;
    bit [7:0] ahead;
    // A number 1 to 127 ahead is a future epoch, also when an older epoch
    // of the same number exists from before the sequence wrapped
    ahead = seq - epochs.current_seq();
    if (ahead >= 1 && ahead <= 127) return POLICY_BIND;
    epoch = epochs.find(seq);
    if (epoch == null) return POLICY_RETIRED;
    if (epoch.retired_seen) return POLICY_RETIRED;
    if (epoch.number == epochs.commits) return POLICY_BIND;
    return POLICY_EITHER;
  endfunction

  task wait_ring_space();
    int polls;
    polls = 0;
    while (sb.open_count() >= ring.entries() - 1) begin
      poll_head();
      if (sb.open_count() < ring.entries() - 1) break;
      wait_cycles(32);
      if (++polls > 100000) begin
        tb_error("ring stayed full");
        break;
      end
    end
  endtask

  // A job W that waits for a future epoch stalls once every slot is live and
  // the slots less one have been taken since the first job behind W was
  // posted (interface specification, section 3.3.1). With a COMMIT held at
  // that posting, its take can fall on either side, so both counts are tried.
  function void note_behind(chf_job job);
    foreach (sb.open_jobs[j]) begin
      chf_job waiter;
      int     low;
      bit     stall_low;
      bit     stall_high;
      waiter = sb.open_jobs[j];
      if (waiter == job || waiter.desc_error || waiter.takes_behind >= 0) continue;
      if (waiter.future_number <= takes()) continue;
      low                 = takes();
      waiter.takes_behind = low;
      waiter.takes_unsure = int'(epochs.commits) > low;
      stall_low           = stalls(waiter.future_number, low);
      stall_high          = waiter.takes_unsure ? stalls(waiter.future_number, low + 1) : stall_low;
      if (stall_low && stall_high) waiter.policy = POLICY_STALLED;
      else if (stall_low || stall_high) waiter.policy = POLICY_STALL_EITHER;
      tb_debug(
          $sformatf(
          "%s: %0d takes at the first job behind it, policy %0d", waiter.name(), low, waiter.policy
          ));
    end
  endfunction

  // Slots held from a count of takes: the epochs superseded since, and the current one
  function bit stalls(int number, int taken);
    int needed;
    needed = (taken > 0) ? taken + epoch_slots() - 1 : epoch_slots();
    return number > needed;
  endfunction

  // Only advance_tail moves RING_TAIL
  task post(chf_job job, int policy = -1);
    wait_ring_space();
    job.ring_index = ring.tail;
    job.policy     = (policy >= 0) ? policy : epoch_policy(job.seq);
    if (8'(job.seq - epochs.current_seq()) inside {[8'd1 : 8'd127]})
      job.future_number = epochs.commits + int'(8'(job.seq - epochs.current_seq()));
    job.desc_error = mem.read_fails(ring.entry_address(job.ring_index), 32);
    note_behind(job);
    job.post_cycle = tb.cycle;
    ring.write_descriptor(job, rng);
    ring.tail = (ring.tail + 1) % ring.entries();
    sb.add_job(job);
  endtask

  task advance_tail();
    reg_write_ok(REG_RING_TAIL, 32'(ring.tail));
  endtask

  task submit(chf_job job, int policy = -1);
    post(job, policy);
    advance_tail();
  endtask

  task enable(bit on);
    reg_write_ok(REG_CONTROL, {31'd0, on});
  endtask

  task poll_head();
    bit [31:0] value;
    bit [ 1:0] resp;
    reg_read(REG_RING_HEAD, value, resp);
    if (resp != chf_pkg::AXI_OKAY) begin
      tb_error("RING_HEAD read failed");
      return;
    end
    last_head = value[15:0];
    sb.head_observed(value[15:0], axil.last_cycle);
  endtask

  task poll_retired_register();
    bit [31:0] value;
    reg_read_value(REG_EPOCH_RETIRED, value);
    if (value[8] && (!retired_valid || value[7:0] != last_retired)) begin
      retired_valid = 1;
      last_retired  = value[7:0];
      retired_order.push_back(value[7:0]);
      sb.retired_observed(value[7:0], axil.last_cycle);
      cover_hit(COVER_EPOCHS, live_epochs());
    end
  endtask

  task wait_done(longint timeout = 0);
    longint start;
    start = tb.cycle;
    forever begin
      poll_head();
      if (poll_retired) poll_retired_register();
      if (sb.open_count() == 0) break;
      if (timeout > 0 && tb.cycle - start > timeout) begin
        tb_error($sformatf("%0d jobs still open after %0d cycles", sb.open_count(), timeout));
        break;
      end
      wait_cycles(4);
    end
  endtask

  task abort(int ring_index, int mode, int timing);
    chf_job job;
    job = sb.job_at_ring(ring_index);
    if (job != null && mode > job.abort_mode) job.abort_mode = mode;
    cover_hit(COVER_ABORT, timing);
    reg_write_ok(REG_ABORT, 32'(ring_index));
  endtask

  task read_stats(output bit [31:0] values[14]);
    for (int i = 0; i < 14; i++) reg_read_value(REG_STAT + 32'(4 * i), values[i]);
  endtask

  // ==========================================================================
  // Ray generation
  // ==========================================================================

  function void gen_scene_ray(chf_job job, int index, int max_count, int pad_count = -1);
    real origin[3];
    real target[3];
    real direction[3];
    real length;
    real tmin;
    int found[$];
    int count;
    int pick;
    chf_placement inst;

    // From a random point toward a random instance, past it
    pick = rng.range(0, scene.instances.size() - 1);
    inst = scene.instances[pick];
    for (int a = 0; a < 3; a++) begin
      origin[a] = inst.center[a] + rng.uniform(-14.0, 14.0);
      target[a] = inst.center[a] + rng.uniform(-1.2, 1.2) * inst.half_world[a];
      direction[a] = target[a] - origin[a];
    end
    length = chf_shape::length3(direction[0], direction[1], direction[2]);
    if (length < 0.5) begin
      direction = '{0.6, 0.64, 0.48};
      length    = 1.0;
    end
    for (int a = 0; a < 3; a++) direction[a] = direction[a] / length;
    length = length + rng.uniform(0.0, 12.0);
    tmin   = rng.chance(20) ? 0.0 : rng.uniform(0.0, 0.3);
    scene.write_ray(job.ray_address(index), origin, direction, tmin, length, 32'(index));

    // Candidates along the segment, padded with unrelated instances
    scene.near_instances(origin, direction, length, 1.0, found);
    while (found.size() > max_count) found.pop_back();
    count = found.size();
    if (pad_count >= 0) begin
      while (found.size() < pad_count && found.size() < 8)
      found.push_back(rng.range(0, scene.instances.size() - 1));
      count = found.size();
    end
    scene.write_list(job.list_address(index), count, found);
  endfunction

  function void gen_scene_rays(chf_job job, int max_count = 8, int pad_count = -1);
    for (int i = 0; i < int'(job.count); i++) gen_scene_ray(job, i, max_count, pad_count);
  endfunction

  // A few assets placed at random on a coarse lattice
  function void build_random_scene(int instance_count, int log2 = 2, bit rotate = 1);
    chf_asset assets[$];
    assets.push_back(scene.bake_one(SHAPE_SPHERE, 0.4 * (1 << log2), 0.0, 0.0, log2, log2, log2));
    assets.push_back(
        scene.bake_one(
        SHAPE_BOX, 0.3 * (1 << log2), 0.2 * (1 << log2), 0.35 * (1 << log2), log2, log2, log2));
    // The torus leaves its outer bricks out, so that absent entries are sampled
    assets.push_back(
        scene.bake_one(
        SHAPE_TORUS, 0.3 * (1 << log2), 0.12 * (1 << log2), 0.0, log2, log2, log2, 16.0, 8));
    for (int n = 0; n < instance_count; n++) begin
      real x;
      real y;
      real z;
      x = 8.0 + 9.0 * (n % 4) + rng.uniform(-1.0, 1.0);
      y = 8.0 + 9.0 * ((n / 4) % 2) + rng.uniform(-1.0, 1.0);
      z = 8.0 + 9.0 * (n / 8) + rng.uniform(-1.0, 1.0);
      void'(scene.place(
          assets[rng.range(
              0, 2
          )],
          x,
          y,
          z,
          rng.uniform(
              0.4, 0.7
          ),
          rotate ? rng.uniform(
              -0.6, 0.6
          ) : 0.0,
          rng.uniform(
              0.3, 0.95)
      ));
    end
  endfunction

  // ==========================================================================
  // End of test
  // ==========================================================================

  task check_errors();
    bit [          31:0] value;
    bit [          31:0] irq_status;
    bit [ERROR_BITS-1:0] seen;
    bit [ERROR_BITS-1:0] required;
    reg_read_value(REG_ERROR_STATUS, value);
    seen     = value[ERROR_BITS-1:0];
    required = sb.required_errors;
    if ((seen & required) != required)
      tb_error($sformatf("ERROR_STATUS %03h lacks bits %03h", seen, required & ~seen));
    if ((seen & ~(required | allowed_errors)) != 0)
      tb_error(
          $sformatf(
          "ERROR_STATUS %03h has unexpected bits %03h", seen, seen & ~(required | allowed_errors)));
    if ((value >> ERROR_BITS) != 0)
      tb_error($sformatf("ERROR_STATUS %08h sets reserved bits", value));
    for (int b = 0; b < ERROR_BITS; b++) if (value[b]) cover_hit(COVER_ERROR, b);
    reg_read_value(REG_IRQ_STATUS, irq_status);
    if (!irq_error_cleared && irq_status[IRQ_ERROR] != (seen != 0))
      tb_error($sformatf(
               "IRQ_STATUS.ERROR is %0d with ERROR_STATUS %03h", irq_status[IRQ_ERROR], seen));
  endtask

  task finish();
    bit [31:0] value;
    if (model_only) return;
    if (!chf_turn_log::sized) begin
      reg_read_value(REG_CONFIG, value);
      chf_turn_log::size(value);
    end
    poll_head();
    sb.final_check();
    check_errors();
    sb.summary();
  endtask
endclass
