// ============================================================================
// tb_rayq.sv : ray queue testbench with memory, epoch and pipeline models
// ============================================================================

module tb_rayq;
  import chf_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam chf_cfg_t CFG = CHF_CFG;
  localparam int RAYS = int'(ray_slots(CFG));
  localparam int GENERAL = int'(CFG.rays);
  // COMMIT response at the commit pulse, token request one cycle later
  localparam int FIRST_RAY_BOUND = 15;
  localparam int JOBS_POSTED = 60;
  localparam int RUN_LIMIT = 200000;
  localparam int RING_LOG2 = 4;
  localparam int RING_SIZE = 1 << RING_LOG2;
  localparam int LOOP_LATENCY = 24;
  localparam int ABORT_SETTLE = 8;
  localparam logic [31:0] RING_BASE = 32'h0001_0000;

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;
  int   seed;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic fail(string message);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                           enable;
  logic          [          15:0] ring_tail;
  logic                           abort_valid;
  logic          [          15:0] abort_index;
  logic          [          15:0] fetch_ptr;
  logic                           job_fetched;
  logic          [           2:0] rd_req_valid;
  logic          [           2:0] rd_req_ready;
  mem_rd_req_t   [           2:0] rd_req;
  logic          [           2:0] rd_beat_valid;
  logic          [           2:0] rd_beat_ready;
  mem_rd_beat_t  [           2:0] rd_beat;
  logic                           lookup_valid;
  seq_t                           lookup_seq;
  epoch_state_e                   lookup_state;
  epoch_t                         lookup_slot;
  rayq_params_t  [MAX_EPOCHS-1:0] params;
  logic                           ray_admit;
  epoch_t                         ray_admit_epoch;
  logic                           job_ref;
  epoch_t                         job_ref_epoch;
  logic                           job_unref;
  epoch_t                         job_unref_epoch;
  logic                           token_request;
  epoch_t                         token_epoch;
  logic                           token_done_valid;
  token_done_t                    token_done;
  logic                           issue_valid;
  issue_t                         issue;
  logic          [           1:0] credit;
  logic                           wake_valid;
  logic          [      RAYS-1:0] wake_mask;
  logic                           writeback_valid;
  writeback_t                     writeback;
  logic                           admit_valid;
  admit_t                         admit;
  logic                           job_start_valid;
  job_start_t                     job_start;
  logic                           job_admitted_valid;
  job_admitted_t                  job_admitted;
  logic                           job_abort_valid;
  completion_t                    job_abort;
  logic                           job_complete;
  logic                           slot_free_valid;
  slot_t                          slot_free;
  err_vec_t                       error;
  rayq_stat_t                     stat;
  logic                           idle;

  chf_rayq #(
      .CFG(CFG)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .enable_i            (enable),
      .ring_base_i         (RING_BASE),
      .ring_log2_i         (5'(RING_LOG2)),
      .ring_tail_i         (ring_tail),
      .abort_valid_i       (abort_valid),
      .abort_index_i       (abort_index),
      .fetch_ptr_o         (fetch_ptr),
      .job_fetched_o       (job_fetched),
      .rd_req_valid_o      (rd_req_valid),
      .rd_req_ready_i      (rd_req_ready),
      .rd_req_o            (rd_req),
      .rd_beat_valid_i     (rd_beat_valid),
      .rd_beat_ready_o     (rd_beat_ready),
      .rd_beat_i           (rd_beat),
      .lookup_valid_o      (lookup_valid),
      .lookup_seq_o        (lookup_seq),
      .lookup_state_i      (lookup_state),
      .lookup_slot_i       (lookup_slot),
      .params_i            (params),
      .ray_admit_o         (ray_admit),
      .ray_admit_epoch_o   (ray_admit_epoch),
      .job_ref_o           (job_ref),
      .job_ref_epoch_o     (job_ref_epoch),
      .job_unref_o         (job_unref),
      .job_unref_epoch_o   (job_unref_epoch),
      .token_request_i     (token_request),
      .token_epoch_i       (token_epoch),
      .token_done_valid_i  (token_done_valid),
      .token_done_i        (token_done),
      .issue_valid_o       (issue_valid),
      .issue_o             (issue),
      .credit_i            (credit),
      .wake_valid_i        (wake_valid),
      .wake_mask_i         (wake_mask),
      .writeback_valid_i   (writeback_valid),
      .writeback_i         (writeback),
      .admit_valid_o       (admit_valid),
      .admit_o             (admit),
      .job_start_valid_o   (job_start_valid),
      .job_start_o         (job_start),
      .job_admitted_valid_o(job_admitted_valid),
      .job_admitted_o      (job_admitted),
      .job_abort_valid_o   (job_abort_valid),
      .job_abort_o         (job_abort),
      .job_complete_i      (job_complete),
      .slot_free_valid_i   (slot_free_valid),
      .slot_free_i         (slot_free),
      .error_o             (error),
      .stat_o              (stat),
      .idle_o              (idle)
  );

  // ==========================================================================
  // Memory image
  // ==========================================================================

  logic [DATA_W-1:0] memory  [logic [26:0]];
  bit                bad_line[logic [26:0]];

  function automatic logic [DATA_W-1:0] read_line(logic [31:0] addr);
    if (memory.exists(addr[31:5])) return memory[addr[31:5]];
    return '0;
  endfunction

  function automatic bit line_error(logic [31:0] addr);
    return bad_line.exists(addr[31:5]);
  endfunction

  // ==========================================================================
  // Epoch model
  // ==========================================================================

  typedef struct {
    bit         live;
    logic [7:0] seq;
    bit         superseded;
    int         unfetched;
    int         refs;
    int         inst_count;
    int         admits;
  } epoch_model_t;

  epoch_model_t       epochs            [MAX_EPOCHS];
  logic         [7:0] current_seq;
  bit                 tokens_busy;
  int                 commits;
  int                 retirements;
  bit                 want_commit;
  epoch_t             model_token_epoch;

  // A future epoch reads as stalled while every slot is held by the jobs
  // still unfetched, apart from the cycle of a fetch pulse
  always_comb begin
    int held;
    held = 0;
    for (int e = 0; e < int'(CFG.epoch_slots); e++) begin
      if (epochs[e].live && (!epochs[e].superseded || epochs[e].unfetched > 0)) held++;
    end
    lookup_state = EPOCH_RETIRED;
    lookup_slot  = '0;
    if (8'(lookup_seq - current_seq) >= 8'd1 && 8'(lookup_seq - current_seq) <= 8'd127) begin
      lookup_state = (held == int'(CFG.epoch_slots) && !job_fetched) ? EPOCH_STALLED : EPOCH_FUTURE;
    end
    for (int e = 0; e < int'(CFG.epoch_slots); e++) begin
      if (epochs[e].live && epochs[e].seq == lookup_seq) begin
        lookup_state = EPOCH_LIVE;
        lookup_slot  = epoch_t'(e);
      end
    end
    params = '0;
    for (int e = 0; e < int'(CFG.epoch_slots); e++) begin
      params[e].live       = epochs[e].live;
      params[e].inst_count = 5'(epochs[e].inst_count);
    end
  end

  // ==========================================================================
  // Jobs
  // ==========================================================================

  typedef struct {
    int          ring_index;
    logic [31:0] ray_base;
    logic [31:0] list_base;
    logic [31:0] result_base;
    int          count;
    logic [7:0]  seq;
    bit          desc_error;
    bit          aborted;
    int          abort_cycle;
    bit          started;
    bit          bound;
    epoch_t      epoch;
    bit          closed;
    int          admitted;
    int          freed;
    int          next_index;
    job_status_e code;
  } job_model_t;

  job_model_t jobs           [              $];
  int         ring_post      [      RING_SIZE];
  int         slot_job       [MAX_COMPLETIONS];
  int         most_in_flight;
  int         posted;
  int         head_post;
  int         start_post;
  int         completed;
  int         ray_region;

  // Rays are built so that the admission checks have a known outcome
  task automatic post_job(logic [7:0] seq, int count = -1);
    job_model_t job;
    job_desc_t  desc;
    int         index;
    job.ring_index = posted % RING_SIZE;
    job.ray_base = 32'h1000_0000 + 32'(ray_region) * 32'h2_0000 + 32'($urandom_range(127, 0) * 32);
    job.list_base = 32'h2000_0000 + 32'(ray_region) * 32'h2_0000 + 32'($urandom_range(127, 0) * 32);
    job.result_base = 32'h3000_0000 + 32'(posted) * 32'h1000;
    ray_region++;
    case (posted >= 2 && posted <= 4 ? 1 : $urandom_range(
        9, 0
    ))
      0: job.count = 0;
      1, 2: job.count = $urandom_range(300, 100);
      default: job.count = $urandom_range(40, 1);
    endcase
    job.seq = seq;
    if (count >= 0) job.count = count;
    job.desc_error = (posted >= 2 && posted <= 4) || count >= 0 ? 1'b0 : chance(4);
    job.aborted = 1'b0;
    job.started = 1'b0;
    job.bound = 1'b0;
    job.closed = 1'b0;
    job.admitted = 0;
    job.freed = 0;
    job.next_index = 0;
    job.code = JOB_OK;

    desc = '0;
    desc.ray_base = job.ray_base;
    desc.list_base = job.list_base;
    desc.result_base = job.result_base;
    desc.ray_count = 32'(job.count);
    desc.epoch_seq = seq;
    desc.tag = 16'(posted);
    memory[27'((RING_BASE+32'(job.ring_index*32))>>5)] = DATA_W'(desc);
    if (job.desc_error) bad_line[27'((RING_BASE+32'(job.ring_index*32))>>5)] = 1'b1;
    else if (bad_line.exists(27'((RING_BASE + 32'(job.ring_index * 32)) >> 5))) begin
      bad_line.delete(27'((RING_BASE + 32'(job.ring_index * 32)) >> 5));
    end

    for (index = 0; index < job.count; index++) begin
      ray_record_t ray;
      cand_list_t list;
      logic [31:0] ray_addr;
      logic [31:0] list_addr;
      ray_addr = job.ray_base + 32'(index * 32);
      list_addr = job.list_base + 32'(index * 32);
      ray = '0;
      ray.origin_x = $urandom;
      ray.origin_y = $urandom;
      ray.origin_z = $urandom;
      ray.dir_x = 16'($urandom);
      ray.dir_y = 16'($urandom);
      ray.dir_z = 16'($urandom);
      ray.tmin = 32'($urandom_range(1 << 20, 0));
      ray.tmax = chance(5) ? ray.tmin - 32'($urandom_range(5, 0)) :
          ray.tmin + 32'($urandom_range(1 << 22, 1));
      ray.id = $urandom;
      list = '0;
      list.reserved = 184'({6{$urandom}});
      list.count = chance(3) ? 8'($urandom_range(255, 9)) : 8'($urandom_range(8, 0));
      for (int c = 0; c < CANDS; c++) begin
        list.index[c] = chance(2) ? 8'($urandom_range(255, 16)) : 8'($urandom_range(3, 0));
      end
      memory[ray_addr[31:5]]  = DATA_W'(ray);
      memory[list_addr[31:5]] = DATA_W'(list);
      if (chance(2)) bad_line[ray_addr[31:5]] = 1'b1;
      if (chance(2)) bad_line[list_addr[31:5]] = 1'b1;
    end
    jobs.push_back(job);
    ring_post[job.ring_index] = posted;
    posted++;
  endtask

  // ==========================================================================
  // Read port model
  // ==========================================================================

  typedef struct {
    logic [31:0] addr;
    int          beats;
    int          sent;
    logic [7:0]  tag;
    int          due;
  } read_t;

  read_t reads[3][$];

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_req_ready  <= '0;
      rd_beat_valid <= '0;
      for (int s = 0; s < 3; s++) reads[s].delete();
    end else begin
      for (int s = 0; s < 3; s++) begin
        if (rd_req_valid[s] && rd_req_ready[s]) begin
          read_t request;
          request.addr  = rd_req[s].addr;
          request.beats = int'(rd_req[s].beats_minus_one) + 1;
          request.sent  = 0;
          request.tag   = rd_req[s].tag;
          request.due   = cycle + $urandom_range(40, 3);
          if (request.addr[4:0] != 0) fail("read request not aligned");
          if (13'(request.addr[11:0]) + 13'(request.beats * 32) > 13'd4096) begin
            fail("prefetch request crosses 4 KB");
          end
          if (s == RD_DESC && request.beats != 1) fail("descriptor read is not one beat");
          if (s != RD_DESC && request.beats > 8) fail("prefetch burst above 8 beats");
          reads[s].push_back(request);
        end
        rd_req_ready[s]  <= chance(70);
        rd_beat_valid[s] <= 1'b0;
        if (!rd_beat_ready[s]) fail("ray queue refused a read beat");
        if (chance(70)) begin
          int ready_list[$];
          ready_list.delete();
          foreach (reads[s][i]) if (reads[s][i].due <= cycle) ready_list.push_back(i);
          if (ready_list.size() != 0) begin
            int          pick;
            logic [31:0] addr;
            pick = ready_list[$urandom_range(ready_list.size()-1, 0)];
            addr = reads[s][pick].addr + 32'(reads[s][pick].sent * 32);
            rd_beat_valid[s] <= 1'b1;
            rd_beat[s].data  <= read_line(addr);
            rd_beat[s].tag   <= reads[s][pick].tag;
            rd_beat[s].beat  <= 5'(reads[s][pick].sent);
            rd_beat[s].last  <= reads[s][pick].sent + 1 == reads[s][pick].beats;
            rd_beat[s].error <= line_error(addr);
            reads[s][pick].sent++;
            if (reads[s][pick].sent == reads[s][pick].beats) reads[s].delete(pick);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Ray slot model
  // ==========================================================================

  typedef enum int {
    MODEL_FREE,
    MODEL_READY,
    MODEL_FLIGHT,
    MODEL_PARKED,
    MODEL_DONE
  } model_state_e;

  typedef struct {
    model_state_e state;
    int           post;
    int           index;
    epoch_t       epoch;
    ray_record_t  ray;
    cand_list_t   list;
    bit           finish;
    ray_status_e  status;
    bit           first;
    logic [31:0]  t;
    logic [7:0]   pending;
    int           issue_cycle;
    bit           wake_flag;
    int           last_wake;
    bit           maybe_ready;
  } ray_model_t;

  ray_model_t slots         [RAYS];
  int         admitted_rays;
  int         finished_rays;
  int         issues        [   4];
  int         parks;
  int         max_busy;
  int         busy_slots;
  int         busy_general;
  int         max_general;
  int         first_rays;

  function automatic ray_status_e admission_status(ray_model_t ray, logic [31:0] ray_addr,
                                                   logic [31:0] list_addr, int inst_count);
    bit bad;
    if (line_error(ray_addr) || line_error(list_addr)) return RAY_MEM_ERROR;
    bad = ray.list.count > 8;
    for (int c = 0; c < CANDS; c++) begin
      if (c < int'(ray.list.count) && int'(ray.list.index[c]) >= inst_count) bad = 1'b1;
    end
    if (bad) return RAY_BAD_LIST;
    if (ray.ray.tmin >= ray.ray.tmax) return RAY_EMPTY;
    return RAY_LIT;
  endfunction

  // ==========================================================================
  // Job reports and admission
  // ==========================================================================

  int bad_list_rays;
  int codes[6];
  int stalled_jobs;
  int stall_post;
  int late_aborts;
  int retired_jobs;

  always @(posedge clk) begin
    if (rst_n) begin
      if (job_start_valid) begin
        int post;
        post = start_post;
        if (post >= posted) begin
          fail("job start with no job posted");
        end else begin
          if (jobs[post].ring_index * 32 + 28 + int'(RING_BASE) != int'(job_start.status_addr)) begin
            fail($sformatf("job %0d status address %h", post, job_start.status_addr));
          end
          if (!jobs[post].desc_error && job_start.result_base != jobs[post].result_base) begin
            fail($sformatf("job %0d result base %h", post, job_start.result_base));
          end
          jobs[post].started = 1'b1;
          slot_job[job_start.completion] = post;
          if (post + 1 - head_post > CFG.completions) begin
            fail($sformatf("%0d jobs in flight", post + 1 - head_post));
          end
          if (post + 1 - head_post > most_in_flight) most_in_flight = post + 1 - head_post;
          if (job_ref) begin
            if (jobs[post].desc_error || jobs[post].aborted) fail("failed job took a reference");
            if (!epochs[job_ref_epoch].live || epochs[job_ref_epoch].seq != jobs[post].seq) begin
              fail($sformatf(
                   "job %0d bound to epoch slot %0d of sequence %0d",
                   post,
                   job_ref_epoch,
                   epochs[job_ref_epoch].seq
                   ));
            end
            jobs[post].bound = 1'b1;
            jobs[post].epoch = job_ref_epoch;
          end
        end
        start_post++;
      end else if (job_ref) begin
        fail("reference without a job start");
      end

      if (admit_valid) begin
        int          post;
        logic [31:0] ray_addr;
        logic [31:0] list_addr;
        post = slot_job[admit.completion];
        if (slots[admit.slot].state != MODEL_FREE)
          fail($sformatf("admit into busy slot %0d", admit.slot));
        if (!jobs[post].bound) fail("admit for a job that is not bound");
        if (jobs[post].closed) fail("admit after job admitted");
        if (int'(admit.index) != jobs[post].next_index) begin
          fail($sformatf(
               "job %0d admitted ray %0d, expected %0d", post, admit.index, jobs[post].next_index));
        end
        if (admit.epoch != jobs[post].epoch) fail("admit epoch differs from the job's");

        // The first ray under an epoch takes that epoch slot's reserved slot,
        // every other ray a general slot in ring order
        if (epochs[admit.epoch].admits == 0) begin
          if (int'(admit.slot) != GENERAL + int'(admit.epoch)) begin
            fail($sformatf("first ray of epoch slot %0d in slot %0d", admit.epoch, admit.slot));
          end
          first_rays++;
        end else if (int'(admit.slot) >= GENERAL) begin
          fail($sformatf("ray %0d of job %0d in reserved slot %0d", admit.index, post, admit.slot));
        end else begin
          for (int p = head_post; p < post; p++) begin
            if (!jobs[p].closed) fail($sformatf("job %0d admitted ahead of job %0d", post, p));
          end
        end
        epochs[admit.epoch].admits++;
        if (int'(admit.slot) < GENERAL) begin
          busy_general++;
          if (busy_general > max_general) max_general = busy_general;
        end
        if (!ray_admit || ray_admit_epoch != admit.epoch) fail("epoch admit pulse missing");
        ray_addr = jobs[post].ray_base + 32'(admit.index * 32);
        list_addr = jobs[post].list_base + 32'(admit.index * 32);
        slots[admit.slot].state = MODEL_READY;
        slots[admit.slot].post = post;
        slots[admit.slot].index = int'(admit.index);
        slots[admit.slot].epoch = admit.epoch;
        slots[admit.slot].ray = ray_record_t'(read_line(ray_addr));
        slots[admit.slot].list = cand_list_t'(read_line(list_addr));
        slots[admit.slot].status = admission_status(slots[admit.slot], ray_addr, list_addr,
                                                    epochs[admit.epoch].inst_count);
        slots[admit.slot].finish = slots[admit.slot].status != RAY_LIT;
        slots[admit.slot].first = 1'b1;
        slots[admit.slot].t = line_error(ray_addr) ? '0 : slots[admit.slot].ray.tmin;
        slots[admit.slot].pending = '0;
        if (slots[admit.slot].status == RAY_BAD_LIST) bad_list_rays++;
        jobs[post].next_index++;
        jobs[post].admitted++;
        epochs[admit.epoch].refs++;
        admitted_rays++;
        busy_slots++;
        if (busy_slots > max_busy) max_busy = busy_slots;
      end else if (ray_admit) begin
        fail("epoch admit pulse without an admission");
      end

      if (job_admitted_valid) begin
        int post;
        post = slot_job[job_admitted.completion];
        if (jobs[post].closed) fail("job admitted twice");
        jobs[post].closed = 1'b1;
        if (int'(job_admitted.admitted) != jobs[post].admitted)
          fail($sformatf(
               "job %0d admitted count %0d, expected %0d of %0d",
               post,
               job_admitted.admitted,
               jobs[post].admitted,
               jobs[post].count
               ));
        if (jobs[post].desc_error) begin
          if (job_admitted.code != JOB_DESC_ERROR)
            fail($sformatf("job %0d code %0d, expected DESC_ERROR", post, job_admitted.code));
        end else if (job_admitted.code == JOB_EPOCH_RETIRED) begin
          retired_jobs++;
          if (jobs[post].bound) fail("bound job reported a retired epoch");
        end else if (job_admitted.code == JOB_EPOCH_STALLED) begin
          stalled_jobs++;
          if (post != stall_post) fail($sformatf("job %0d stalled unexpectedly", post));
          if (jobs[post].bound) fail("bound job reported a stall");
        end else if (job_admitted.code == JOB_ABORTED) begin
          if (!jobs[post].aborted) fail($sformatf("job %0d aborted without an abort", post));
        end else if (job_admitted.code == JOB_OK) begin
          if (jobs[post].admitted != jobs[post].count)
            fail($sformatf("job %0d closed early", post));
        end else begin
          fail("unexpected job code");
        end
        if (job_unref != jobs[post].bound) fail("reference drop does not match the binding");
        if (job_unref && job_unref_epoch != jobs[post].epoch)
          fail("reference dropped on wrong epoch");
        jobs[post].code = job_status_e'(job_admitted.code);
        codes[int'(job_admitted.code)]++;
      end else if (job_unref) begin
        fail("reference drop without job admitted");
      end

      if (job_abort_valid) begin
        int post;
        late_aborts++;
        post = slot_job[job_abort];
        if (!jobs[post].closed || !jobs[post].aborted)
          fail($sformatf(
               "job %0d abort before job admitted (closed %0d aborted %0d entry %0d head %0d)",
               post,
               jobs[post].closed,
               jobs[post].aborted,
               job_abort,
               head_post
               ));
      end

      if (error[ERR_BAD_LIST]) bad_list_rays--;
      if (error[ERR_EPOCH_RETIRED]) retired_jobs--;
      if (error[ERR_EPOCH_STALLED]) stalled_jobs--;
      if ((error & ~(err_vec_t'(1) << ERR_BAD_LIST) & ~(err_vec_t'(1) << ERR_EPOCH_RETIRED) &
           ~(err_vec_t'(1) << ERR_EPOCH_STALLED)) != 0) begin
        fail("unexpected error bit");
      end
    end
  end

  // ==========================================================================
  // Step pipeline model
  // ==========================================================================

  typedef struct {
    issue_t record;
    int     due;
  } flight_t;

  typedef struct {
    int due;
    int slot;
  } event_t;

  flight_t pipe           [$];
  event_t  wakes          [$];
  event_t  frees          [$];
  int      credit_owed    [$];
  int      credits_out;
  int      tokens_seen;
  int      token_next;
  int      spurious_wakes;

  task automatic check_issue(issue_t record);
    ray_model_t ray;
    int         slot;
    slot = int'(record.side.slot);
    ray  = slots[slot];
    if (ray.state != MODEL_READY && !(ray.state == MODEL_PARKED && ray.maybe_ready)) begin
      fail($sformatf(
           "issue of slot %0d in model state %0d, job %0d aborted %0d at %0d, issued %0d",
           slot,
           ray.state,
           ray.post,
           jobs[ray.post].aborted,
           jobs[ray.post].abort_cycle,
           ray.issue_cycle
           ));
    end
    if (tokens_busy && record.side.epoch == model_token_epoch) fail("ray issued before its tokens");
    if (record.side.epoch != ray.epoch) fail("issue epoch wrong");
    if (record.side.first_step != ray.first)
      fail($sformatf("slot %0d first step flag wrong", slot));
    if (record.side.t != ray.t)
      fail($sformatf("slot %0d issued at t %h, expected %h", slot, record.side.t, ray.t));
    if (record.side.tmax != ray.ray.tmax) fail("issue tmax wrong");
    if (ray.finish) begin
      if (record.side.kind != PASS_FINISH || record.side.finish_status != 8'(ray.status)) begin
        fail($sformatf(
             "slot %0d kind %0d status %0d, expected FINISH %0d",
             slot,
             record.side.kind,
             record.side.finish_status,
             ray.status
             ));
      end
    end else if (jobs[ray.post].aborted && cycle > jobs[ray.post].abort_cycle + ABORT_SETTLE) begin
      if (record.side.kind != PASS_FINISH || record.side.finish_status != 8'(RAY_ABORTED)) begin
        fail($sformatf("slot %0d of an aborted job issued as kind %0d", slot, record.side.kind));
      end
    end else if (record.side.kind == PASS_FINISH) begin
      if (!jobs[ray.post].aborted || record.side.finish_status != 8'(RAY_ABORTED)) begin
        fail($sformatf("slot %0d finished without cause", slot));
      end
    end else begin
      if (ray.pending != 0) begin
        if (record.side.kind != PASS_REPLAY || record.side.group_mask != ray.pending) begin
          fail($sformatf(
               "slot %0d replay kind %0d mask %h, expected %h",
               slot,
               record.side.kind,
               record.side.group_mask,
               ray.pending
               ));
        end
      end else if (record.side.kind != PASS_STEP) begin
        fail($sformatf("slot %0d kind %0d, expected STEP", slot, record.side.kind));
      end
      if (record.origin_x != ray.ray.origin_x || record.origin_y != ray.ray.origin_y ||
          record.origin_z != ray.ray.origin_z || record.dir_x != ray.ray.dir_x ||
          record.dir_y != ray.ray.dir_y || record.dir_z != ray.ray.dir_z) begin
        fail($sformatf("slot %0d ray fields wrong", slot));
      end
      if (record.count != ray.list.count[3:0]) fail("issue count wrong");
      for (int c = 0; c < CANDS; c++) begin
        if (c < int'(ray.list.count) && record.inst[c] != ray.list.index[c][3:0]) begin
          fail("issue instance wrong");
        end
      end
    end
    slots[slot].state       = MODEL_FLIGHT;
    slots[slot].issue_cycle = cycle;
    slots[slot].wake_flag   = 1'b0;
    slots[slot].maybe_ready = 1'b0;
    if (chance(20)) wakes.push_back('{cycle + $urandom_range(40, 1), slot});
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      credit           <= '0;
      writeback_valid  <= 1'b0;
      token_done_valid <= 1'b0;
      wake_valid       <= 1'b0;
      wake_mask        <= '0;
      slot_free_valid  <= 1'b0;
      pipe.delete();
      credit_owed.delete();
      credits_out = 0;
    end else begin
      // Issue
      if (issue_valid) begin
        flight_t flight;
        credits_out += 2;
        if (credits_out > int'(CFG.pass_fifo_depth)) fail("credits overdrawn");
        credit_owed.push_back(cycle + $urandom_range(chance(10) ? 60 : 6, 2));
        credit_owed.push_back(cycle + $urandom_range(chance(10) ? 60 : 8, 3));
        if (issue.side.kind == PASS_TOKEN) begin
          if (!tokens_busy || issue.side.epoch != model_token_epoch) fail("token with no commit");
          if (int'(issue.side.token_index) != tokens_seen) fail("token index out of order");
          tokens_seen++;
        end else begin
          check_issue(issue);
          issues[issue.side.kind]++;
        end
        flight.record = issue;
        flight.due    = cycle + LOOP_LATENCY;
        pipe.push_back(flight);
      end

      // Credits, at most two a cycle
      begin
        int returned;
        returned = 0;
        for (int i = 0; i < credit_owed.size() && returned < 2; i++) begin
          if (credit_owed[i] <= cycle) begin
            credit_owed.delete(i);
            i--;
            returned++;
          end
        end
        credit <= 2'(returned);
        credits_out -= returned;
      end

      // Wake-ups, with a few spurious ones, then the write-back that meets them
      begin
        logic [RAYS-1:0] mask;
        int              back_slot;
        mask = '0;
        for (int i = 0; i < wakes.size(); i++) begin
          if (wakes[i].due <= cycle) begin
            mask[wakes[i].slot] = 1'b1;
            wakes.delete(i);
            i--;
          end
        end
        if (chance(3)) begin
          mask[$urandom_range(RAYS-1, 0)] = 1'b1;
          spurious_wakes++;
        end
        wake_valid <= mask != '0;
        wake_mask  <= mask;

        back_slot = -1;
        writeback_valid  <= 1'b0;
        token_done_valid <= 1'b0;
        if (pipe.size() != 0 && pipe[0].due <= cycle) begin
          flight_t flight;
          flight = pipe.pop_front();
          if (flight.record.side.kind == PASS_TOKEN) begin
            token_done_valid <= 1'b1;
            token_done.epoch <= flight.record.side.epoch;
            token_done.index <= flight.record.side.token_index;
            token_done.last  <= flight.record.side.token_index == 4'd15;
          end else begin
            writeback_t result;
            back_slot   = int'(flight.record.side.slot);
            result      = '0;
            result.slot = flight.record.side.slot;
            result.t    = flight.record.side.t;
            if (flight.record.side.kind == PASS_FINISH || chance(12)) begin
              result.action = WB_DONE;
              slots[back_slot].state = MODEL_DONE;
              // Slow frees early on fill every slot
              frees.push_back('{
                              cycle
                              + (
                              cycle
                              < 4000 ?
                              $urandom_range(900, 200)
                              : $urandom_range(
                                  chance(20) ? 300 : 30, 2
                              )
                              ),
                              back_slot});
            end else begin
              logic [7:0] pending;
              pending = 8'($urandom_range(255, 1));
              case ($urandom_range(
                  9, 0
              ))
                0, 1: begin
                  result.action = WB_REPLAY;
                  result.pending = pending;
                  slots[back_slot].pending = pending;
                  slots[back_slot].state = MODEL_READY;
                end
                2, 3: begin
                  result.action = WB_PARK;
                  result.pending = pending;
                  slots[back_slot].pending = pending;
                  parks++;
                  if (slots[back_slot].wake_flag || mask[back_slot] ||
                      (jobs[slots[back_slot].post].aborted &&
                       cycle >= jobs[slots[back_slot].post].abort_cycle + 2)) begin
                    slots[back_slot].state = MODEL_READY;
                  end else begin
                    // A wake-up just before the issue was seen may have met the slot in flight
                    slots[back_slot].state = MODEL_PARKED;
                    slots[back_slot].maybe_ready = slots[back_slot].last_wake >=
                        slots[back_slot].issue_cycle - 6;
                    wakes.push_back('{cycle + $urandom_range(80, 1), back_slot});
                  end
                end
                default: begin
                  result.action = WB_READY;
                  result.t = flight.record.side.t + 32'($urandom_range(5000, 0));
                  result.step_done = 1'b1;
                  slots[back_slot].t = result.t;
                  slots[back_slot].first = 1'b0;
                  slots[back_slot].pending = '0;
                  slots[back_slot].state = MODEL_READY;
                end
              endcase
            end
            slots[back_slot].wake_flag = 1'b0;
            writeback_valid <= 1'b1;
            writeback       <= result;
          end
        end

        for (int s = 0; s < RAYS; s++) begin
          if (mask[s]) slots[s].last_wake = cycle;
          if (mask[s] && s != back_slot) begin
            if (slots[s].state == MODEL_PARKED) slots[s].state = MODEL_READY;
            if (slots[s].state == MODEL_FLIGHT) slots[s].wake_flag = 1'b1;
          end
        end
      end

      // Slot frees, one a cycle
      slot_free_valid <= 1'b0;
      for (int i = 0; i < frees.size() && !hold_frees; i++) begin
        if (frees[i].due <= cycle) begin
          int slot;
          slot = frees[i].slot;
          frees.delete(i);
          slot_free_valid <= 1'b1;
          slot_free       <= slot_t'(slot);
          slots[slot].state = MODEL_FREE;
          jobs[slots[slot].post].freed++;
          epochs[slots[slot].epoch].refs--;
          finished_rays++;
          busy_slots--;
          if (slot < GENERAL) busy_general--;
          break;
        end
      end
    end
  end

  // Parked rays of an aborted job become ready
  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < RAYS; s++) begin
        if (slots[s].state == MODEL_PARKED && jobs[slots[s].post].aborted &&
            cycle > jobs[slots[s].post].abort_cycle + 2) begin
          slots[s].state = MODEL_READY;
        end

        // The scheduler's own slot state, read here because a woken ray may
        // otherwise wait for a fill's wake-up and still pass every other check
        if (slots[s].state != MODEL_FREE && jobs[slots[s].post].aborted &&
            cycle > jobs[slots[s].post].abort_cycle + ABORT_SETTLE &&
            u_dut.u_sched.state_q[s] == 3'd3) begin
          fail($sformatf("slot %0d of aborted job %0d still parked", s, slots[s].post));
        end
      end
    end
  end

  // ==========================================================================
  // Completion, ring and epochs
  // ==========================================================================

  int complete_wait;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_complete <= 1'b0;
      complete_wait = 0;
    end else begin
      job_complete <= 1'b0;
      if (head_post < start_post && jobs[head_post].closed &&
          jobs[head_post].freed == jobs[head_post].admitted && !job_complete) begin
        complete_wait++;
        if (complete_wait > 3) begin
          job_complete <= 1'b1;
          head_post++;
          completed++;
          complete_wait = 0;
        end
      end
    end
  end

  // Commit, reference counts and retirement, as the epoch unit does them
  task automatic commit_epoch();
    int slot;
    slot = -1;
    for (int e = int'(CFG.epoch_slots) - 1; e >= 0; e--) if (!epochs[e].live) slot = e;
    if (slot < 0) return;
    for (int e = 0; e < int'(CFG.epoch_slots); e++) begin
      if (epochs[e].live && !epochs[e].superseded) begin
        epochs[e].superseded = 1'b1;
        // A fetch reported in this cycle is not yet in the fetch pointer
        epochs[e].unfetched  = (int'(ring_tail) - int'(fetch_ptr)) & (RING_SIZE - 1);
        if (job_fetched && epochs[e].unfetched > 0) epochs[e].unfetched--;
      end
    end
    current_seq             = current_seq + 8'd1;
    epochs[slot].live       = 1'b1;
    epochs[slot].seq        = current_seq;
    epochs[slot].superseded = 1'b0;
    epochs[slot].unfetched  = 0;
    epochs[slot].refs       = 0;
    epochs[slot].admits     = 0;
    epochs[slot].inst_count = $urandom_range(16, 2);
    token_request <= 1'b1;
    token_epoch   <= epoch_t'(slot);
    model_token_epoch = epoch_t'(slot);
    tokens_busy       = 1'b1;
    tokens_seen       = 0;
    commits++;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      token_request <= 1'b0;
      token_epoch   <= '0;
    end else begin
      token_request <= 1'b0;
      if (job_fetched) begin
        for (int e = 0; e < int'(CFG.epoch_slots); e++) begin
          if (epochs[e].superseded && epochs[e].unfetched > 0) epochs[e].unfetched--;
        end
      end
      if (job_ref) epochs[job_ref_epoch].refs++;
      if (token_request) request_cycle = cycle;
      if (job_unref) epochs[job_unref_epoch].refs--;
      if (token_done_valid && token_done.last) tokens_busy = 1'b0;
      for (int e = 0; e < int'(CFG.epoch_slots); e++) begin
        if (epochs[e].refs < 0) fail($sformatf("epoch slot %0d reference count below zero", e));
        if (epochs[e].live && epochs[e].superseded && epochs[e].unfetched == 0 &&
            epochs[e].refs == 0) begin
          epochs[e].live = 1'b0;
          retirements++;
        end
      end
      if (!tokens_busy && (want_commit || (!directed && chance(
              1
          ) && commits < 12 && completed < JOBS_POSTED))) begin
        commit_epoch();
        want_commit = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Directed cases
  // ==========================================================================

  bit hold_frees;
  bit directed;
  int request_cycle;
  int first_wait_commit;
  int first_wait_bound;

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic post_now(logic [7:0] seq, int count);
    post_job(seq, count);
    ring_tail <= 16'(posted % RING_SIZE);
  endtask

  // Every general slot holds a ray of a long job that still has rays to
  // admit. A job for the next epoch is fetched and waits, and the commit of
  // that epoch must admit its ray 0 at once. Then an epoch is committed with
  // no job, and a job posted for it must also start without a general slot.
  task automatic commit_ahead();
    int old_post;
    int new_post;
    int late_post;
    int timeout;
    directed   = 1'b1;
    hold_frees = 1'b1;
    old_post   = posted;
    post_now(current_seq, GENERAL + 200);
    for (timeout = 0; timeout < 20000 && busy_general < GENERAL; timeout++) @(posedge clk);
    if (busy_general < GENERAL) fail("general slots did not fill");

    new_post = posted;
    post_now(current_seq + 8'd1, 6);
    wait_cycles(200);
    if (jobs[new_post].started) fail("job for a future epoch started before its commit");
    want_commit = 1'b1;
    @(posedge clk);
    while (want_commit) @(posedge clk);
    for (timeout = 0; timeout < 200 && jobs[new_post].admitted == 0; timeout++) @(posedge clk);
    first_wait_commit = cycle - request_cycle;
    if (jobs[new_post].admitted == 0) fail("first ray of the new epoch not admitted");
    else if (first_wait_commit > FIRST_RAY_BOUND) begin
      fail($sformatf(
           "first ray of the new epoch admitted %0d cycles after the token request",
           first_wait_commit
           ));
    end
    if (jobs[old_post].closed) fail("old job finished admission before the commit case");
    if (jobs[new_post].admitted != 1) fail("new job admitted more than its first ray");

    // Let the tokens finish, then commit an epoch that no posted job names.
    // That needs a third epoch slot, because the old epoch holds rays.
    wait_cycles(40);
    if (CFG.epoch_slots < 3) begin
      hold_frees = 1'b0;
      directed   = 1'b0;
      return;
    end
    want_commit = 1'b1;
    @(posedge clk);
    while (want_commit) @(posedge clk);
    wait_cycles(40);
    late_post = posted;
    post_now(current_seq, 4);
    for (timeout = 0; timeout < 400 && !jobs[late_post].started; timeout++) @(posedge clk);
    request_cycle = cycle;
    if (busy_general != GENERAL) fail("a general slot was freed during the directed cases");
    for (timeout = 0; timeout < 400 && jobs[late_post].admitted == 0; timeout++) @(posedge clk);
    first_wait_bound = cycle - request_cycle;
    // Frees are held, so only the reserved slot can take this ray
    if (jobs[late_post].admitted == 0)
      fail("first ray of a job bound to a fresh epoch not admitted");
    if (jobs[old_post].closed) fail("old job finished admission before the bound case");

    hold_frees = 1'b0;
    directed   = 1'b0;
  endtask

  // With fetch stopped, a job for a far epoch is posted with a job behind it,
  // and commits fill every slot with an epoch that the job behind holds. The
  // waiter must fail as stalled, and the job behind must bind and complete.
  task automatic stall_behind_waiter();
    int behind_post;
    int timeout;
    directed = 1'b1;
    enable <= 1'b0;
    @(posedge clk);
    stall_post  = posted;
    behind_post = posted + 1;
    post_now(current_seq + 8'd10, 5);
    post_now(current_seq, 3);
    // The commit model reads RING_TAIL on the next edge
    @(posedge clk);
    repeat (int'(CFG.epoch_slots) - 1) begin
      while (tokens_busy) @(posedge clk);
      want_commit = 1'b1;
      @(posedge clk);
      while (want_commit) @(posedge clk);
    end
    while (tokens_busy) @(posedge clk);
    foreach (epochs[e]) begin
      if (e < int'(CFG.epoch_slots) && !epochs[e].live) fail("stall case left a slot free");
    end
    request_cycle = cycle;
    enable <= 1'b1;
    for (timeout = 0; timeout < 2000 && !jobs[stall_post].closed; timeout++) @(posedge clk);
    if (!jobs[stall_post].closed) fail("waiter with every slot held did not close");
    else if (jobs[stall_post].code != JOB_EPOCH_STALLED) fail("waiter did not fail as stalled");
    stall_wait = cycle - request_cycle;
    for (timeout = 0; timeout < 5000 && completed < posted; timeout++) @(posedge clk);
    if (jobs[behind_post].code != JOB_OK || jobs[behind_post].admitted != 3) begin
      fail("job behind the stalled waiter did not complete");
    end
    directed = 1'b0;
  endtask

  task automatic commit_when_free();
    while (tokens_busy) @(posedge clk);
    want_commit = 1'b1;
    @(posedge clk);
    while (want_commit) @(posedge clk);
  endtask

  // With fetch running, the waiter is looked up and waits while the jobs
  // behind it are fetched but not looked up. Each job behind names the
  // newest epoch, and the next commit supersedes it. The superseded slots
  // must stay held until those jobs are looked up, so the waiter stalls.
  task automatic stall_after_fetch();
    int first_post;
    int lookups_before;
    int timeout;
    directed       = 1'b1;
    stall_post     = posted;
    first_post     = posted + 1;
    lookups_before = lookups;
    post_now(current_seq + 8'(CFG.epoch_slots), 5);
    post_now(current_seq, 3);
    wait_cycles(200);
    if (!u_dut.u_jobs.desc_done_q[(int'(u_dut.u_jobs.bind_job)+1)%int'(CFG.jobs)]) begin
      fail("descriptor of the job behind the waiter was not fetched");
    end

    for (int commit = 1; commit < int'(CFG.epoch_slots); commit++) begin
      if (commit == int'(CFG.epoch_slots) - 1 && lookups != lookups_before + 1) begin
        fail($sformatf("%0d lookups counted while the waiter waited", lookups - lookups_before));
      end
      commit_when_free();
      if (commit < int'(CFG.epoch_slots) - 1) begin
        wait_cycles(100);
        post_now(current_seq, 3);
        // The commit model reads RING_TAIL on the next edge
        @(posedge clk);
      end
    end

    for (timeout = 0; timeout < 2000 && !jobs[stall_post].closed; timeout++) @(posedge clk);
    if (!jobs[stall_post].closed) fail("waiter behind fetched jobs did not close");
    else if (jobs[stall_post].code != JOB_EPOCH_STALLED) fail("waiter behind fetched jobs bound");
    for (timeout = 0; timeout < 5000 && completed < posted; timeout++) @(posedge clk);
    for (int post = first_post; post < posted; post++) begin
      if (jobs[post].code != JOB_OK || jobs[post].admitted != 3) begin
        fail($sformatf("job %0d behind the stalled waiter did not complete", post));
      end
    end
    directed = 1'b0;
  endtask

  // The waiter names the epoch whose commit fills the last slot, with a job
  // behind it for the epoch current at the post. That take completes the
  // stall condition, and the waiter must bind to it.
  task automatic bind_at_last_slot();
    int waiter_post;
    int timeout;
    directed    = 1'b1;
    waiter_post = posted;
    post_now(current_seq + 8'(CFG.epoch_slots) - 8'd1, 4);
    post_now(current_seq, 3);
    wait_cycles(200);
    repeat (int'(CFG.epoch_slots) - 1) commit_when_free();
    foreach (epochs[e]) begin
      if (e < int'(CFG.epoch_slots) && !epochs[e].live) fail("own-epoch case left a slot free");
    end
    for (timeout = 0; timeout < 5000 && completed < posted; timeout++) @(posedge clk);
    if (jobs[waiter_post].code != JOB_OK || jobs[waiter_post].admitted != 4) begin
      fail("waiter did not bind to its own epoch at the last free slot");
    end
    if (jobs[waiter_post+1].code != JOB_OK || jobs[waiter_post+1].admitted != 3) begin
      fail("job behind the waiter did not complete");
    end
    directed = 1'b0;
  endtask

  // First-ray offers of the wrap case, seen as the admission stage sees them
  int wrap_job;
  int wrap_offer_cycle;
  int offer_wait;
  int wrap_wait;

  always @(posedge clk) begin
    if (!rst_n || wrap_job < 0) begin
      wrap_offer_cycle = -1;
    end else if (wrap_offer_cycle < 0 && u_dut.u_jobs.first_valid_o &&
                 int'(u_dut.u_jobs.first_job_o) == wrap_job) begin
      wrap_offer_cycle = cycle;
    end
  end

  // The oldest job still admitting sits in the last job slot and holds every
  // general slot, so the job for the next epoch takes job slot 0 and the
  // first-ray window wraps round the job slots. Its ray 0 must still be
  // offered and admitted into the reserved slot within the bound.
  task automatic commit_across_wrap();
    int old_post;
    int new_post;
    int old_job;
    int timeout;
    directed = 1'b1;

    // Zero-ray jobs bring the next job slot round to the last one
    while (posted % int'(CFG.jobs) != int'(CFG.jobs) - 1) post_now(current_seq, 0);
    for (timeout = 0; timeout < 2000 && completed < posted; timeout++) @(posedge clk);
    if (completed != posted) fail("jobs ahead of the wrap case did not complete");

    hold_frees = 1'b1;
    old_post   = posted;
    old_job    = posted % int'(CFG.jobs);
    post_now(current_seq, GENERAL + 200);
    for (timeout = 0; timeout < 20000 && busy_general < GENERAL; timeout++) @(posedge clk);
    if (busy_general < GENERAL) fail("general slots did not fill in the wrap case");

    new_post = posted;
    wrap_job = posted % int'(CFG.jobs);
    post_now(current_seq + 8'd1, 6);
    wait_cycles(200);
    if (jobs[new_post].started) fail("job for a future epoch started before its commit");
    if (int'(u_dut.u_jobs.admit_job) != old_job || int'(u_dut.u_jobs.bind_job) != wrap_job) begin
      fail($sformatf(
           "wrap case has admission at job slot %0d and binding at %0d, expected %0d and %0d",
           u_dut.u_jobs.admit_job,
           u_dut.u_jobs.bind_job,
           old_job,
           wrap_job
           ));
    end

    want_commit = 1'b1;
    @(posedge clk);
    while (want_commit) @(posedge clk);
    for (timeout = 0; timeout < 200 && jobs[new_post].admitted == 0; timeout++) @(posedge clk);
    wrap_wait  = cycle - request_cycle;
    offer_wait = wrap_offer_cycle < 0 ? -1 : wrap_offer_cycle - request_cycle;
    if (wrap_offer_cycle < 0) begin
      fail("first ray of the job past the wrap not offered for the reserved slot");
    end else if (offer_wait > FIRST_RAY_BOUND) begin
      fail($sformatf(
           "first ray of the job past the wrap offered %0d cycles after the token request",
           offer_wait
           ));
    end
    if (jobs[new_post].admitted == 0) begin
      fail("first ray of the job past the wrap not admitted");
    end else if (wrap_wait > FIRST_RAY_BOUND) begin
      fail($sformatf(
           "first ray of the job past the wrap admitted %0d cycles after the token request",
           wrap_wait
           ));
    end
    if (jobs[old_post].closed) fail("old job finished admission before the wrap case");
    if (busy_general != GENERAL) fail("a general slot was freed during the wrap case");
    if (jobs[new_post].admitted > 1) fail("job past the wrap admitted more than its first ray");

    wrap_job   = -1;
    hold_frees = 1'b0;
    directed   = 1'b0;
    for (timeout = 0; timeout < 40000 && completed < posted; timeout++) @(posedge clk);
  endtask

  int lookups;

  always @(posedge clk) begin
    if (!rst_n) lookups <= 0;
    else if (job_fetched) lookups <= lookups + 1;
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  int stall_wait;
  int post_aborts;
  int flight_aborts;
  int done_aborts;
  bit abort_sent;
  int post_abort;
  int quiet;

  initial begin
    int stall;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors         = 0;
    cycle          = 0;
    post_abort     = -1;
    quiet          = 0;
    want_commit    = 1'b0;
    posted         = 0;
    head_post      = 0;
    most_in_flight = 0;
    start_post     = 0;
    ray_region     = 0;
    current_seq    = 8'd0;
    tokens_busy    = 1'b0;
    hold_frees     = 1'b0;
    directed       = 1'b0;
    busy_general   = 0;
    max_general    = 0;
    first_rays     = 0;
    stalled_jobs   = 0;
    stall_post     = -1;
    stall_wait     = 0;
    wrap_job       = -1;
    offer_wait     = 0;
    wrap_wait      = 0;
    for (int e = 0; e < MAX_EPOCHS; e++) begin
      epochs[e] = '{
          live: 1'b0,
          seq: 8'd0,
          superseded: 1'b0,
          unfetched: 0,
          refs: 0,
          inst_count: 0,
          admits: 0
      };
    end
    for (int s = 0; s < RAYS; s++) begin
      slots[s].state     = MODEL_FREE;
      slots[s].last_wake = -100;
    end
    enable      = 1'b0;
    ring_tail   = '0;
    abort_valid = 1'b0;
    abort_index = '0;
    rst_n       = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    if (!idle) fail("not idle after reset");

    // First epoch, then jobs
    want_commit = 1'b1;
    repeat (2) @(posedge clk);
    enable <= 1'b1;
    commit_ahead();

    stall = 0;
    while ((completed < JOBS_POSTED || posted < JOBS_POSTED) && stall < RUN_LIMIT) begin
      @(posedge clk);
      stall++;
      abort_valid <= 1'b0;
      abort_sent = 1'b0;
      if (posted < JOBS_POSTED && posted - head_post < RING_SIZE - 1 && quiet == 0 && chance(
              5
          )) begin
        logic [7:0] seq;
        case ($urandom_range(
            19, 0
        ))
          0: seq = commits < 10 && posted > 5 ? current_seq + 8'd1 : current_seq;
          1: seq = posted > 5 ? current_seq - 8'd5 : current_seq;
          default: seq = current_seq;
        endcase
        post_job(seq);
        ring_tail <= 16'(posted % RING_SIZE);
        if ((post_abort < 0 || jobs[post_abort].started) && posted > 5 && post_aborts < 6 && chance(
                8
            )) begin
          abort_valid <= 1'b1;
          abort_index <= 16'(jobs[posted-1].ring_index);
          jobs[posted-1].aborted     = 1'b1;
          jobs[posted-1].abort_cycle = cycle;
          post_abort                 = posted - 1;
          post_aborts++;
          abort_sent = 1'b1;
        end
      end
      // Aborts: at posting (fetch fails), in flight, or of a completed job
      if (!abort_sent && flight_aborts < 12 && chance(2)) begin
        int candidates  [$];
        bit closed_only;
        candidates.delete();
        closed_only = chance(50);
        // The head job is a candidate only while it cannot complete within the abort latency
        for (int p = head_post; p < start_post; p++) begin
          if (!jobs[p].aborted && p > 4 && (jobs[p].closed || !closed_only) &&
              (p > head_post || jobs[p].admitted - jobs[p].freed >= 2)) begin
            candidates.push_back(p);
          end
        end
        if (candidates.size() != 0) begin
          int post;
          post = candidates[$urandom_range(candidates.size()-1, 0)];
          abort_valid <= 1'b1;
          abort_index <= 16'(jobs[post].ring_index);
          jobs[post].aborted     = 1'b1;
          jobs[post].abort_cycle = cycle;
          flight_aborts++;
        end
      end else if (!abort_sent && done_aborts < 6 && chance(1) && head_post > 0 && quiet == 0) begin
        int index;
        index = jobs[head_post-1].ring_index;
        if (ring_post[index] == head_post - 1) begin
          abort_valid <= 1'b1;
          abort_index <= 16'(index);
          quiet = 3;
          done_aborts++;
        end
      end
      if (quiet > 0) quiet--;
      if (posted == JOBS_POSTED && completed == JOBS_POSTED) break;
    end
    // A commit near the end still has tokens to finish
    for (int wait_cycles = 0; wait_cycles < 400 && !(idle && !tokens_busy); wait_cycles++) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
    stall_behind_waiter();
    for (int wait_cycles = 0; wait_cycles < 400 && !(idle && !tokens_busy); wait_cycles++) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
    stall_after_fetch();
    for (int wait_cycles = 0; wait_cycles < 400 && !(idle && !tokens_busy); wait_cycles++) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
    bind_at_last_slot();
    for (int wait_cycles = 0; wait_cycles < 400 && !(idle && !tokens_busy); wait_cycles++) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
    commit_across_wrap();
    for (int wait_cycles = 0; wait_cycles < 400 && !(idle && !tokens_busy); wait_cycles++) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);

    if (completed != posted) fail($sformatf("%0d of %0d jobs completed", completed, posted));
    if (!idle) begin
      fail($sformatf(
           "not idle at the end: jobs %0d prefetch %0d admit busy %0d sched busy %0d",
           u_dut.jobs_idle,
           u_dut.prefetch_idle,
           u_dut.admit_busy,
           u_dut.sched_busy
           ));
    end
    if (admitted_rays != finished_rays) fail("admitted and finished rays differ");
    if (bad_list_rays != 0) fail("bad-list error pulses do not match");
    if (retired_jobs != 0) fail("retired-epoch error pulses do not match");
    if (stalled_jobs != 0) fail("stalled-job error pulses do not match");
    if (max_general < GENERAL) fail($sformatf("general slots never all busy (%0d)", max_general));

    $display(
        "job codes OK %0d ABORTED %0d DESC_ERROR %0d EPOCH_RETIRED %0d EPOCH_STALLED %0d, late aborts %0d",
        codes[int'(JOB_OK)], codes[int'(JOB_ABORTED)], codes[int'(JOB_DESC_ERROR)],
        codes[int'(JOB_EPOCH_RETIRED)], codes[int'(JOB_EPOCH_STALLED)], late_aborts);
    $display("stalled waiter closed %0d cycles after fetch resumed", stall_wait);
    if (codes[int'(JOB_EPOCH_STALLED)] != 2) fail("the stall cases did not run");
    $display("jobs %0d, rays %0d, steps %0d, replays %0d, finishes %0d, parks %0d", completed,
             admitted_rays, issues[PASS_STEP], issues[PASS_REPLAY], issues[PASS_FINISH], parks);
    $display("commits %0d, retirements %0d, aborts %0d, spurious wake-ups %0d", commits,
             retirements, post_aborts + flight_aborts + done_aborts, spurious_wakes);
    $display("first rays %0d, first ray after a commit %0d cycles, after a bind %0d cycles",
             first_rays, first_wait_commit, first_wait_bound);
    $display("first ray past the job slot wrap offered %0d and admitted %0d cycles after a commit",
             offer_wait, wrap_wait);
    $display("jobs in flight at most %0d", most_in_flight);
    if (most_in_flight <= CFG.jobs) begin
      fail($sformatf("never more than %0d jobs in flight", most_in_flight));
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "tb_rayq failed");
    end
    $finish;
  end

endmodule
