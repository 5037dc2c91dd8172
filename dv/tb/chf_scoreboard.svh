// ============================================================================
// chf_scoreboard.svh : jobs, ring, epoch log and result checking
// ============================================================================

localparam int POLICY_BIND = 0;
localparam int POLICY_RETIRED = 1;
localparam int POLICY_EITHER = 2;
localparam int POLICY_STALLED = 3;
localparam int POLICY_STALL_EITHER = 4;

localparam int ABORT_NONE = 0;
localparam int ABORT_MAYBE = 1;
localparam int ABORT_MUST = 2;

// ============================================================================
// Cover samples, drained by the harness covergroups
// ============================================================================

localparam int COVER_RAY = 0;
localparam int COVER_STEP = 1;
localparam int COVER_JOB = 2;
localparam int COVER_EPOCHS = 3;
localparam int COVER_ABORT = 4;
localparam int COVER_ERROR = 5;
localparam int COVER_BACKPRESS = 6;
localparam int COVER_NUMERIC = 7;

localparam int ABORT_AT_UNFETCHED = 0;
localparam int ABORT_AT_RUNNING = 1;
localparam int ABORT_AT_DRAINING = 2;
localparam int ABORT_AT_COMPLETED = 3;

localparam int NUMERIC_GRAZING = 0;
localparam int NUMERIC_WIDE = 1;
localparam int NUMERIC_INSIDE = 2;
localparam int NUMERIC_BLEND = 3;
localparam int NUMERIC_OUTSIDE = 4;
localparam int NUMERIC_ABSENT = 5;

localparam int BP_NONE = 0;
localparam int BP_READY = 1;
localparam int BP_R_GAPS = 2;
localparam int BP_HOLD = 3;
localparam int BP_B_DELAY = 4;
localparam int BP_REORDER = 5;
localparam int BP_INTERLEAVE = 6;
localparam int BP_LATENCY = 7;

typedef struct {
  int kind;
  int a;
  int b;
} cover_sample_t;

cover_sample_t cover_queue[$];

function automatic void cover_hit(int kind, int a, int b = 0);
  cover_sample_t sample;
  sample.kind = kind;
  sample.a    = a;
  sample.b    = b;
  cover_queue.push_back(sample);
endfunction

// ============================================================================
// Jobs and ring
// ============================================================================

