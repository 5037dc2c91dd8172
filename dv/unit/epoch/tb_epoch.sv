// ============================================================================
// tb_epoch.sv : epoch slot testbench with a ray queue model
// ============================================================================

module tb_epoch;
  import chf_pkg::*;

  localparam chf_cfg_t CFG = CHF_CFG;
  localparam int unsigned SLOTS = CFG.epoch_slots;
  localparam int unsigned CYCLES = 200_000;
  localparam int unsigned RING_LOG2 = 3;
  localparam int unsigned RING_ENTRIES = 1 << RING_LOG2;
  localparam int unsigned MAX_ACTIVE_JOBS = CFG.jobs;
  localparam int unsigned RETIRE_BOUND = 2 * MAX_EPOCHS;
  localparam int unsigned REPORT_BOUND = 3;
  localparam int unsigned TAKE_BOUND = 2;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic                           clk;
  logic                           rst_n;
  staging_t                       staging;
  logic                           record_read;
  inst_t                          record_index;
  inst_record_t                   record;
  logic                           commit;
  logic                           staging_busy;
  logic                           commit_pending;
  seq_t                           current_seq;
  logic                           retire_valid;
  seq_t                           retire_seq;
  rayq_params_t  [MAX_EPOCHS-1:0] params;
  fold_params_t  [MAX_EPOCHS-1:0] fold_params;
  cone_params_t  [MAX_EPOCHS-1:0] cone_params;
  cache_params_t [MAX_EPOCHS-1:0] cache_params;
  logic          [           4:0] ring_log2;
  logic          [          15:0] ring_tail;
  logic          [          15:0] fetch_ptr;
  logic                           job_fetched;
  logic                           lookup_valid;
  seq_t                           lookup_seq;
  epoch_state_e                   lookup_state;
  epoch_t                         lookup_slot;
  logic                           ray_admit;
  epoch_t                         ray_admit_epoch;
  logic                           ray_free;
  epoch_t                         ray_free_epoch;
  logic                           job_ref;
  epoch_t                         job_ref_epoch;
  logic                           job_unref;
  epoch_t                         job_unref_epoch;
  logic                           token_request;
  epoch_t                         token_epoch;
  logic                           token_done_valid;
  token_done_t                    token_done;
  logic                           box_valid;
  inst_t                          box_index;
  box_view_t                      box_view_out;
  logic                           xform_valid;
  inst_t                          xform_index;
  xform_view_t                    xform_view_out;
  inst_t                          cache_index;
  inval_entry_t                   cache_inval;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  chf_epoch #(
      .CFG(CFG)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .staging_i          (staging),
      .record_read_o      (record_read),
      .record_index_o     (record_index),
      .record_i           (record),
      .commit_i           (commit),
      .staging_busy_o     (staging_busy),
      .commit_pending_o   (commit_pending),
      .current_seq_o      (current_seq),
      .retire_valid_o     (retire_valid),
      .retire_seq_o       (retire_seq),
      .rayq_params_o      (params),
      .fold_params_o      (fold_params),
      .cone_params_o      (cone_params),
      .cache_params_o     (cache_params),
      .ring_log2_i        (ring_log2),
      .ring_tail_i        (ring_tail),
      .fetch_ptr_i        (fetch_ptr),
      .job_fetched_i      (job_fetched),
      .lookup_valid_i     (lookup_valid),
      .lookup_seq_i       (lookup_seq),
      .lookup_state_o     (lookup_state),
      .lookup_slot_o      (lookup_slot),
      .ray_admit_i        (ray_admit),
      .ray_admit_epoch_i  (ray_admit_epoch),
      .ray_free_i         (ray_free),
      .ray_free_epoch_i   (ray_free_epoch),
      .job_ref_i          (job_ref),
      .job_ref_epoch_i    (job_ref_epoch),
      .job_unref_i        (job_unref),
      .job_unref_epoch_i  (job_unref_epoch),
      .token_request_o    (token_request),
      .token_epoch_o      (token_epoch),
      .token_done_valid_i (token_done_valid),
      .token_done_i       (token_done),
      .box_token_valid_i  (box_valid),
      .box_token_index_i  (box_index),
      .box_token_view_o   (box_view_out),
      .xform_token_valid_i(xform_valid),
      .xform_token_index_i(xform_index),
      .xform_token_view_o (xform_view_out),
      .cache_token_index_i(cache_index),
      .cache_token_inval_o(cache_inval)
  );

  int unsigned errors;

  task automatic fail(input string message);
    errors++;
    if (errors < 20) $display("ERROR at %0t: %s", $time, message);
  endtask

  // ==========================================================================
  // Epoch model
  // ==========================================================================

  // One entry per committed epoch, by sequence number modulo 256
  typedef struct {
    bit       live;
    bit       superseded;
    bit       tokens;
    int       slot;
    int       refs;
    longint   need_fetched;
    int       eligible_cycles;
    scalars_t scalars;
  } epoch_model_t;

  epoch_model_t epoch_model        [       256];
  int           current;
  bit           commit_outstanding;
  scalars_t     commit_scalars;
  int           free_cycles;
  bit           slot_used          [MAX_EPOCHS];
  bit           slot_used_previous [MAX_EPOCHS];
  bit           eligible_previous  [       256];
  longint       fetched_total;
  longint       posted_total;
  longint       posted_previous;
  int unsigned  retirements;
  int unsigned  pending_commits;
  int unsigned  commits_done;
  int unsigned  two_ready;
  int unsigned  stalled_lookups;
  int           retired_order      [         $];
  int           reported;
  int           report_wait;

  function automatic int age(int seq);
    return (current - seq) & 255;
  endfunction

  function automatic int lowest_free();
    for (int s = 0; s < SLOTS; s++) if (!slot_used_previous[s]) return s;
    return -1;
  endfunction

  // Every slot live and none releasable before the jobs still unfetched
  // are fetched. A fetch pulse in this cycle has not yet reached the count.
  function automatic bit every_slot_held();
    int held;
    if (job_fetched) return 1'b0;
    held = 0;
    for (int seq = 0; seq < 256; seq++) begin
      if (epoch_model[seq].live &&
          (!epoch_model[seq].superseded || fetched_total < epoch_model[seq].need_fetched)) begin
        held++;
      end
    end
    return held == SLOTS;
  endfunction

  function automatic epoch_state_e expected_state(int seq, output int slot);
    slot = 0;
    if (epoch_model[seq].live) begin
      slot = epoch_model[seq].slot;
      return EPOCH_LIVE;
    end
    if (((seq - current) & 255) >= 1 && ((seq - current) & 255) <= 127) begin
      return every_slot_held() ? EPOCH_STALLED : EPOCH_FUTURE;
    end
    return EPOCH_RETIRED;
  endfunction

  function automatic bit any_slot_free();
    for (int s = 0; s < SLOTS; s++) if (!slot_used[s]) return 1'b1;
    return 1'b0;
  endfunction

  // Unit views of the scalars. The fold takes the low 20 bits of the radius,
  // and a build without smooth blending gives it zero.
  function automatic fold_params_t expected_fold(scalars_t scalars);
    fold_params_t view;
    view = '0;
    if (CFG.smooth_blend) begin
      view.blend_radius = scalars.blend_radius[19:0];
      view.blend_factor = scalars.blend_factor;
    end
    return view;
  endfunction

  function automatic cone_params_t expected_cone(scalars_t scalars);
    cone_params_t view;
    view.k          = scalars.k;
    view.epsilon    = scalars.epsilon;
    view.step_limit = scalars.step_limit;
    view.step_scale = scalars.step_scale;
    return view;
  endfunction

  function automatic cache_params_t expected_cache(scalars_t scalars);
    cache_params_t view;
    view.ind_base        = scalars.ind_base[31:1];
    view.ind_inval_base  = scalars.ind_inval_base[31:5];
    view.ind_inval_lines = scalars.ind_inval_lines;
    return view;
  endfunction

  function automatic int slot_count_up(int slot);
    return int'(ray_admit && ray_admit_epoch == epoch_t'(slot)) +
        int'(job_ref && job_ref_epoch == epoch_t'(slot));
  endfunction

  // Instance bank of the register file and the epoch copy made from it
  typedef struct {
    bit           valid;
    int           index;
    inst_record_t record;
  } landing_t;

  inst_record_t bank           [       INSTANCES];
  inst_record_t copy_model     [       INSTANCES];
  bit           copy_known     [       INSTANCES];
  landing_t     landing        [RAM_READ_LATENCY];
  bit           box_expected   [RAM_READ_LATENCY];
  box_view_t    box_wanted     [RAM_READ_LATENCY];
  bit           xform_expected [RAM_READ_LATENCY];
  xform_view_t  xform_wanted   [RAM_READ_LATENCY];
  int           copy_step = -1;

  // Each edge checks the cycle that it ends, then applies that cycle's inputs
  always @(posedge clk) begin
    if (rst_n) begin
      int slot;
      epoch_state_e state;
      int eligible_count;

      // Retirements are reported in sequence order, and only once the
      // epoch's slot has been released
      if (retire_valid) begin
        if (int'(retire_seq) != ((reported + 1) & 255)) begin
          fail($sformatf("epoch %0d retired out of sequence after %0d", retire_seq, reported));
        end else if (epoch_model[retire_seq].live) begin
          fail($sformatf("epoch %0d retired while its slot is live", retire_seq));
        end
        reported = int'(retire_seq);
        retirements++;
        retired_order.push_back(int'(retire_seq));
      end

      // A slot is released by its own epoch's conditions of the previous cycle
      for (int seq = 0; seq < 256; seq++) begin
        if (eligible_previous[seq]) begin
          epoch_model[seq].live = 1'b0;
          slot_used[epoch_model[seq].slot] = 1'b0;
        end
      end

      // The successor of the last report is reported promptly once released
      if (retire_valid) begin
        report_wait = 0;
      end else if (reported != current && !epoch_model[(reported+1)&255].live) begin
        report_wait++;
        if (report_wait > REPORT_BOUND) begin
          fail($sformatf("epoch %0d released but not reported", (reported + 1) & 255));
        end
      end else begin
        report_wait = 0;
      end

      // A commit takes its slot
      if (token_request) begin
        int expected_slot;
        int seq;
        expected_slot = lowest_free();
        seq = (current + 1) & 255;
        if (!commit_outstanding) fail("token request without a commit");
        if (int'(token_epoch) != expected_slot) begin
          fail($sformatf("commit took slot %0d, expected %0d", token_epoch, expected_slot));
        end
        for (int other = 0; other < 256; other++) begin
          if (epoch_model[other].live && !epoch_model[other].superseded) begin
            epoch_model[other].superseded   = 1'b1;
            epoch_model[other].need_fetched = posted_previous;
          end
        end
        epoch_model[seq] = '{
            live: 1'b1,
            superseded: 1'b0,
            tokens: 1'b1,
            slot: int'(token_epoch),
            refs: 0,
            need_fetched: 0,
            eligible_cycles: 0,
            scalars: commit_scalars
        };
        slot_used[token_epoch] = 1'b1;
        current = seq;
        commit_outstanding = 1'b0;
        commits_done++;
      end

      // Outputs of this cycle
      state = expected_state(int'(lookup_seq), slot);
      if (lookup_state !== state) begin
        fail($sformatf(
             "lookup of %0d gave %s, expected %s", lookup_seq, lookup_state.name(), state.name()));
      end else if (state == EPOCH_LIVE && int'(lookup_slot) != slot) begin
        fail($sformatf("lookup of %0d gave slot %0d, expected %0d", lookup_seq, lookup_slot, slot));
      end
      if (lookup_valid && state == EPOCH_STALLED) stalled_lookups++;
      if (int'(current_seq) != current) fail("EPOCH_CURRENT differs");
      if (commit_pending !== commit_outstanding) fail("commit pending flag differs");
      begin
        bit busy;
        busy = commit_outstanding;
        for (int seq = 0; seq < 256; seq++)
        busy |= epoch_model[seq].live && epoch_model[seq].tokens;
        if (staging_busy !== busy)
          fail($sformatf("staging busy %0b, expected %0b", staging_busy, busy));
      end
      for (int s = 0; s < MAX_EPOCHS; s++) begin
        if (s >= SLOTS) begin
          if (params[s] !== '0) fail($sformatf("params of absent slot %0d not zero", s));
          if (fold_params[s] !== '0 || cone_params[s] !== '0 || cache_params[s] !== '0) begin
            fail($sformatf("unit views of absent slot %0d not zero", s));
          end
        end else if (params[s].live !== slot_used[s]) begin
          fail($sformatf("params[%0d].live differs", s));
        end
      end
      for (int seq = 0; seq < 256; seq++) begin
        if (epoch_model[seq].live) begin
          slot = epoch_model[seq].slot;
          if (params[slot].inst_count !== epoch_model[seq].scalars.inst_count) begin
            fail($sformatf("ray queue view of slot %0d differs from epoch %0d", slot, seq));
          end
          if (fold_params[slot] !== expected_fold(epoch_model[seq].scalars)) begin
            fail($sformatf("fold view of slot %0d differs from epoch %0d", slot, seq));
          end
          if (cone_params[slot] !== expected_cone(epoch_model[seq].scalars)) begin
            fail($sformatf("cone view of slot %0d differs from epoch %0d", slot, seq));
          end
          if (cache_params[slot] !== expected_cache(epoch_model[seq].scalars)) begin
            fail($sformatf("cache view of slot %0d differs from epoch %0d", slot, seq));
          end
        end
      end
      // A token read answers RAM_READ_LATENCY cycles later
      if (box_expected[RAM_READ_LATENCY-1] && box_view_out !== box_wanted[RAM_READ_LATENCY-1]) begin
        fail("box token record differs");
      end
      if (xform_expected[RAM_READ_LATENCY-1] &&
          xform_view_out !== xform_wanted[RAM_READ_LATENCY-1]) begin
        fail("transform token record differs");
      end
      for (int stage = RAM_READ_LATENCY - 1; stage > 0; stage--) begin
        box_expected[stage]   = box_expected[stage-1];
        box_wanted[stage]     = box_wanted[stage-1];
        xform_expected[stage] = xform_expected[stage-1];
        xform_wanted[stage]   = xform_wanted[stage-1];
      end
      box_expected[0]   = box_valid;
      box_wanted[0]     = box_view(copy_model[box_index]);
      xform_expected[0] = xform_valid;
      xform_wanted[0]   = xform_view(copy_model[xform_index]);
      if (cache_inval !== staging.inval[cache_index]) fail("invalidate entry differs");

      // The copy reads record k in the k-th cycle from the token request, so
      // record k is in place RAM_READ_LATENCY + 1 cycles later
      if (token_request) copy_step = 0;
      if (copy_step >= 0) begin
        if (!record_read || int'(record_index) != copy_step) begin
          fail($sformatf("epoch copy read of record %0d missing", copy_step));
        end
        copy_step = (copy_step == INSTANCES - 1) ? -1 : copy_step + 1;
      end else if (record_read) begin
        fail("epoch copy read outside a copy");
      end
      if (landing[RAM_READ_LATENCY-1].valid) begin
        copy_model[landing[RAM_READ_LATENCY-1].index] = landing[RAM_READ_LATENCY-1].record;
        copy_known[landing[RAM_READ_LATENCY-1].index] = 1'b1;
      end
      for (int stage = RAM_READ_LATENCY - 1; stage > 0; stage--) landing[stage] = landing[stage-1];
      landing[0] = '{valid: record_read, index: int'(record_index), record: bank[record_index]};

      // A pending commit takes a freed slot promptly
      if (commit_outstanding && any_slot_free()) begin
        free_cycles++;
        if (free_cycles > TAKE_BOUND) fail("pending commit did not take a free slot");
      end else begin
        free_cycles = 0;
      end

      // Eligibility for a release in the next cycle
      eligible_count = 0;
      for (int seq = 0; seq < 256; seq++) begin
        eligible_previous[seq] = epoch_model[seq].live && epoch_model[seq].superseded &&
            !epoch_model[seq].tokens && epoch_model[seq].refs == 0 &&
            fetched_total >= epoch_model[seq].need_fetched &&
            slot_count_up(epoch_model[seq].slot) == 0 && !(lookup_valid && int'(lookup_seq) == seq);
        if (eligible_previous[seq]) begin
          eligible_count++;
          epoch_model[seq].eligible_cycles++;
          if (epoch_model[seq].eligible_cycles > RETIRE_BOUND) begin
            fail($sformatf("epoch %0d eligible but not retired", seq));
          end
        end else begin
          epoch_model[seq].eligible_cycles = 0;
        end
      end
      if (eligible_count > 1) two_ready++;
      slot_used_previous = slot_used;
      posted_previous = posted_total;

      // Inputs of this cycle
      if (commit) begin
        if (staging_busy) fail("testbench committed while busy");
        commit_outstanding = 1'b1;
        commit_scalars = staging.scalars;
        if (!any_slot_free()) pending_commits++;
      end
      for (int seq = 0; seq < 256; seq++) begin
        if (epoch_model[seq].live) begin
          slot = epoch_model[seq].slot;
          epoch_model[seq].refs += slot_count_up(slot);
          epoch_model[seq].refs -= int'(ray_free && ray_free_epoch == epoch_t'(slot));
          epoch_model[seq].refs -= int'(job_unref && job_unref_epoch == epoch_t'(slot));
          if (token_done_valid && token_done.last && token_done.epoch == epoch_t'(slot)) begin
            epoch_model[seq].tokens = 1'b0;
          end
        end
      end
      if (job_fetched) fetched_total++;
    end
  end

  // ==========================================================================
  // Ray queue model
  // ==========================================================================

  typedef enum int {
    JOB_WAITING,
    JOB_ADMITTING
  } job_state_e;

  typedef struct {
    job_state_e state;
    int         seq;
    int         slot;
    int         rays_left;
  } tb_job_t;

  int       posted_seq     [$];
  tb_job_t  jobs           [$];
  int       ray_epochs     [$];
  int       token_next;
  int       token_slot;
  bit       tokens_running;
  int       commit_gap;

  // Staging writes land on a clock edge, as register writes do
  logic     staging_write;
  staging_t staging_next;

  function automatic staging_t random_staging();
    logic [$bits(staging_t)+31:0] bits;
    for (int i = 0; i < $bits(staging_t); i += 32) bits[i+:32] = $urandom;
    return staging_t'(bits[$bits(staging_t)-1:0]);
  endfunction

  function automatic inst_record_t random_record();
    logic [$bits(inst_record_t)-1:0] bits;
    for (int i = 0; i < $bits(inst_record_t); i += 32) bits[i+:32] = $urandom;
    return inst_record_t'(bits);
  endfunction

  inst_record_t bank_next[INSTANCES];

  always @(posedge clk) begin
    if (staging_write) begin
      staging <= staging_next;
      bank    <= bank_next;
    end
  end

  // Record port with the bank's read latency. It draws no random numbers,
  // so the traffic of a seed stays as it was before the bank moved.
  inst_record_t record_pipe[RAM_READ_LATENCY];

  always @(posedge clk) begin
    record_pipe[0] <= record_read ? bank[record_index] : '1;
    for (int stage = 1; stage < RAM_READ_LATENCY; stage++)
    record_pipe[stage] <= record_pipe[stage-1];
  end

  assign record = record_pipe[RAM_READ_LATENCY-1];

  // A new job names the current epoch, the next one, or an older one
  function automatic int pick_seq();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 60) return current;
    if (pick < 85) return (current + 1) & 255;
    if (pick < 95) return (current - $urandom_range(1, 5)) & 255;
    return (current - $urandom_range(6, 127)) & 255;
  endfunction

  // Pulses last one cycle, from one falling edge to the next
  task automatic start_cycle();
    @(negedge clk);
    commit        = 1'b0;
    job_fetched   = 1'b0;
    ray_admit     = 1'b0;
    ray_free      = 1'b0;
    job_ref       = 1'b0;
    job_unref     = 1'b0;
    staging_write = 1'b0;
    // Tokens read only records of the running copy that are in place
    if (token_request) foreach (copy_known[n]) copy_known[n] = 1'b0;
    box_index    = inst_t'($urandom);
    xform_index  = inst_t'($urandom);
    box_valid    = copy_known[box_index] && 1'($urandom);
    xform_valid  = copy_known[xform_index] && 1'($urandom);
    cache_index  = inst_t'($urandom);
    lookup_seq   = 8'($urandom);
    lookup_valid = lookup_seq[0];
  endtask

  task automatic post_job(input int seq);
    posted_seq.push_back(seq);
    ring_tail = (ring_tail + 16'd1) & 16'(RING_ENTRIES - 1);
    posted_total++;
  endtask

  // Fetch the oldest posted job, binding it at once when its epoch is live
  task automatic fetch_job(input int rays);
    tb_job_t job;
    job.seq       = posted_seq.pop_front();
    job.rays_left = rays;
    job_fetched   = 1'b1;
    lookup_valid  = 1'b1;
    lookup_seq    = 8'(job.seq);
    #1;
    if (lookup_state == EPOCH_LIVE) begin
      job.state     = JOB_ADMITTING;
      job.slot      = int'(lookup_slot);
      job_ref       = 1'b1;
      job_ref_epoch = lookup_slot;
      jobs.push_back(job);
    end else if (lookup_state == EPOCH_FUTURE) begin
      job.state = JOB_WAITING;
      jobs.push_back(job);
    end
  endtask

  // Lookup request, settled before the compare is read
  task automatic drive_lookup(input int seq);
    lookup_valid = 1'b1;
    lookup_seq   = 8'(seq);
    #1;
  endtask

  // Bind the oldest waiting job once its epoch is live, and drop it as the
  // ray queue fails it when every slot is held
  task automatic bind_waiting();
    foreach (jobs[i]) begin
      if (jobs[i].state == JOB_WAITING) begin
        drive_lookup(jobs[i].seq);
        if (lookup_state == EPOCH_LIVE) begin
          jobs[i].state = JOB_ADMITTING;
          jobs[i].slot  = int'(lookup_slot);
          job_ref       = 1'b1;
          job_ref_epoch = lookup_slot;
        end else if (lookup_state == EPOCH_STALLED) begin
          jobs.delete(i);
        end
        break;
      end
    end
  endtask

  // Admit a ray of the oldest admitting job, or end its admission
  task automatic admit_step();
    foreach (jobs[i]) begin
      if (jobs[i].state == JOB_ADMITTING) begin
        if (jobs[i].rays_left > 0) begin
          // Rays in flight never exceed the ray slots
          if (ray_epochs.size() >= ray_slots(CFG)) break;
          ray_admit       = 1'b1;
          ray_admit_epoch = epoch_t'(jobs[i].slot);
          ray_epochs.push_back(jobs[i].slot);
          jobs[i].rays_left--;
        end else begin
          job_unref       = 1'b1;
          job_unref_epoch = epoch_t'(jobs[i].slot);
          jobs.delete(i);
        end
        break;
      end
    end
  endtask

  task automatic free_ray(input int index);
    ray_free       = 1'b1;
    ray_free_epoch = epoch_t'(ray_epochs[index]);
    ray_epochs.delete(index);
  endtask

  task automatic random_cycle();
    start_cycle();
    if (posted_seq.size() < RING_ENTRIES - 1 && $urandom_range(0, 9) == 0) post_job(pick_seq());
    if (posted_seq.size() > 0 && jobs.size() < MAX_ACTIVE_JOBS && $urandom_range(0, 5) == 0) begin
      fetch_job($urandom_range(0, 12));
    end else begin
      bind_waiting();
    end
    if ($urandom_range(0, 2) != 0) admit_step();
    if (ray_epochs.size() > 0 && $urandom_range(0, 2) == 0) begin
      free_ray($urandom_range(0, ray_epochs.size() - 1));
    end

    // Commit or write the staging bank while it is free
    if (commit_gap > 0) commit_gap--;
    if (!staging_busy && !commit_outstanding && commit_gap == 0 && $urandom_range(0, 15) == 0) begin
      commit     = 1'b1;
      commit_gap = $urandom_range(0, 30);
    end else if (!staging_busy && !commit_outstanding && $urandom_range(0, 3) == 0) begin
      staging_write = 1'b1;
      staging_next  = random_staging();
      foreach (bank_next[n]) bank_next[n] = random_record();
    end
  endtask

  task automatic commit_and_wait();
    start_cycle();
    commit = 1'b1;
    start_cycle();
    while (staging_busy) start_cycle();
  endtask

  // Tokens of the newest commit come back one every cycle or two
  always @(negedge clk or negedge rst_n) begin
    token_done_valid <= 1'b0;
    if (!rst_n) begin
      tokens_running = 1'b0;
    end else if (token_request) begin
      tokens_running = 1'b1;
      token_next     = 0;
      token_slot     = int'(token_epoch);
    end else if (tokens_running && $urandom_range(0, 1) == 0) begin
      token_done_valid <= 1'b1;
      token_done.epoch <= epoch_t'(token_slot);
      token_done.index <= inst_t'(token_next);
      token_done.last  <= token_next == INSTANCES - 1;
      token_next++;
      if (token_next == INSTANCES) tokens_running = 1'b0;
    end
  end

  // ==========================================================================
  // Directed cases
  // ==========================================================================

  // A job binds to a superseded epoch in the cycle that epoch loses its last
  // reference, so the bind must hold off the retirement
  task automatic bind_while_retiring();
    int seq;
    commit_and_wait();
    seq = current;
    start_cycle();
    post_job(seq);
    start_cycle();
    fetch_job(1);
    start_cycle();
    admit_step();
    start_cycle();
    admit_step();
    commit_and_wait();
    start_cycle();
    post_job(seq);
    start_cycle();
    free_ray(ray_epochs.size() - 1);
    start_cycle();
    fetch_job(0);
    repeat (4) start_cycle();
    if (!epoch_model[seq].live) fail("epoch retired although a job bound to it");
    start_cycle();
    admit_step();
    repeat (4) start_cycle();
    if (epoch_model[seq].live) fail("epoch did not retire after its last job ended");
  endtask

  // Two superseded epochs lose their last references in one cycle
  task automatic two_retire_together();
    int older;
    int younger;
    commit_and_wait();
    older = current;
    start_cycle();
    post_job(older);
    start_cycle();
    fetch_job(1);
    start_cycle();
    admit_step();
    start_cycle();
    admit_step();
    commit_and_wait();
    younger = current;
    start_cycle();
    post_job(younger);
    start_cycle();
    fetch_job(0);
    commit_and_wait();
    start_cycle();
    free_ray(ray_epochs.size() - 1);
    admit_step();
    repeat (6) start_cycle();
    if (epoch_model[older].live || epoch_model[younger].live) fail("epochs did not retire");
    if (retired_order.size() < 2 || retired_order[$] != younger || retired_order[$-1] != older) begin
      fail("two retirements in one cycle were not reported older first");
    end
  endtask

  // Epoch A keeps a ray in flight, epoch B gets no job, and epoch C is
  // committed. B meets every other condition but must wait for A.
  task automatic retire_in_sequence();
    int epoch_a;
    int epoch_b;
    int retired_before;
    commit_and_wait();
    epoch_a = current;
    start_cycle();
    post_job(epoch_a);
    start_cycle();
    fetch_job(1);
    start_cycle();
    admit_step();
    start_cycle();
    admit_step();
    commit_and_wait();
    epoch_b = current;
    commit_and_wait();
    retired_before = retired_order.size();
    repeat (20) start_cycle();
    if (!epoch_model[epoch_a].live) fail("epoch with a ray in flight retired");
    if (epoch_model[epoch_b].live) fail($sformatf("idle epoch %0d kept its slot", epoch_b));
    if (retired_order.size() != retired_before) begin
      fail($sformatf("epoch %0d retired while older epoch %0d was live", epoch_b, epoch_a));
    end
    if (int'(retire_seq) == epoch_b) fail("EPOCH_RETIRED names an epoch ahead of a live one");
    start_cycle();
    free_ray(ray_epochs.size() - 1);
    repeat (6) start_cycle();
    if (epoch_model[epoch_a].live || epoch_model[epoch_b].live) fail("epochs did not retire");
    if (retired_order.size() != retired_before + 2 || retired_order[$-1] != epoch_a ||
        retired_order[$] != epoch_b) begin
      fail("epochs did not retire in sequence order");
    end
    if (int'(retire_seq) != epoch_b) fail("EPOCH_RETIRED does not name the younger epoch");
  endtask

  // A job for a far epoch with a job posted behind it, then enough commits
  // to hold every slot. The waiter stalls once its own fetch has been
  // counted, and the slots drain after the job behind it is fetched.
  task automatic stall_when_held();
    int waiter_seq;
    int behind_seq;
    waiter_seq = (current + 10) & 255;
    behind_seq = current;
    start_cycle();
    post_job(waiter_seq);
    start_cycle();
    post_job(behind_seq);
    repeat (SLOTS - 1) commit_and_wait();
    start_cycle();
    fetch_job(1);
    if (lookup_state !== EPOCH_FUTURE) fail("waiter not seen as waiting at its fetch");
    start_cycle();
    drive_lookup(waiter_seq);
    if (lookup_state !== EPOCH_STALLED) fail("waiter with every slot held is not stalled");
    bind_waiting();
    start_cycle();
    fetch_job(1);
    if (lookup_state !== EPOCH_LIVE) fail("job behind the waiter lost its epoch");
    start_cycle();
    admit_step();
    start_cycle();
    admit_step();
    start_cycle();
    free_ray(ray_epochs.size() - 1);
    repeat (8) start_cycle();
    if (epoch_model[behind_seq].live) fail("held epoch did not retire after the job behind");
  endtask

  // The same without a job behind the waiter, which must keep waiting
  task automatic wait_without_stall();
    int waiter_seq;
    waiter_seq = (current + 10) & 255;
    start_cycle();
    post_job(waiter_seq);
    repeat (SLOTS - 1) commit_and_wait();
    start_cycle();
    fetch_job(0);
    repeat (3) begin
      start_cycle();
      drive_lookup(waiter_seq);
      if (lookup_state !== EPOCH_FUTURE) fail("waiter with no job behind it is not waiting");
    end
    jobs.delete(jobs.size() - 1);
    repeat (8) start_cycle();
  endtask

  // Waiter for a future epoch, then one job for the current epoch
  task automatic post_waiter_and_job_behind(int waiter_seq);
    start_cycle();
    post_job(waiter_seq);
    start_cycle();
    post_job(current);
    start_cycle();
    fetch_job(0);
    if (lookup_state !== EPOCH_FUTURE) fail("waiter not seen as waiting at its lookup");
  endtask

  // The waiter is looked up before the commits, and a job for the newest
  // epoch is posted after each of them. No superseded slot may be released
  // before the jobs behind the waiter are looked up.
  task automatic hold_until_lookup();
    int waiter_seq;
    int behind_first;
    int behind_count;
    waiter_seq   = (current + SLOTS) & 255;
    behind_first = current;
    post_waiter_and_job_behind(waiter_seq);
    behind_count = 1;
    for (int take_count = 1; take_count < SLOTS; take_count++) begin
      commit_and_wait();
      repeat (6) start_cycle();
      for (int seq = behind_first; seq != current; seq = (seq + 1) & 255) begin
        if (!epoch_model[seq].live) fail($sformatf("epoch %0d released before its lookups", seq));
      end
      if (take_count < SLOTS - 1) begin
        start_cycle();
        post_job(current);
        behind_count++;
      end
    end
    start_cycle();
    drive_lookup(waiter_seq);
    if (lookup_state !== EPOCH_STALLED) fail("waiter held by jobs not looked up is not stalled");
    bind_waiting();
    repeat (behind_count) begin
      start_cycle();
      fetch_job(0);
      if (lookup_state !== EPOCH_LIVE) fail("job behind the waiter lost its epoch");
    end
    repeat (behind_count) begin
      start_cycle();
      admit_step();
    end
    repeat (8) start_cycle();
    if (epoch_model[behind_first].live) fail("held epochs did not retire after the jobs behind");
  endtask

  // The take of the waiter's own epoch fills the last slot while a job
  // behind holds every superseded one. The waiter must bind, never stall.
  task automatic bind_at_last_slot();
    int waiter_seq;
    waiter_seq = (current + SLOTS - 1) & 255;
    post_waiter_and_job_behind(waiter_seq);
    for (int take_count = 1; take_count < SLOTS; take_count++) begin
      start_cycle();
      commit = 1'b1;
      drive_lookup(waiter_seq);
      if (lookup_state === EPOCH_STALLED) fail("waiter stalled in the cycle of a take");
      do begin
        start_cycle();
        drive_lookup(waiter_seq);
        if (lookup_state === EPOCH_STALLED) fail("waiter stalled by the take of its own epoch");
      end while (staging_busy);
    end
    if (!epoch_model[waiter_seq].live) fail("own epoch of the waiter did not take a slot");
    bind_waiting();
    if (lookup_state !== EPOCH_LIVE) fail("waiter did not bind to its own epoch");
    start_cycle();
    fetch_job(0);
    if (lookup_state !== EPOCH_LIVE) fail("job behind the waiter lost its epoch");
    repeat (2) begin
      start_cycle();
      admit_step();
    end
    repeat (8) start_cycle();
  endtask

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_ptr <= '0;
    end else if (job_fetched) begin
      fetch_ptr <= (fetch_ptr + 16'd1) & 16'(RING_ENTRIES - 1);
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    errors             = 0;
    current            = 0;
    commit_outstanding = 1'b0;
    free_cycles        = 0;
    fetched_total      = 0;
    posted_total       = 0;
    posted_previous    = 0;
    retirements        = 0;
    reported           = 0;
    report_wait        = 0;
    pending_commits    = 0;
    commits_done       = 0;
    two_ready          = 0;
    stalled_lookups    = 0;
    token_next         = 0;
    token_slot         = 0;
    commit_gap         = 0;
    foreach (epoch_model[i]) epoch_model[i] = '{default: 0, scalars: '0};
    foreach (slot_used[i]) slot_used[i] = 1'b0;
    foreach (slot_used_previous[i]) slot_used_previous[i] = 1'b0;
    foreach (eligible_previous[i]) eligible_previous[i] = 1'b0;

    commit          = 1'b0;
    job_fetched     = 1'b0;
    ray_admit       = 1'b0;
    ray_admit_epoch = '0;
    ray_free        = 1'b0;
    ray_free_epoch  = '0;
    job_ref         = 1'b0;
    job_ref_epoch   = '0;
    job_unref       = 1'b0;
    job_unref_epoch = '0;
    lookup_valid    = 1'b0;
    lookup_seq      = '0;
    box_valid       = 1'b0;
    box_index       = '0;
    xform_valid     = 1'b0;
    xform_index     = '0;
    cache_index     = '0;
    ring_log2       = 5'(RING_LOG2);
    ring_tail       = '0;
    staging_write   = 1'b0;
    staging         = random_staging();
    foreach (bank[n]) bank[n] = random_record();
    foreach (copy_known[n]) copy_known[n] = 1'b0;
    foreach (landing[stage]) landing[stage].valid = 1'b0;
    foreach (box_expected[stage]) box_expected[stage] = 1'b0;
    foreach (xform_expected[stage]) xform_expected[stage] = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    bind_while_retiring();
    if (SLOTS >= 3) two_retire_together();
    if (SLOTS >= 3) retire_in_sequence();
    stall_when_held();
    wait_without_stall();
    hold_until_lookup();
    bind_at_last_slot();
    for (int cycle = 0; cycle < CYCLES; cycle++) random_cycle();
    start_cycle();

    $display(
        "commits %0d (pending %0d), retirements %0d, cycles with two eligible %0d, stalled lookups %0d",
        commits_done, pending_commits, retirements, two_ready, stalled_lookups);
    if (commits_done < 100 || pending_commits < 10 || retirements < 50 || stalled_lookups == 0) begin
      fail("too little traffic to cover commits, pending commits, retirements and stalls");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "tb_epoch failed");
    end
    $finish;
  end

endmodule
