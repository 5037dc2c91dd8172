// ============================================================================
// chf_rayq_jobs.sv : job slots, completion order, binding and abort
// ============================================================================

module chf_rayq_jobs
  import chf_pkg::*;
#(
    parameter chf_cfg_t    CFG              = CHF_CFG,
    parameter int unsigned JOB_PTR_W        = $clog2(CFG.jobs) + 1,
    parameter int unsigned COMPLETION_PTR_W = $clog2(CFG.completions) + 1
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 enable_i,
    input  addr_t                                ring_base_i,
    input  logic          [           4:0]       ring_log2_i,
    input  logic          [          15:0]       ring_tail_i,
    input  logic                                 abort_valid_i,
    input  logic          [          15:0]       abort_index_i,
    output logic          [          15:0]       fetch_ptr_o,
    output logic                                 job_fetched_o,
    output logic                                 desc_req_valid_o,
    input  logic                                 desc_req_ready_i,
    output mem_rd_req_t                          desc_req_o,
    input  logic                                 desc_beat_valid_i,
    input  mem_rd_beat_t                         desc_beat_i,
    output logic                                 lookup_valid_o,
    output seq_t                                 lookup_seq_o,
    input  epoch_state_e                         lookup_state_i,
    input  epoch_t                               lookup_slot_i,
    output logic                                 job_ref_o,
    output epoch_t                               job_ref_epoch_o,
    output logic                                 job_unref_o,
    output epoch_t                               job_unref_epoch_o,
    output logic                                 job_start_valid_o,
    output job_start_t                           job_start_o,
    output logic                                 job_admitted_valid_o,
    output job_admitted_t                        job_admitted_o,
    output logic                                 job_abort_valid_o,
    output completion_t                          job_abort_o,
    input  logic                                 job_complete_i,
    input  logic          [MAX_EPOCHS-1:0]       epoch_live_i,
    input  logic                                 token_request_i,
    input  epoch_t                               token_epoch_i,
    output logic          [ JOB_PTR_W-1:0]       alloc_ptr_o,
    output logic          [  CFG.jobs-1:0]       alloc_clear_o,
    input  logic          [ JOB_PTR_W-1:0]       prefetch_ptr_i,
    output logic          [  CFG.jobs-1:0]       prefetch_usable_o,
    output logic          [  CFG.jobs-1:0]       prefetch_skip_o,
    output logic          [  CFG.jobs-1:0]       lead_want_o,
    input  logic          [  CFG.jobs-1:0]       lead_ready_i,
    input  logic          [  CFG.jobs-1:0]       lead_busy_i,
    output addr_t         [  CFG.jobs-1:0]       ray_base_o,
    output addr_t         [  CFG.jobs-1:0]       list_base_o,
    output logic          [  CFG.jobs-1:0][31:0] ray_count_o,
    input  logic                                 buffer_empty_i,
    input  job_t                                 buffer_head_job_i,
    output job_t                                 admit_job_o,
    output logic                                 admit_open_o,
    output logic                                 admit_discard_o,
    output epoch_t                               admit_epoch_o,
    output logic          [          31:0]       admit_index_o,
    output logic                                 admit_first_o,
    output logic                                 admit_first_general_o,
    output logic                                 first_valid_o,
    output job_t                                 first_job_o,
    output epoch_t                               first_epoch_o,
    input  logic                                 admit_take_i,
    input  logic                                 first_take_i,
    input  job_t                                 first_take_job_i,
    input  logic                                 admit_busy_i,
    output completion_t   [  CFG.jobs-1:0]       completion_o,
    output abort_mask_t                          job_aborted_o,
    output logic                                 retired_error_o,
    output logic                                 stalled_error_o,
    output logic                                 idle_o
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int unsigned JOBS = CFG.jobs;
  localparam int unsigned JOB_BITS = $clog2(JOBS);

  localparam int unsigned COMPLETIONS = CFG.completions;
  localparam int unsigned COMPLETION_BITS = $clog2(COMPLETIONS);

  typedef logic [JOB_PTR_W-1:0] job_ptr_t;
  typedef logic [JOB_BITS-1:0] job_index_t;
  typedef logic [COMPLETION_PTR_W-1:0] completion_ptr_t;
  typedef logic [COMPLETION_BITS-1:0] completion_index_t;

  if (JOBS < 2 || JOBS > MAX_JOBS || (1 << JOB_BITS) != JOBS) begin : g_jobs_check
    $error("chf_rayq_jobs: jobs must be a power of two from 2 to %0d", MAX_JOBS);
  end

  if (JOB_PTR_W != JOB_BITS + 1) begin : g_pointer_check
    $error("chf_rayq_jobs: job pointers carry one wrap bit");
  end

  if (COMPLETIONS < JOBS || COMPLETIONS > MAX_COMPLETIONS ||
      (1 << COMPLETION_BITS) != COMPLETIONS) begin : g_completions_check
    $error("chf_rayq_jobs: completions must be a power of two from jobs to %0d", MAX_COMPLETIONS);
  end

  if (COMPLETION_PTR_W != COMPLETION_BITS + 1) begin : g_completion_pointer_check
    $error("chf_rayq_jobs: completion pointers carry one wrap bit");
  end

  // ==========================================================================
  // Job table
  // ==========================================================================

  logic        [  JOBS-1:0]       live_q;
  logic        [  JOBS-1:0]       desc_done_q;
  logic        [  JOBS-1:0]       desc_error_q;
  logic        [  JOBS-1:0]       looked_up_q;
  logic        [  JOBS-1:0]       aborted_q;
  logic        [  JOBS-1:0]       failed_q;
  logic        [  JOBS-1:0]       bound_q;
  logic        [  JOBS-1:0]       first_taken_q;
  job_status_e                    fail_code_q    [JOBS];
  epoch_t                         epoch_q        [JOBS];
  logic        [      15:0]       ring_index_q   [JOBS];
  logic        [ADDR_W-1:5]       desc_line_q    [JOBS];
  addr_t       [  JOBS-1:0]       ray_base_q;
  addr_t       [  JOBS-1:0]       list_base_q;
  addr_t                          result_base_q  [JOBS];
  logic        [  JOBS-1:0][31:0] ray_count_q;
  seq_t                           seq_q          [JOBS];
  completion_t [  JOBS-1:0]       completion_q;

  job_ptr_t                       alloc_ptr_q;
  job_ptr_t                       bind_ptr_q;
  job_ptr_t                       admit_ptr_q;
  logic        [      15:0]       request_ptr_q;
  logic        [      15:0]       lookup_ptr_q;
  logic        [      15:0]       ring_mask;
  job_ptr_t                       jobs_in_flight;

  // A job slot is released at close, so the admission pointer is its head
  assign ring_mask      = 16'((17'h1 << ring_log2_i) - 17'h1);
  assign jobs_in_flight = alloc_ptr_q - admit_ptr_q;

  // ==========================================================================
  // Completion order
  // ==========================================================================

  // Entries are taken at descriptor fetch and freed at completion, both in
  // ring order, so the ring index of each entry follows from the head.
  completion_ptr_t        completion_alloc_q;
  completion_ptr_t        completion_close_q;
  completion_ptr_t        completion_head_q;
  logic            [15:0] head_ring_q;
  completion_ptr_t        completions_in_flight;
  completion_ptr_t        completions_closed;

  assign completions_in_flight = completion_alloc_q - completion_head_q;
  assign completions_closed    = completion_close_q - completion_head_q;

  // ==========================================================================
  // Abort intake
  // ==========================================================================

  logic                         abort_valid_q;
  logic              [    15:0] abort_index_q;
  logic                         held_abort_valid_q;
  logic              [    15:0] held_abort_index_q;
  logic              [JOBS-1:0] abort_hit;
  logic                         abort_at_alloc;
  logic                         abort_unfetched;
  logic                         abort_hold;
  logic                         alloc_fire;
  logic                         alloc_aborted;
  logic              [    15:0] abort_offset;
  logic                         abort_closed;
  completion_index_t            abort_entry;
  completion_t                  abort_closed_index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_valid_q <= 1'b0;
    end else begin
      abort_valid_q <= abort_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    abort_index_q <= abort_index_i;
  end

  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      abort_hit[j] = abort_valid_q && live_q[j] && ring_index_q[j] == abort_index_q;
    end
  end

  // Closed job, found by its distance from the oldest job. A job that
  // completes in this cycle is no longer in flight.
  assign abort_offset = (abort_index_q - head_ring_q) & ring_mask;
  assign abort_closed = abort_valid_q && 17'(abort_offset) < 17'(completions_closed) &&
      !(job_complete_i && abort_offset == '0);
  assign abort_entry = completion_index_t'(completion_head_q) + completion_index_t'(abort_offset);
  assign abort_closed_index = completion_t'(abort_entry);

  assign abort_at_alloc = abort_valid_q && alloc_fire && request_ptr_q == abort_index_q;
  assign abort_unfetched = ((abort_index_q - request_ptr_q) & ring_mask) <
      ((ring_tail_i - request_ptr_q) & ring_mask);
  assign abort_hold = abort_valid_q && !(|abort_hit) && !abort_at_alloc && abort_unfetched;
  assign alloc_aborted   = abort_at_alloc ||
      (held_abort_valid_q && held_abort_index_q == request_ptr_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_abort_valid_q <= 1'b0;
      held_abort_index_q <= '0;
    end else if (abort_hold) begin
      held_abort_valid_q <= 1'b1;
      held_abort_index_q <= abort_index_q;
    end else if (alloc_fire && held_abort_valid_q && held_abort_index_q == request_ptr_q) begin
      held_abort_valid_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Descriptor requests
  // ==========================================================================

  logic                     desc_req_valid_q;
  mem_rd_req_t              desc_req_q;
  job_index_t               alloc_job;
  logic        [ADDR_W-1:5] alloc_line;

  assign alloc_job = alloc_ptr_q[JOB_BITS-1:0];
  assign alloc_line = ring_base_i[ADDR_W-1:5] + (ADDR_W - 5)'(request_ptr_q);
  assign alloc_fire = enable_i && request_ptr_q != ring_tail_i &&
      jobs_in_flight != job_ptr_t'(JOBS) &&
      completions_in_flight != completion_ptr_t'(COMPLETIONS) &&
      (!desc_req_valid_q || desc_req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_req_valid_q <= 1'b0;
      alloc_ptr_q      <= '0;
      request_ptr_q    <= '0;
    end else begin
      if (alloc_fire) begin
        desc_req_valid_q <= 1'b1;
        alloc_ptr_q      <= alloc_ptr_q + 1'b1;
        request_ptr_q    <= (request_ptr_q + 16'd1) & ring_mask;
      end else if (desc_req_ready_i) begin
        desc_req_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_fire) begin
      desc_req_q.addr            <= {alloc_line, 5'b0};
      desc_req_q.beats_minus_one <= '0;
      desc_req_q.tag             <= 8'(alloc_job);
      ring_index_q[alloc_job]    <= request_ptr_q;
      desc_line_q[alloc_job]     <= alloc_line;
      completion_q[alloc_job]    <= completion_t'(completion_index_t'(completion_alloc_q));
    end
  end

  assign desc_req_valid_o = desc_req_valid_q;
  assign desc_req_o       = desc_req_q;
  assign alloc_ptr_o      = alloc_ptr_q;

  // ==========================================================================
  // Descriptor return
  // ==========================================================================

  job_desc_t  desc;
  job_index_t desc_job;

  assign desc     = job_desc_t'(desc_beat_i.data);
  assign desc_job = job_index_t'(desc_beat_i.tag);

  always_ff @(posedge clk_i) begin
    if (desc_beat_valid_i) begin
      ray_base_q[desc_job]    <= desc.ray_base;
      list_base_q[desc_job]   <= desc.list_base;
      result_base_q[desc_job] <= {desc.result_base[ADDR_W-1:3], 3'b000};
      ray_count_q[desc_job]   <= desc.ray_count;
      seq_q[desc_job]         <= desc.epoch_seq;
    end
  end

  // ==========================================================================
  // Epoch binding, in ring order
  // ==========================================================================

  job_index_t  bind_job;
  logic        bind_pending;
  logic        bind_fail_now;
  logic        bind_abort;
  logic        bind_live;
  logic        bind_retired;
  logic        bind_stalled;
  logic        bind_fire;
  logic        lookup_count;
  logic        lookup_valid_q;
  seq_t        lookup_seq_q;
  job_status_e bind_code;

  assign bind_job = bind_ptr_q[JOB_BITS-1:0];
  assign bind_pending = bind_ptr_q != alloc_ptr_q && desc_done_q[bind_job];
  // An aborted job still looks up its epoch, because EPOCH_RETIRED outranks
  // ABORTED in the job status
  assign bind_fail_now = bind_pending && desc_error_q[bind_job];
  assign bind_retired  = bind_pending && !bind_fail_now && lookup_valid_q &&
      lookup_state_i == EPOCH_RETIRED;
  assign bind_abort    = bind_pending && !bind_fail_now && lookup_valid_q &&
      lookup_state_i != EPOCH_RETIRED && aborted_q[bind_job];
  assign bind_live     = bind_pending && !bind_fail_now && lookup_valid_q &&
      lookup_state_i == EPOCH_LIVE && !aborted_q[bind_job];

  // The first lookup of a job still counts it among the jobs not looked up,
  // so a stall seen there is only acted on once the job has been counted
  assign bind_stalled  = bind_pending && !bind_fail_now && lookup_valid_q &&
      lookup_state_i == EPOCH_STALLED && !aborted_q[bind_job] && looked_up_q[bind_job];
  assign bind_fire = bind_fail_now || bind_abort || bind_live || bind_retired || bind_stalled;

  // Each job is counted once, at its first lookup. job_fetched_o and
  // fetch_ptr_o carry this count to chf_epoch, so a job whose descriptor has
  // returned but which has not been looked up still holds superseded slots.
  assign lookup_count = bind_pending && !looked_up_q[bind_job] && (bind_fail_now || lookup_valid_q);

  always_comb begin
    if (desc_error_q[bind_job]) bind_code = JOB_DESC_ERROR;
    else if (bind_retired) bind_code = JOB_EPOCH_RETIRED;
    else if (bind_stalled) bind_code = JOB_EPOCH_STALLED;
    else bind_code = JOB_ABORTED;
  end

  // The lookup runs one cycle behind the table, on a registered sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= 1'b0;
      lookup_seq_q   <= '0;
    end else begin
      lookup_valid_q <= bind_pending && !bind_fire;
      if (bind_pending) lookup_seq_q <= seq_q[bind_job];
    end
  end

  assign lookup_valid_o = lookup_valid_q;
  assign lookup_seq_o   = lookup_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bind_ptr_q   <= '0;
      lookup_ptr_q <= '0;
    end else begin
      if (bind_fire) bind_ptr_q <= bind_ptr_q + 1'b1;
      if (job_fetched_o) lookup_ptr_q <= (lookup_ptr_q + 16'd1) & ring_mask;
    end
  end

  // The pointer steps at the end of the job_fetched cycle, so a commit in that
  // cycle still counts the job as not looked up and takes the pulse off itself
  assign fetch_ptr_o = lookup_ptr_q;

  // ==========================================================================
  // Admission control, in ring order
  // ==========================================================================

  job_index_t         admit_job;
  logic               admit_active;
  logic               admit_aborting;
  logic               admit_all;
  logic               close_fire;
  logic        [31:0] admit_count_q;
  logic        [31:0] admitted;
  job_status_e        close_code;

  // The count holds rays taken from the buffer, ray 0 is in first_taken_q
  assign admit_job = admit_ptr_q[JOB_BITS-1:0];
  assign admit_active = admit_ptr_q != bind_ptr_q;
  assign admit_aborting = aborted_q[admit_job] || abort_hit[admit_job];
  assign admitted = admit_count_q + 32'(first_taken_q[admit_job]);
  assign admit_all = admitted == ray_count_q[admit_job];

  // Close only when no buffer entry, lead read, request or pipeline stage holds the job
  assign close_fire = admit_active && (failed_q[admit_job] || admit_aborting || admit_all) &&
      !admit_busy_i && prefetch_ptr_i != admit_ptr_q && !lead_busy_i[admit_job] &&
      (buffer_empty_i || buffer_head_job_i != job_t'(admit_job));

  always_comb begin
    if (failed_q[admit_job]) close_code = fail_code_q[admit_job];
    else if (admit_aborting) close_code = JOB_ABORTED;
    else close_code = JOB_OK;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admit_ptr_q   <= '0;
      admit_count_q <= '0;
    end else if (close_fire) begin
      admit_ptr_q   <= admit_ptr_q + 1'b1;
      admit_count_q <= '0;
    end else if (admit_take_i) begin
      admit_count_q <= admit_count_q + 32'd1;
    end
  end

  assign admit_job_o     = job_t'(admit_job);
  assign admit_open_o    = admit_active && bound_q[admit_job] && !aborted_q[admit_job];
  assign admit_discard_o = admit_active && (failed_q[admit_job] || aborted_q[admit_job]);
  assign admit_epoch_o   = epoch_q[admit_job];
  assign admit_index_o   = admit_count_q + 32'd1;
  assign admit_first_o   = !first_taken_q[admit_job] && ray_count_q[admit_job] != '0;

  // ==========================================================================
  // First ray of each epoch
  // ==========================================================================

  // An epoch slot starts when a ray is admitted under it, and a commit into
  // the slot clears it. The oldest bound job with ray 0 still to admit under
  // an epoch that has not started owns that epoch's reserved ray slot.
  logic       [MAX_EPOCHS-1:0] started_q;
  job_index_t [      JOBS-1:0] distance;
  logic       [      JOBS-1:0] in_window;
  logic       [      JOBS-1:0] first_candidate;
  logic                        first_found;
  job_index_t                  first_job;
  job_ptr_t                    bound_jobs;

  assign bound_jobs = bind_ptr_q - admit_ptr_q;

  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      // The distance wraps at the job index width before it is compared
      distance[j] = job_index_t'(j) - admit_job;
      in_window[j] = job_ptr_t'(distance[j]) < bound_jobs;
      first_candidate[j] = in_window[j] && bound_q[j] && !aborted_q[j] && !abort_hit[j] &&
          !first_taken_q[j] && ray_count_q[j] != '0 && !started_q[epoch_q[j]];
    end
  end

  // Oldest candidate in ring order from the admission pointer
  always_comb begin
    first_found = 1'b0;
    first_job   = '0;
    for (int k = JOBS - 1; k >= 0; k--) begin
      if (first_candidate[job_index_t'(admit_job+job_index_t'(k))]) begin
        first_found = 1'b1;
        first_job   = admit_job + job_index_t'(k);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= '0;
    end else begin
      for (int e = 0; e < MAX_EPOCHS; e++) begin
        if (token_request_i && token_epoch_i == epoch_t'(e)) started_q[e] <= 1'b0;
        else if (!epoch_live_i[e]) started_q[e] <= 1'b0;
        else if (first_take_i && epoch_q[first_take_job_i[JOB_BITS-1:0]] == epoch_t'(e)) begin
          started_q[e] <= 1'b1;
        end
      end
    end
  end

  assign first_valid_o         = first_found && lead_ready_i[first_job];
  assign first_job_o           = job_t'(first_job);
  assign first_epoch_o         = epoch_q[first_job];
  assign admit_first_general_o = started_q[epoch_q[admit_job]];

  // ==========================================================================
  // Job state flags
  // ==========================================================================

  logic [COMPLETIONS-1:0] completion_aborted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q        <= '0;
      desc_done_q   <= '0;
      desc_error_q  <= '0;
      looked_up_q   <= '0;
      aborted_q     <= '0;
      failed_q      <= '0;
      bound_q       <= '0;
      first_taken_q <= '0;
      for (int j = 0; j < JOBS; j++) begin
        fail_code_q[j] <= JOB_OK;
        epoch_q[j]     <= '0;
      end
    end else begin
      if (close_fire) live_q[admit_job] <= 1'b0;

      if (alloc_fire) begin
        live_q[alloc_job]        <= 1'b1;
        desc_done_q[alloc_job]   <= 1'b0;
        desc_error_q[alloc_job]  <= 1'b0;
        looked_up_q[alloc_job]   <= 1'b0;
        aborted_q[alloc_job]     <= alloc_aborted;
        failed_q[alloc_job]      <= 1'b0;
        bound_q[alloc_job]       <= 1'b0;
        first_taken_q[alloc_job] <= 1'b0;
      end

      if (first_take_i) first_taken_q[first_take_job_i[JOB_BITS-1:0]] <= 1'b1;

      if (desc_beat_valid_i) begin
        desc_done_q[desc_job]  <= 1'b1;
        desc_error_q[desc_job] <= desc_beat_i.error;
      end

      if (lookup_count) looked_up_q[bind_job] <= 1'b1;

      if (bind_fire) begin
        failed_q[bind_job]    <= !bind_live;
        bound_q[bind_job]     <= bind_live;
        fail_code_q[bind_job] <= bind_code;
        epoch_q[bind_job]     <= lookup_slot_i;
      end

      for (int j = 0; j < JOBS; j++) begin
        if (abort_hit[j]) aborted_q[j] <= 1'b1;
      end
    end
  end

  // Abort flags of jobs in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      completion_alloc_q   <= '0;
      completion_close_q   <= '0;
      completion_head_q    <= '0;
      head_ring_q          <= '0;
      completion_aborted_q <= '0;
    end else begin
      if (alloc_fire) begin
        completion_alloc_q <= completion_alloc_q + 1'b1;
        completion_aborted_q[completion_index_t'(completion_alloc_q)] <= alloc_aborted;
      end

      if (close_fire) completion_close_q <= completion_close_q + 1'b1;

      if (job_complete_i) begin
        completion_head_q <= completion_head_q + 1'b1;
        head_ring_q       <= (head_ring_q + 16'd1) & ring_mask;
      end

      for (int j = 0; j < JOBS; j++) begin
        if (abort_hit[j]) completion_aborted_q[completion_index_t'(completion_q[j])] <= 1'b1;
      end

      if (abort_closed) completion_aborted_q[abort_entry] <= 1'b1;
    end
  end

  assign job_aborted_o = abort_mask_t'(completion_aborted_q);
  assign completion_o  = completion_q;

  // ==========================================================================
  // Prefetch view
  // ==========================================================================

  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      prefetch_usable_o[j] = desc_done_q[j] && !desc_error_q[j] && !aborted_q[j] && !failed_q[j];
      prefetch_skip_o[j]   = desc_done_q[j] && !prefetch_usable_o[j];
      lead_want_o[j]       = live_q[j] && prefetch_usable_o[j] && ray_count_q[j] != '0;
      alloc_clear_o[j]     = alloc_fire && alloc_job == job_index_t'(j);
    end
  end

  assign ray_base_o  = ray_base_q;
  assign list_base_o = list_base_q;
  assign ray_count_o = ray_count_q;

  // ==========================================================================
  // Reports
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_fetched_o        <= 1'b0;
      job_ref_o            <= 1'b0;
      job_unref_o          <= 1'b0;
      job_start_valid_o    <= 1'b0;
      job_admitted_valid_o <= 1'b0;
      job_abort_valid_o    <= 1'b0;
      retired_error_o      <= 1'b0;
      stalled_error_o      <= 1'b0;
    end else begin
      job_fetched_o        <= lookup_count;
      job_ref_o            <= bind_live;
      job_unref_o          <= close_fire && bound_q[admit_job];
      job_start_valid_o    <= bind_fire;
      job_admitted_valid_o <= close_fire;
      job_abort_valid_o    <= abort_closed;
      retired_error_o      <= bind_retired;
      stalled_error_o      <= bind_stalled;
    end
  end

  always_ff @(posedge clk_i) begin
    job_ref_epoch_o           <= lookup_slot_i;
    job_unref_epoch_o         <= epoch_q[admit_job];
    job_start_o.completion    <= completion_q[bind_job];
    job_start_o.status_addr   <= {desc_line_q[bind_job], 5'(JOB_STATUS_OFFSET)};
    job_start_o.result_base   <= result_base_q[bind_job];
    job_admitted_o.completion <= completion_q[admit_job];
    job_admitted_o.admitted   <= admitted;
    job_admitted_o.code       <= close_code;
    job_abort_o               <= abort_closed_index;
  end

  assign idle_o = jobs_in_flight == '0 && !desc_req_valid_q;

  logic unused_fields;
  assign unused_fields = ^{ring_base_i[4:0], desc_beat_i.tag[7:JOB_BITS], desc_beat_i.beat,
                           desc.result_base[2:0],
                           desc_beat_i.last, desc.status, desc.reserved_6, desc.reserved_5,
                           desc.tag, desc.reserved_4};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_jobs_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) jobs_in_flight <= job_ptr_t'(JOBS));

  a_pointer_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_ptr_t'(bind_ptr_q - admit_ptr_q) <= jobs_in_flight);

  a_completions_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      completions_in_flight <= completion_ptr_t'(COMPLETIONS) &&
      completions_closed <= completions_in_flight &&
      completion_ptr_t'(completions_in_flight - completions_closed) == completion_ptr_t'(
      jobs_in_flight
  ));

  a_fetch_ptr_steps :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_fetched_o |=> fetch_ptr_o == (($past(
      fetch_ptr_o
  ) + 16'd1) & $past(
      ring_mask
  )));

  a_prefetch_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_ptr_t'(prefetch_ptr_i - admit_ptr_q) <= job_ptr_t'(alloc_ptr_q - admit_ptr_q));

  a_desc_for_live_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_beat_valid_i |-> live_q[desc_job] && !desc_done_q[desc_job] && desc_beat_i.last);

  a_desc_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_req_valid_o && !desc_req_ready_i |=> desc_req_valid_o && $stable(
      desc_req_o
  ));

  a_complete_after_close :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_complete_i |-> completions_closed != '0);

  a_abort_one_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(abort_closed && (|abort_hit)));

  a_no_take_and_close :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(admit_take_i && close_fire));

  a_take_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      admit_take_i |-> admit_open_o && first_taken_q[admit_job] && !admit_all);

  a_first_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      first_take_i |-> !first_taken_q[first_take_job_i[JOB_BITS-1:0]] &&
      bound_q[first_take_job_i[JOB_BITS-1:0]]);

  a_first_take_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(first_take_i && admit_take_i));

  a_no_first_and_close :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(first_take_i && close_fire));

  a_lead_wanted_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (lead_want_o & ~live_q) == '0);

  a_bound_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bind_fire |-> !bound_q[bind_job]);

  a_bind_one_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {bind_fail_now, bind_abort, bind_live, bind_retired, bind_stalled}
  ));
`endif

endmodule