class chf_job;
  int unsigned          number;
  int                   ring_index;
  bit            [31:0] ray_base;
  bit            [31:0] list_base;
  bit            [31:0] result_base;
  bit            [31:0] count;
  bit            [ 7:0] seq;
  bit            [15:0] tag;
  int                   policy;
  int                   abort_mode;
  bit                   desc_error;
  longint               post_cycle;
  chf_epoch             epoch;
  int                   future_number;
  // Epochs taken when the first job behind this one was posted, -1 for none
  int                   takes_behind;
  bit                   takes_unsure;

  bit            [63:0] results[int];
  longint               result_w[int];
  chf_ray_result        predicted[int];
  int                   aborted_results;
  bit                   write_error;
  longint               last_result_b;

  bit                   status_seen;
  bit            [31:0] status_word;
  longint               status_first;
  longint               status_b;
  bit            [ 1:0] status_resp;
  bit                   completed;
  longint               completed_cycle;

  function new();
    policy          = POLICY_BIND;
    abort_mode      = ABORT_NONE;
    desc_error      = 0;
    aborted_results = 0;
    write_error     = 0;
    last_result_b   = -1;
    status_seen     = 0;
    completed       = 0;
    epoch           = null;
    future_number   = 0;
    takes_behind    = -1;
    takes_unsure    = 0;
    tag             = 0;
  endfunction

  function bit [31:0] ray_address(int index);
    return {ray_base[31:5], 5'd0} + 32'(32 * index);
  endfunction

  function bit [31:0] list_address(int index);
    return {list_base[31:5], 5'd0} + 32'(32 * index);
  endfunction

  function bit [31:0] result_address(int index);
    return {result_base[31:3], 3'd0} + 32'(8 * index);
  endfunction

  function bit admits_none();
    return desc_error || policy inside {POLICY_RETIRED, POLICY_STALLED};
  endfunction

  function string name();
    return $sformatf("job %0d (ring %0d, epoch %0d)", number, ring_index, seq);
  endfunction
endclass

class chf_job_ring;
  chf_mem_model        mem;
  bit           [31:0] base;
  int                  log2_size;
  int                  tail;

  function new(chf_mem_model mem);
    this.mem  = mem;
    base      = 32'h0001_0000;
    log2_size = 4;
    tail      = 0;
  endfunction

  function int entries();
    return 1 << log2_size;
  endfunction

  function bit [31:0] entry_address(int index);
    return {base[31:5], 5'd0} + 32'(32 * index);
  endfunction

  // Reserved words carry noise and the status word starts at zero
  function void write_descriptor(chf_job job, chf_rng rng);
    bit [255:0] beat;
    beat          = '0;
    beat[31:0]    = job.ray_base;
    beat[63:32]   = job.list_base;
    beat[95:64]   = job.result_base;
    beat[127:96]  = job.count;
    beat[135:128] = job.seq;
    beat[143:136] = 8'(rng.next32());
    beat[159:144] = job.tag;
    beat[191:160] = rng.next32();
    beat[223:192] = rng.next32();
    beat[255:224] = 32'd0;
    mem.write_beat(entry_address(job.ring_index), beat);
  endfunction
endclass

class chf_epoch_log;
  chf_epoch    epochs         [$];
  int unsigned commits;
  int unsigned retired_number;

  function void clear();
    epochs.delete();
    commits        = 0;
    retired_number = 0;
  endfunction

  function bit [7:0] current_seq();
    return 8'(commits);
  endfunction

  function chf_epoch find(bit [7:0] seq);
    for (int i = epochs.size() - 1; i >= 0; i--) if (epochs[i].seq == seq) return epochs[i];
    return null;
  endfunction

  function chf_epoch add(chf_epoch epoch, longint cycle);
    commits++;
    epoch.number       = commits;
    epoch.seq          = 8'(commits);
    epoch.commit_cycle = cycle;
    epochs.push_back(epoch);
    return epoch;
  endfunction
endclass

// ============================================================================
// Priority turn log
// ============================================================================

class chf_turn_log;
  localparam int SLOTS = chf_pkg::MAX_SLOTS;

  // The cache can see a step end up to four cycles after its write-back, so a
  // turn that lands in those cycles still belongs to the step that ended
  localparam int STEP_END_LAG = 4;

  // Bounds of the build and the memory
  static bit     sized;
  static int     slots;
  static int     loop_latency;
  static int     latency;
  static longint turn_bound;
  static longint wait_bound;

  // Turns
  static longint turns;
  static longint faults;
  static bit     held;
  static bit     landing;
  static bit     over_reported;
  static longint overs;
  static int     holder;
  static longint started;
  static longint longest_turn;
  static int     longest_turn_slot;
  static longint longest_turn_end;
  static longint took_at           [SLOTS];
  static longint step_end          [SLOTS];

  // Ray steps
  static longint step_from         [SLOTS];
  static bit     step_open         [SLOTS];
  static longint longest_step;
  static int     longest_step_slot;

  static function void clear();
    sized             = 0;
    slots             = 0;
    loop_latency      = 0;
    latency           = 0;
    turn_bound        = 0;
    wait_bound        = 0;
    turns             = 0;
    faults            = 0;
    held              = 0;
    landing           = 0;
    over_reported     = 0;
    overs             = 0;
    holder            = -1;
    longest_turn      = 0;
    longest_turn_slot = -1;
    longest_turn_end  = 0;
    longest_step      = 0;
    longest_step_slot = -1;
    foreach (step_open[i]) step_open[i] = 0;
    foreach (took_at[i]) took_at[i] = -1;
  endfunction

  static function void fault(string message);
    faults++;
    if (faults <= 10) tb_error($sformatf("turn probe: %s", message));
  endfunction

  static function string figures();
    return $sformatf(
        "T = %0d for S = %0d, step loop %0d, memory latency %0d",
        turn_bound,
        slots,
        loop_latency,
        latency
    );
  endfunction

  // ==========================================================================
  // Bounds
  // ==========================================================================

  static function void bound();
    chf_turn_bound_pkg::turn_terms_t terms;
    if (!sized) return;
    terms      = chf_turn_bound_pkg::turn_terms(slots, loop_latency, latency);
    turn_bound = terms.turn;
    wait_bound = terms.wait_cycles;
  endfunction

  // Slots are the CONFIG rays field plus its epoch slots field
  static function void size(bit [31:0] config_word);
    sized        = 1;
    slots        = int'(config_word[8:0]) + int'(config_word[24:22]);
    loop_latency = chf_turn_bound_pkg::step_loop(config_word[CONFIG_SMOOTH]);
    bound();
  endfunction

  // The largest latency the memory has been set to give so far
  static function void note_latency(int cycles);
    if (cycles <= latency) return;
    latency = cycles;
    bound();
  endfunction

  // ==========================================================================
  // Per cycle
  // ==========================================================================

  // Called once a cycle by the probe, before the units update
  static function void clock(bit reset, bit turn_start, bit turn_end, int turn_slot,
                             bit admit_valid, int admit_slot, bit writeback_valid,
                             int writeback_slot, bit writeback_step, bit writeback_ready,
                             bit writeback_done);
    if (reset) begin
      held    = 0;
      landing = 0;
      foreach (step_open[i]) step_open[i] = 0;
      foreach (took_at[i]) took_at[i] = -1;
      return;
    end

    // Step ends seen at the write-back port, and admissions
    if (admit_valid) step_end[admit_slot] = now_cycle;
    if (writeback_valid && (writeback_ready || writeback_done))
      step_end[writeback_slot] = now_cycle;

    // Turns
    if (turn_end) begin
      if (!held) fault("a turn ends while no slot holds one");
      else end_turn();
    end else if (held && landing) begin
      // The holder's slot shows from the cycle after the landing
      holder  = turn_slot;
      landing = 0;
      take(turn_slot);
    end else if (held && turn_slot != holder) begin
      fault($sformatf("turn slot moves from %0d to %0d within a turn", holder, turn_slot));
      holder = turn_slot;
    end
    if (turn_start) begin
      if (held)
        fault($sformatf("a turn lands for slot %0d while slot %0d holds one", turn_slot, holder));
      turns++;
      held          = 1;
      landing       = 1;
      over_reported = 0;
      holder        = turn_slot;
      started       = now_cycle;
    end

    // A turn held past T fails when it crosses the bound
    if (held && sized && !over_reported && now_cycle - started > turn_bound) begin
      over_reported = 1;
      overs++;
      fault($sformatf(
            "slot %0d has held the turn since cycle %0d, %0d cycles, above %s",
            holder,
            started,
            now_cycle - started,
            figures()
            ));
    end

    // Steps, from admission or the previous step to the next step or the result
    if (admit_valid) begin
      step_open[admit_slot] = 1;
      step_from[admit_slot] = now_cycle;
    end
    if (writeback_valid && (writeback_step || writeback_done) && step_open[writeback_slot]) begin
      if (now_cycle - step_from[writeback_slot] > longest_step) begin
        longest_step      = now_cycle - step_from[writeback_slot];
        longest_step_slot = writeback_slot;
      end
      step_from[writeback_slot] = now_cycle;
      if (writeback_done) step_open[writeback_slot] = 0;
    end
  endfunction

  static function void end_turn();
    if (now_cycle - started > longest_turn) begin
      longest_turn      = now_cycle - started;
      longest_turn_slot = holder;
      longest_turn_end  = now_cycle;
    end
    held    = 0;
    landing = 0;
  endfunction

  // The holder stays starved until its step ends, and the turn ends with that
  // step, so a second turn with no step end between is a second turn for one
  // starvation.
  static function void take(int slot);
    if (took_at[slot] >= 0 && step_end[slot] < took_at[slot] - STEP_END_LAG)
      fault($sformatf(
            "slot %0d takes a second turn in one step, its last landed at cycle %0d and its last READY or DONE write-back or admission was at cycle %0d",
            slot,
            took_at[slot],
            step_end[slot]
            ));
    took_at[slot] = started;
  endfunction

  // ==========================================================================
  // Figures so far
  // ==========================================================================

  // A turn still held counts up to now
  static function longint turn_so_far();
    return held && now_cycle - started > longest_turn ? now_cycle - started : longest_turn;
  endfunction

  // So does a step still open
  static function longint step_so_far();
    longint longest;
    longest = longest_step;
    foreach (step_open[i]) begin
      if (step_open[i] && now_cycle - step_from[i] > longest) longest = now_cycle - step_from[i];
    end
    return longest;
  endfunction

  // Turns that ended before CONFIG was read are checked here
  static function void final_check();
    if (!sized) begin
      fault("CONFIG was never read, so no turn was checked against T");
      return;
    end
    if (overs == 0 && turn_so_far() > turn_bound)
      fault($sformatf(
            "slot %0d held the turn %0d cycles up to cycle %0d, above %s",
            held ? holder : longest_turn_slot,
            turn_so_far(),
            held ? now_cycle : longest_turn_end,
            figures()
            ));
  endfunction

  static function void summary();
    tb_info($sformatf(
            "turn probe: %0d turns, longest %0d cycles (slot %0d), %s",
            turns,
            turn_so_far(),
            held ? holder : longest_turn_slot,
            figures()
            ));
  endfunction
endclass

// ============================================================================
// Scoreboard
// ============================================================================

class chf_scoreboard extends chf_axi_observer;
  chf_ref_model                  model;
  chf_epoch_log                  epoch_log;
  chf_job_ring                   ring;
  chf_job                        jobs                [$];
  chf_job                        open_jobs           [$];

  bit           [ERROR_BITS-1:0] required_errors;
  longint                        results_checked;
  longint                        results_aborted;
  longint                        statuses_checked;
  longint                        last_result_cycle;
  int                            status_hist         [8];
  int                            numeric_hist        [6];
  int                            max_open;
  bit                            check_status_order;
  int                            status_out_of_order;
  int                            retire_reversals;
  int                            late_results;

  function new(chf_ref_model model, chf_epoch_log epoch_log, chf_job_ring ring);
    this.model     = model;
    this.epoch_log = epoch_log;
    this.ring      = ring;
    clear();
  endfunction

  function void clear();
    jobs.delete();
    open_jobs.delete();
    required_errors     = '0;
    results_checked     = 0;
    results_aborted     = 0;
    statuses_checked    = 0;
    last_result_cycle   = 0;
    max_open            = 0;
    check_status_order  = 0;
    status_out_of_order = 0;
    retire_reversals    = 0;
    late_results        = 0;
    foreach (status_hist[i]) status_hist[i] = 0;
    foreach (numeric_hist[i]) numeric_hist[i] = 0;
  endfunction

  function void add_job(chf_job job);
    jobs.push_back(job);
    open_jobs.push_back(job);
  endfunction

  function int open_count();
    return open_jobs.size();
  endfunction

  function chf_job job_at_ring(int index);
    foreach (open_jobs[i])
    if (open_jobs[i].ring_index == index && !open_jobs[i].status_seen) return open_jobs[i];
    return null;
  endfunction

  // A job posted for a future epoch binds to that commit, not to an older
  // epoch of the same number from before the sequence wrapped
  function bit resolve_epoch(chf_job job);
    if (job.epoch != null) return 1;
    if (job.future_number > 0) begin
      foreach (epoch_log.epochs[e])
      if (epoch_log.epochs[e].number == job.future_number) job.epoch = epoch_log.epochs[e];
    end else begin
      job.epoch = epoch_log.find(job.seq);
    end
    return job.epoch != null;
  endfunction

  // Prediction under the epoch bound at the first result
  function chf_ray_result predict(chf_job job, int index);
    if (job.predicted.exists(index)) return job.predicted[index];
    if (!resolve_epoch(job)) return null;
    job.predicted[index] =
        model.predict(job.epoch, job.ray_address(index), job.list_address(index));
    return job.predicted[index];
  endfunction

  // ==========================================================================
  // Writes
  // ==========================================================================

  virtual function void write_done(chf_write_rec rec);
    bit [31:0] address;
    int        lanes;
    int        low;

    if (rec.aw_len != 0 || rec.aw_size != 3'd5 || rec.aw_burst != 2'b01 || rec.aw_addr[4:0] != 0)
      tb_error($sformatf(
               "write %08h: len %0d size %0d burst %0d is not one aligned 32-byte beat",
               rec.aw_addr,
               rec.aw_len,
               rec.aw_size,
               rec.aw_burst
               ));
    if (rec.aw_id != 0) tb_error($sformatf("write %08h uses AWID %0d", rec.aw_addr, rec.aw_id));
    if (!rec.last) tb_error($sformatf("write %08h without WLAST", rec.aw_addr));

    lanes   = rec.lane_count();
    low     = rec.low_lane();
    address = rec.byte_addr();
    if (lanes == 8 && (low % 8) == 0 && rec.strb == (32'hFF << low)) begin
      result_write(rec, address);
    end else if (lanes == 4 && low == 28 && rec.strb == 32'hF000_0000) begin
      status_write(rec, address);
    end else begin
      tb_error($sformatf(
               "write %08h has strobes %08h, neither a result nor a status", rec.aw_addr, rec.strb
               ));
    end
  endfunction

  function void result_write(chf_write_rec rec, bit [31:0] address);
    chf_job               job;
    int                   index;
    chf_ray_result        expected;
    bit            [63:0] value;

    job = null;
    foreach (open_jobs[i]) begin
      chf_job candidate;
      candidate = open_jobs[i];
      if (address >= candidate.result_address(
              0
          ) && longint'(address) < longint'(candidate.result_address(
              0
          )) + 8 * longint'(candidate.count) && ((address - candidate.result_address(
              0
          )) % 8) == 0) begin
        job = candidate;
        break;
      end
    end
    if (job == null) begin
      tb_error($sformatf("result write to %08h belongs to no open job", address));
      return;
    end
    index = int'((address - job.result_address(0)) / 8);
    value = rec.data64();
    last_result_cycle = rec.b_cycle;

    if (job.status_seen) begin
      tb_error($sformatf("%s: result %0d written after the status word", job.name(), index));
      return;
    end
    if (job.results.exists(index)) begin
      tb_error($sformatf("%s: result %0d written twice", job.name(), index));
      return;
    end
    if (job.admits_none()) begin
      tb_error($sformatf("%s: result %0d for a job that admits no ray", job.name(), index));
      return;
    end
    job.results[index]  = value;
    job.result_w[index] = rec.w_cycle;
    check_late_result(job, index, rec.w_cycle);
    if (rec.b_cycle > job.last_result_b) job.last_result_b = rec.b_cycle;
    if (rec.resp != chf_pkg::AXI_OKAY) begin
      job.write_error = 1;
      required_errors[EB_RESULT_WRITE] = 1'b1;
    end

    expected = predict(job, index);
    if (expected == null) begin
      tb_error($sformatf(
               "%s: result %0d but epoch %0d was never committed", job.name(), index, job.seq));
      return;
    end
    results_checked++;
    tb_debug($sformatf("%s: ray %0d %s", job.name(), index, result_image(value)));
    if (value == expected.value()) begin
      note_result(job, expected, value);
      return;
    end
    if (job.abort_mode != ABORT_NONE && value[15:8] == ST_ABORTED && aborted_fits(
            expected, value
        )) begin
      job.aborted_results++;
      results_aborted++;
      note_result(job, expected, value);
      return;
    end
    tb_error(
        $sformatf(
        "%s: ray %0d got %s, model %s", job.name(), index, result_image(value), expected.image()));
    explain_mismatch(job, index, value);
  endfunction

  // Epochs under which the unit's result would be right, to tell a wrong
  // binding or a stale brick from a numeric fault
  function void explain_mismatch(chf_job job, int index, bit [63:0] value);
    string         fitting;
    chf_ray_result now;
    fitting = "";
    foreach (epoch_log.epochs[e]) begin
      chf_ray_result other;
      if (epoch_log.epochs[e].number + 8 < epoch_log.commits) continue;
      other = model.predict(epoch_log.epochs[e], job.ray_address(index), job.list_address(index));
      if (other.value() == value) fitting = {fitting, $sformatf(" %0d", epoch_log.epochs[e].seq)};
    end
    now = model.predict(job.epoch, job.ray_address(index), job.list_address(index));
    tb_info($sformatf(
            "%s ray %0d: result fits the current memory under epochs:%s; memory now gives %s",
            job.name(),
            index,
            (fitting == "") ? " none" : fitting,
            now.image()
            ));
  endfunction

  // An aborted ray stops at some step boundary of its own trajectory
  function bit aborted_fits(chf_ray_result expected, bit [63:0] value);
    int steps;
    steps = int'(value[31:16]);

    // A ray that failed at admission keeps its own status
    if (expected.status inside {ST_EMPTY, ST_BAD_LIST}) return 0;
    if (expected.status == ST_MEM_ERROR && expected.cause inside {EB_RAY_READ, EB_LIST_READ})
      return 0;
    if (value[7:0] != 0) return 0;
    if (steps >= expected.trajectory.size()) return 0;
    return value[63:32] == expected.trajectory[steps];
  endfunction

  function void note_numeric(bit reached, int kind);
    if (!reached) return;
    numeric_hist[kind]++;
    cover_hit(COVER_NUMERIC, kind);
  endfunction

  function void note_result(chf_job job, chf_ray_result expected, bit [63:0] value);
    int status;
    status = int'(value[15:8]);
    if (status < 8) status_hist[status]++;
    cover_hit(COVER_RAY, status, (expected.count > 9) ? 9 : expected.count);
    for (int s = 0; s <= 8; s++) if (expected.selected_hist[s] > 0) cover_hit(COVER_STEP, s);
    note_numeric(expected.grazing, NUMERIC_GRAZING);
    note_numeric(expected.wide_step, NUMERIC_WIDE);
    note_numeric(expected.inside_start, NUMERIC_INSIDE);
    note_numeric(expected.blended, NUMERIC_BLEND);
    note_numeric(expected.outside_grid, NUMERIC_OUTSIDE);
    note_numeric(expected.absent_entry, NUMERIC_ABSENT);
    if (value[15:8] == ST_MEM_ERROR && expected.cause >= 0) required_errors[expected.cause] = 1'b1;
    if (value[15:8] == ST_BAD_LIST) required_errors[EB_BAD_LIST] = 1'b1;
  endfunction

  function void status_write(chf_write_rec rec, bit [31:0] address);
    chf_job        job;
    bit     [31:0] word;
    bit     [ 7:0] code;
    int            index;
    int            admitted;
    bit            gap;
    bit            code_ok;
    longint        offset;

    offset = longint'(address) - longint'(ring.entry_address(0)) - 28;
    if (offset < 0 || (offset % 32) != 0 || offset / 32 >= longint'(ring.entries())) begin
      tb_error($sformatf("status-sized write to %08h is not a ring status word", address));
      return;
    end
    index = int'(offset / 32);
    job   = job_at_ring(index);
    if (job == null) begin
      tb_error($sformatf("status write to ring entry %0d, which holds no open job", index));
      return;
    end
    if (check_status_order && open_jobs.size() > 0 && open_jobs[0] != job) status_out_of_order++;
    word             = rec.data32();
    code             = word[7:0];
    job.status_seen  = 1;
    job.status_word  = word;
    job.status_first = rec.first_valid();
    job.status_b     = rec.b_cycle;
    job.status_resp  = rec.resp;
    statuses_checked++;
    if (rec.resp != chf_pkg::AXI_OKAY) required_errors[EB_STATUS_WRITE] = 1'b1;
    cover_hit(COVER_JOB, int'(code));

    // Format
    if (!word[31] || word[30:8] != 0)
      tb_error($sformatf("%s: status word %08h is not DONE with a code", job.name(), word));

    // Admitted rays form a prefix
    admitted = 0;
    gap      = 0;
    for (int i = 0; i < int'(job.count); i++) begin
      if (job.results.exists(i)) begin
        if (gap) tb_error($sformatf("%s: result %0d present after a missing one", job.name(), i));
        admitted++;
      end else begin
        gap = 1;
      end
    end

    // Order against the job's own result responses
    if (job.last_result_b >= 0 && job.status_first <= job.last_result_b)
      tb_error($sformatf(
               "%s: status write presented at %0d before the last result response at %0d",
               job.name(),
               job.status_first,
               job.last_result_b
               ));

    // Code
    code_ok = 0;
    if (job.desc_error) begin
      code_ok = (code == JS_DESC_ERROR) && admitted == 0;
      required_errors[EB_DESC_READ] = 1'b1;
    end else if (job.write_error) begin
      code_ok = (code == JS_WRITE_ERROR);
    end else if (job.policy == POLICY_RETIRED) begin
      code_ok = (code == JS_EPOCH_RETIRED) && admitted == 0;
    end else if (job.policy == POLICY_EITHER && code == JS_EPOCH_RETIRED) begin
      code_ok = (admitted == 0);
    end else if (job.policy == POLICY_STALLED) begin
      // An ABORT of a waiting job wins only if it lands before the stall
      code_ok = (code == JS_EPOCH_STALLED || (job.abort_mode != ABORT_NONE && code == JS_ABORTED)) &&
          admitted == 0;
    end else if (job.policy == POLICY_STALL_EITHER && code == JS_EPOCH_STALLED) begin
      code_ok = (admitted == 0);
    end else if (job.abort_mode == ABORT_MUST) begin
      code_ok = (code == JS_ABORTED);
    end else if (job.abort_mode == ABORT_MAYBE) begin
      code_ok = (code == JS_ABORTED) ||
                (code == JS_OK && admitted == int'(job.count) && job.aborted_results == 0);
    end else begin
      code_ok = (code == JS_OK) && admitted == int'(job.count);
    end
    if (code == JS_EPOCH_RETIRED) required_errors[EB_EPOCH_RETIRED] = 1'b1;
    if (code == JS_EPOCH_STALLED) required_errors[EB_EPOCH_STALLED] = 1'b1;
    if (!code_ok)
      tb_error($sformatf(
               "%s: status %s with %0d of %0d results (abort %0d, policy %0d, desc error %0d)",
               job.name(),
               job_status_name(
                   code
               ),
               admitted,
               job.count,
               job.abort_mode,
               job.policy,
               job.desc_error
               ));
  endfunction

  // ==========================================================================
  // Registers seen by polling
  // ==========================================================================

  function void head_observed(bit [15:0] head, longint cycle);
    while (open_jobs.size() > 0 && open_jobs[0].ring_index != int'(head)) begin
      chf_job job;
      job = open_jobs.pop_front();
      if (!job.status_seen)
        tb_error($sformatf("RING_HEAD %0d passed %s before its status write", head, job.name()));
      else if (job.status_b >= cycle)
        tb_error($sformatf("RING_HEAD passed %s before the status response", job.name()));
      job.completed       = 1;
      job.completed_cycle = cycle;
    end
    if (open_jobs.size() == 0 && int'(head) != ring.tail)
      tb_error($sformatf("RING_HEAD %0d with no job open, RING_TAIL is %0d", head, ring.tail));
  endfunction

  // EPOCH_RETIRED = s retires s and every older epoch, so a report marks them all
  function void retired_observed(bit [7:0] seq, longint cycle);
    chf_epoch epoch;
    epoch = epoch_log.find(seq);
    if (epoch == null) begin
      tb_error($sformatf("EPOCH_RETIRED names epoch %0d, which was never committed", seq));
      return;
    end
    if (epoch.number < epoch_log.retired_number) begin
      tb_error($sformatf(
               "EPOCH_RETIRED went back to epoch %0d after epoch %0d, out of sequence order",
               seq,
               epoch_log.retired_number
               ));
      retire_reversals++;
      return;
    end
    foreach (epoch_log.epochs[e])
    if (epoch_log.epochs[e].number <= epoch.number && !epoch_log.epochs[e].retired_seen)
      retire_one(epoch_log.epochs[e], cycle, seq);
    epoch_log.retired_number = epoch.number;
  endfunction

  // Every job bound to a retiring epoch must have every result accepted
  function void retire_one(chf_epoch epoch, longint cycle, bit [7:0] reported);
    bit [7:0] seq;
    seq                 = epoch.seq;
    epoch.retired_seen  = 1;
    epoch.retired_cycle = cycle;
    if (epoch_log.commits <= epoch.number)
      tb_error($sformatf("epoch %0d retired with no later commit", seq));
    foreach (jobs[i]) begin
      chf_job job;
      int     accepted;
      job = jobs[i];
      if (job.seq != seq || job.policy != POLICY_BIND || job.desc_error || job.abort_mode != ABORT_NONE)
        continue;
      if (job.epoch != null && job.epoch != epoch) continue;
      if (job.future_number > 0 && job.future_number != epoch.number) continue;
      if (job.post_cycle > epoch.commit_cycle && epoch_log.epochs.size() > 0) begin
        // Posted after its own commit: counts only if posted before the next one
        chf_epoch later;
        later = null;
        foreach (epoch_log.epochs[e])
        if (epoch_log.epochs[e].number == epoch.number + 1) later = epoch_log.epochs[e];
        if (later != null && job.post_cycle > later.commit_cycle) continue;
      end
      accepted = 0;
      foreach (job.result_w[r]) if (job.result_w[r] < cycle) accepted++;
      if (accepted < int'(job.count))
        tb_error($sformatf(
                 "EPOCH_RETIRED %0d retires epoch %0d with %s holding %0d of %0d results",
                 reported,
                 seq,
                 job.name(),
                 accepted,
                 job.count
                 ));
    end
  endfunction

  // A result accepted after its epoch was read back as retired came too late
  function void check_late_result(chf_job job, int index, longint w_cycle);
    chf_epoch epoch;
    epoch = (job.epoch != null) ? job.epoch : epoch_log.find(job.seq);
    if (epoch == null || !epoch.retired_seen || w_cycle <= epoch.retired_cycle) return;
    late_results++;
    tb_error($sformatf(
             "%s: result %0d accepted at %0d, after epoch %0d was read back as retired at %0d",
             job.name(),
             index,
             w_cycle,
             epoch.seq,
             epoch.retired_cycle
             ));
  endfunction

  // Predictions taken before software rewrites memory that a live epoch may reach
  function void predict_open();
    foreach (open_jobs[j]) begin
      chf_job job;
      job = open_jobs[j];
      if (job.admits_none()) continue;
      if (!resolve_epoch(job)) continue;
      for (int i = 0; i < int'(job.count); i++) void'(predict(job, i));
    end
  endfunction

  // ==========================================================================
  // End of test
  // ==========================================================================

  function void final_check();
    chf_turn_log::final_check();
    foreach (jobs[i]) begin
      if (!jobs[i].status_seen) tb_error($sformatf("%s never wrote its status", jobs[i].name()));
      else if (!jobs[i].completed)
        tb_error($sformatf("%s never completed on RING_HEAD", jobs[i].name()));
    end
  endfunction

  function void summary();
    string text;
    string names[6];
    chf_turn_log::summary();
    names = '{"grazing", "wide", "inside", "blend", "outside", "absent"};
    text  = "";
    for (int s = 0; s < 7; s++)
    text = {text, $sformatf(" %s=%0d", ray_status_name(8'(s)), status_hist[s])};
    tb_info($sformatf(
            "scoreboard: %0d jobs, %0d results (%0d aborted), statuses%s",
            jobs.size(),
            results_checked,
            results_aborted,
            text
            ));
    text = "";
    for (int n = 0; n < 6; n++) text = {text, $sformatf(" %s=%0d", names[n], numeric_hist[n])};
    tb_info($sformatf("rays reaching numeric cases:%s", text));
  endfunction
endclass
