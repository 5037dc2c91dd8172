// ============================================================================
// chf_axi_slave.svh : AXI4 slave memory on the unit's master port
// ============================================================================

class chf_axi_observer;
  virtual function void read_accepted(bit [31:0] address, int beats, bit [4:0] id, longint cycle);
  endfunction
  virtual function void write_done(chf_write_rec rec);
  endfunction
endclass

class chf_read_burst;
  bit          [  4:0] id;
  bit          [ 31:0] address;
  int                  beats;
  int                  next_beat;
  int unsigned         order;
  longint              ready_cycle;
  longint              accept_cycle;
  longint              done_cycle;
  bit                  held;
  bit          [255:0] data         [];
  bit          [  1:0] resp         [];

  // Data is taken at AR so that a rewrite after the request stays invisible
  function bit [255:0] capture_data(int beat, chf_mem_model mem, bit at_ar);
    return at_ar ? data[beat] : mem.read_beat(address + 32'(32 * beat));
  endfunction
endclass

class chf_axi_slave;
  virtual chf_axi_if        vif;
  virtual chf_tb_if         tb;
  chf_mem_model             mem;
  chf_axi_observer          observer;
  chf_rng                   rng;

  // ==========================================================================
  // Knobs
  // ==========================================================================

  int                       read_latency               = 200;
  bit                       random_latency             = 0;
  int                       latency_min                = 20;
  int                       latency_max                = 400;
  bit                       reorder                    = 0;
  bit                       interleave                 = 0;
  bit                       capture_at_ar              = 1;
  int                       ar_ready_pct               = 100;
  int                       r_valid_pct                = 100;
  int                       aw_ready_pct               = 100;
  int                       w_ready_pct                = 100;
  int                       b_valid_pct                = 100;
  int                       b_latency                  = 2;
  int                       b_latency_max              = 0;
  bit                       hold_writes                = 0;
  longint                   hold_until                 = 0;
  // AW and W stay low for hold_length cycles out of every hold_period, and a
  // period of 0 turns the hold off
  int                       hold_period                = 0;
  int                       hold_length                = 1000;

  // ==========================================================================
  // State
  // ==========================================================================

  chf_read_burst            reads                 [$];
  chf_read_burst            r_current;
  bit                       r_presenting;
  int unsigned              read_order;
  chf_write_rec             aw_queue              [$];
  chf_write_rec             w_queue               [$];
  chf_write_rec             b_queue               [$];
  longint                   b_ready_at            [$];
  bit                       b_presenting;
  bit                       aw_waiting;
  longint                   aw_wait_start;
  bit                       w_waiting;
  longint                   w_wait_start;
  int unsigned              write_count;
  // Reads taken by a hold, oldest first, and the read log of the protocol tests
  chf_read_burst            held_reads            [$];
  chf_read_burst            read_log              [$];
  bit                       log_reads;

  // Observations
  bit                [31:0] watch_low;
  bit                [31:0] watch_high;
  longint                   watch_hits;
  longint                   watch_first;
  int                       watch_outstanding;
  int                       watch_max_outstanding;
  int                       max_reads_outstanding;
  longint                   reads_accepted;
  longint                   beats_returned;
  longint                   writes_done;
  longint                   write_hold_cycles;

  function new(virtual chf_axi_if vif, virtual chf_tb_if tb, chf_mem_model mem, bit [63:0] seed);
    this.vif  = vif;
    this.tb   = tb;
    this.mem  = mem;
    rng       = new(seed);
    observer  = null;
    log_reads = 0;
    watch(0, 0);
    clear_observations();
    reset_state();
  endfunction

  function void reset_state();
    reads.delete();
    aw_queue.delete();
    w_queue.delete();
    b_queue.delete();
    b_ready_at.delete();
    held_reads.delete();
    r_current         = null;
    r_presenting      = 0;
    watch_outstanding = 0;
    b_presenting      = 0;
    aw_waiting        = 0;
    w_waiting         = 0;
    aw_wait_start     = 0;
    w_wait_start      = 0;
    read_order        = 0;
  endfunction

  function void clear_observations();
    max_reads_outstanding = 0;
    watch_hits            = 0;
    watch_first           = -1;
    watch_outstanding     = 0;
    watch_max_outstanding = 0;
    reads_accepted        = 0;
    beats_returned        = 0;
    writes_done           = 0;
    write_hold_cycles     = 0;
  endfunction

  function void watch(bit [31:0] low, bit [31:0] high);
    watch_low             = low;
    watch_high            = high;
    watch_hits            = 0;
    watch_first           = -1;
    watch_outstanding     = 0;
    watch_max_outstanding = 0;
  endfunction

  function bit watched(bit [31:0] address);
    return address >= watch_low && address < watch_high;
  endfunction

  function void set_ideal();
    read_latency   = 200;
    random_latency = 0;
    reorder        = 0;
    interleave     = 0;
    ar_ready_pct   = 100;
    r_valid_pct    = 100;
    aw_ready_pct   = 100;
    w_ready_pct    = 100;
    b_valid_pct    = 100;
    b_latency      = 2;
    b_latency_max  = 0;
    hold_writes    = 0;
    hold_until     = 0;
    hold_period    = 0;
  endfunction

  function void hold_writes_for(int cycles);
    hold_until = tb.cycle + longint'(cycles);
  endfunction

  function bit writes_held();
    if (hold_writes || tb.cycle < hold_until) return 1;
    if (hold_period > 0 && (tb.cycle % longint'(hold_period)) < longint'(hold_length)) return 1;
    return 0;
  endfunction

  function int outstanding_reads();
    return reads.size();
  endfunction

  // ==========================================================================
  // Held reads
  // ==========================================================================

  function bit in_range(chf_read_burst burst, bit [31:0] low, bit [31:0] high);
    return burst.address >= low && burst.address < high;
  endfunction

  function int held_count(bit [31:0] low = 0, bit [31:0] high = '1);
    int count;
    count = 0;
    foreach (held_reads[i]) if (in_range(held_reads[i], low, high)) count++;
    return count;
  endfunction

  // Oldest held burst in the range, or null
  function chf_read_burst release_read(bit [31:0] low = 0, bit [31:0] high = '1);
    foreach (held_reads[i]) begin
      if (in_range(held_reads[i], low, high)) begin
        chf_read_burst burst;
        burst      = held_reads[i];
        burst.held = 0;
        held_reads.delete(i);
        return burst;
      end
    end
    return null;
  endfunction

  function int release_reads(bit [31:0] low = 0, bit [31:0] high = '1);
    int count;
    count = 0;
    while (release_read(low, high) != null) count++;
    return count;
  endfunction

  function bit idle();
    return reads.size() == 0 && aw_queue.size() == 0 && w_queue.size() == 0 && b_queue.size() == 0;
  endfunction

  // ==========================================================================
  // Drive and sample
  // ==========================================================================

  task run();
    drive_idle();
    forever begin
      @(negedge vif.clk_i);
      if (!vif.rst_ni) begin
        reset_state();
        drive_idle();
        continue;
      end
      drive();
      #1;
      sample ();
    end
  endtask

  function void drive_idle();
    vif.resp = '0;
  endfunction

  function void drive();
    bit held;

    // Address and data ready
    held = writes_held();
    if (held) write_hold_cycles++;
    vif.resp.ar_ready = rng.chance(ar_ready_pct);
    vif.resp.aw_ready = !held && rng.chance(aw_ready_pct);
    vif.resp.w_ready  = !held && rng.chance(w_ready_pct);

    // Read data
    if (!r_presenting) begin
      chf_read_burst burst;
      burst = pick_burst();
      if (burst != null && rng.chance(r_valid_pct)) begin
        r_current    = burst;
        r_presenting = 1;
      end
    end
    if (r_presenting) begin
      vif.resp.r_valid = 1'b1;
      vif.resp.r.id    = r_current.id;
      vif.resp.r.data  = r_current.capture_data(r_current.next_beat, mem, capture_at_ar);
      vif.resp.r.resp  = r_current.resp[r_current.next_beat];
      vif.resp.r.last  = (r_current.next_beat == r_current.beats - 1);
    end else begin
      vif.resp.r_valid = 1'b0;
      vif.resp.r       = '0;
    end

    // Write response
    if (!b_presenting && b_queue.size() > 0 && tb.cycle >= b_ready_at[0] && rng.chance(b_valid_pct))
      b_presenting = 1;
    if (b_presenting) begin
      vif.resp.b_valid = 1'b1;
      vif.resp.b.id    = b_queue[0].aw_id;
      vif.resp.b.resp  = b_queue[0].resp;
    end else begin
      vif.resp.b_valid = 1'b0;
      vif.resp.b       = '0;
    end
  endfunction

  // A burst already started goes on unless beats may interleave
  function chf_read_burst pick_burst();
    chf_read_burst ready  [$];
    chf_read_burst oldest;
    if (!interleave) begin
      foreach (reads[i]) if (reads[i].next_beat > 0) return reads[i];
    end
    oldest = null;
    foreach (reads[i]) begin
      if (!reads[i].held && reads[i].ready_cycle <= tb.cycle) begin
        ready.push_back(reads[i]);
        if (oldest == null || reads[i].order < oldest.order) oldest = reads[i];
      end
    end
    if (ready.size() == 0) return null;
    if (reorder) return ready[rng.range(0, ready.size()-1)];
    return oldest;
  endfunction

  function void sample ();
    chf_pkg::axi_req_t  req;
    chf_pkg::axi_resp_t resp;
    longint             cycle;
    req   = vif.req;
    resp  = vif.resp;
    cycle = tb.cycle;

    // Read address
    if (req.ar_valid && resp.ar_ready) accept_read(req.ar, cycle);

    // Read data
    if (resp.r_valid && req.r_ready) begin
      beats_returned++;
      r_current.next_beat++;
      r_presenting = 0;
      if (r_current.next_beat == r_current.beats) begin
        r_current.done_cycle = cycle;
        if (watched(r_current.address)) watch_outstanding--;
        foreach (reads[i]) begin
          if (reads[i] == r_current) begin
            reads.delete(i);
            break;
          end
        end
      end
      r_current = null;
    end

    // Write address
    if (req.aw_valid && resp.aw_ready) begin
      chf_write_rec rec;
      rec          = new();
      rec.aw_addr  = req.aw.addr;
      rec.aw_id    = req.aw.id;
      rec.aw_len   = req.aw.len;
      rec.aw_size  = req.aw.size;
      rec.aw_burst = req.aw.burst;
      rec.aw_first = aw_waiting ? aw_wait_start : cycle;
      rec.aw_cycle = cycle;
      aw_queue.push_back(rec);
      aw_waiting = 0;
    end else if (req.aw_valid && !aw_waiting) begin
      aw_waiting    = 1;
      aw_wait_start = cycle;
    end

    // Write data
    if (req.w_valid && resp.w_ready) begin
      chf_write_rec rec;
      rec         = new();
      rec.data    = req.w.data;
      rec.strb    = req.w.strb;
      rec.last    = req.w.last;
      rec.w_first = w_waiting ? w_wait_start : cycle;
      rec.w_cycle = cycle;
      w_queue.push_back(rec);
      w_waiting = 0;
    end else if (req.w_valid && !w_waiting) begin
      w_waiting    = 1;
      w_wait_start = cycle;
    end

    // Pair address and data, single beats only
    while (aw_queue.size() > 0 && w_queue.size() > 0) begin
      chf_write_rec rec;
      chf_write_rec data;
      rec         = aw_queue.pop_front();
      data        = w_queue.pop_front();
      rec.data    = data.data;
      rec.strb    = data.strb;
      rec.last    = data.last;
      rec.w_first = data.w_first;
      rec.w_cycle = data.w_cycle;
      rec.number  = write_count++;
      rec.resp    = mem.write_resp(rec.aw_addr, rec.strb);
      if (rec.resp == chf_pkg::AXI_OKAY)
        mem.write_beat({rec.aw_addr[31:5], 5'd0}, rec.data, rec.strb);
      if (mem.keep_log) mem.writes.push_back(rec);
      b_queue.push_back(rec);
      b_ready_at.push_back(cycle + longint'(b_delay()));
    end

    // Write response
    if (resp.b_valid && req.b_ready) begin
      chf_write_rec rec;
      rec = b_queue.pop_front();
      void'(b_ready_at.pop_front());
      rec.b_cycle  = cycle;
      b_presenting = 0;
      writes_done++;
      if (observer != null) observer.write_done(rec);
    end
  endfunction

  function int b_delay();
    return (b_latency_max > b_latency) ? rng.range(b_latency, b_latency_max) : b_latency;
  endfunction

  function void accept_read(chf_pkg::axi_ax_t ar, longint cycle);
    chf_read_burst burst;
    int            latency;
    int            slow;
    burst              = new();
    burst.id           = ar.id;
    burst.address      = {ar.addr[31:5], 5'd0};
    burst.beats        = int'(ar.len) + 1;
    burst.data         = new[burst.beats];
    burst.resp         = new[burst.beats];
    burst.order        = read_order++;
    burst.accept_cycle = cycle;
    burst.done_cycle   = -1;
    burst.held         = mem.read_held(burst.address, 32 * burst.beats);
    latency            = random_latency ? rng.range(latency_min, latency_max) : read_latency;
    slow               = mem.slow_latency(burst.address, 32 * burst.beats);
    if (slow >= 0) latency = slow;
    burst.ready_cycle = cycle + longint'(latency);
    for (int i = 0; i < burst.beats; i++) begin
      bit [31:0] address;
      address       = burst.address + 32'(32 * i);
      burst.data[i] = mem.read_beat(address);
      burst.resp[i] = mem.read_resp(address, 32);
    end
    mem.check_forbidden(burst.address, 32 * burst.beats, cycle);
    reads.push_back(burst);
    if (burst.held) held_reads.push_back(burst);
    if (log_reads) read_log.push_back(burst);
    reads_accepted++;
    if (watched(burst.address)) begin
      watch_hits++;
      watch_outstanding++;
      if (watch_first < 0) watch_first = cycle;
      if (watch_outstanding > watch_max_outstanding) watch_max_outstanding = watch_outstanding;
    end
    if (reads.size() > max_reads_outstanding) max_reads_outstanding = reads.size();
    if (observer != null) observer.read_accepted(burst.address, burst.beats, burst.id, cycle);
  endfunction
endclass
