// ============================================================================
// chf_result.sv : result writes, completion table and statistics
// ============================================================================

module chf_result
  import chf_pkg::*;
#(
    parameter chf_cfg_t CFG = CHF_CFG
) (
    input logic clk_i,
    input logic rst_ni,
    input logic finish_valid_i,
    input finish_t finish_i,
    input logic admit_valid_i,
    input admit_t admit_i,
    input logic job_start_valid_i,
    input job_start_t job_start_i,
    input logic job_admitted_valid_i,
    input job_admitted_t job_admitted_i,
    input logic job_abort_valid_i,
    input completion_t job_abort_i,
    output logic job_complete_o,
    output logic slot_free_valid_o,
    output slot_t slot_free_o,
    output epoch_t slot_free_epoch_o,
    output logic [WR_SOURCES-1:0] wr_req_valid_o,
    input logic [WR_SOURCES-1:0] wr_req_ready_i,
    output mem_wr_req_t [WR_SOURCES-1:0] wr_req_o,
    input logic [WR_SOURCES-1:0] wr_resp_valid_i,
    input logic [WR_SOURCES-1:0] wr_resp_error_i,
    input rayq_stat_t rayq_stat_i,
    input box_stat_t box_stat_i,
    input bcache_stat_t bcache_stat_i,
    input cone_stat_t cone_stat_i,
    input logic busy_i,
    input logic stat_clear_i,
    output logic [STAT_COUNTERS-1:0][31:0] stats_o,
    output logic idle_o
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int unsigned RAYS = ray_slots(CFG);
  localparam int unsigned COMPLETIONS = CFG.completions;
  localparam int unsigned RAY_W = RAYS > 1 ? $clog2(RAYS) : 1;
  localparam int unsigned COMPLETION_INDEX_W = COMPLETIONS > 1 ? $clog2(COMPLETIONS) : 1;
  localparam int unsigned PENDING_W = $clog2(RAYS + 1);

  // Drain pipeline
  localparam int unsigned READ_LATENCY = RAM_READ_LATENCY;
  localparam int unsigned SLOT_DELAY = READ_LATENCY;
  localparam int unsigned ADDRESS_LATENCY = 1;
  localparam int unsigned DRAIN_LATENCY = READ_LATENCY + ADDRESS_LATENCY;

  // A write entry holds its credit from the pop until one cycle after it is
  // accepted, so DRAIN_LATENCY + 2 entries sustain one write per cycle.
  localparam int unsigned WRITE_DEPTH = DRAIN_LATENCY + 2;
  localparam int unsigned WRITE_COUNT_W = $clog2(WRITE_DEPTH + 1);
  localparam int unsigned OUTSTANDING = 32;

  localparam logic [7:0] RESULT_STRB = 8'hFF;
  localparam logic [7:0] STATUS_LOW_STRB = 8'h0F;
  localparam logic [7:0] STATUS_HIGH_STRB = 8'hF0;

  if (SLOT_DELAY != RAM_READ_LATENCY) begin : g_slot_delay_check
    $error(
        "chf_result: slot delay %0d differs from the RAM latency %0d", SLOT_DELAY, RAM_READ_LATENCY
    );
  end

  if (COMPLETIONS < 2 || COMPLETIONS > MAX_COMPLETIONS ||
      (1 << COMPLETION_INDEX_W) != COMPLETIONS) begin : g_completions_check
    $error("chf_result: completions must be a power of two from 2 to %0d", MAX_COMPLETIONS);
  end

  typedef logic [RAY_W-1:0] ray_index_t;
  typedef logic [COMPLETION_INDEX_W-1:0] entry_t;
  typedef logic [PENDING_W-1:0] pending_t;
  typedef logic [WRITE_COUNT_W-1:0] write_count_t;

  // Builds with fewer rays or completion entries drop the high bits of slot
  // and entry numbers, which the range assertions check to be zero.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ray_index_t ray_of(slot_t slot);
    return ray_index_t'(slot);
  endfunction

  function automatic entry_t entry_of(completion_t completion);
    return entry_t'(completion);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The ray index keeps only the bits that reach the result address
  typedef struct packed {
    completion_t       completion;
    epoch_t            epoch;
    logic [ADDR_W-4:0] index;
  } record_t;

  typedef struct packed {
    mem_wr_req_t request;
    slot_t       slot;
    epoch_t      epoch;
    completion_t completion;
  } write_t;

  typedef struct packed {
    completion_t completion;
    slot_t       slot;
    epoch_t      epoch;
  } response_t;

  // ==========================================================================
  // Slot RAMs
  // ==========================================================================

  record_t admit_record;
  record_t read_record;
  result_t read_result;
  logic    drain_pop;
  slot_t   done_slot;

  assign admit_record = '{
          completion: admit_i.completion,
          epoch: admit_i.epoch,
          index: admit_i.index[ADDR_W-4:0]
      };

  // The record RAM of the layout build is below the flop limit. Mapped to a
  // macro with four flop rows it takes a fifth of the area of its flops.
  chf_ram_1r1w #(
      .DEPTH       (RAYS),
      .WIDTH       ($bits(record_t)),
      .FORCE_MACROS(1'b1),
      .MAP         (CFG.rays >= 64 ? RAM_SPLIT : RAM_MACROS)
  ) u_record_ram (
      .clk_i  (clk_i),
      .re_i   (drain_pop),
      .raddr_i(ray_of(done_slot)),
      .rdata_o(read_record),
      .we_i   (admit_valid_i),
      .waddr_i(ray_of(admit_i.slot)),
      .wdata_i(admit_record)
  );

  chf_ram_1r1w #(
      .DEPTH(RAYS),
      .WIDTH($bits(result_t)),
      .MAP  (CFG.rays >= 64 ? RAM_SPLIT : RAM_FLOPS)
  ) u_result_ram (
      .clk_i  (clk_i),
      .re_i   (drain_pop),
      .raddr_i(ray_of(done_slot)),
      .rdata_o(read_result),
      .we_i   (finish_valid_i),
      .waddr_i(ray_of(finish_i.slot)),
      .wdata_i(finish_i.result)
  );

  // ==========================================================================
  // Done queue
  // ==========================================================================

  // Finished slots queue in a RAM, each slot at most once, so the RAM never
  // fills. A head buffer covers the read latency. A slot goes straight into
  // the head while nothing waits in the RAM and the head has room.
  localparam int unsigned HEAD_DEPTH = READ_LATENCY + 2;
  localparam int unsigned HEAD_COUNT_W = $clog2(HEAD_DEPTH + 1);

  logic       [HEAD_COUNT_W-1:0] head_count;
  logic       [HEAD_COUNT_W-1:0] head_reserved;
  logic                          head_room;
  logic                          head_bypass;
  logic                          head_in_valid;
  logic                          head_in_ready;
  slot_t                         head_in;
  logic                          done_valid;
  ray_index_t                    queue_write_q;
  ray_index_t                    queue_read_q;
  pending_t                      queue_count_q;
  logic       [READ_LATENCY-1:0] queue_reading_q;
  logic                          queue_push;
  logic                          queue_read;
  slot_t                         queue_rdata;

  always_comb begin
    head_reserved = head_count;
    for (int unsigned stage = 0; stage < READ_LATENCY; stage++) begin
      head_reserved = head_reserved + HEAD_COUNT_W'(queue_reading_q[stage]);
    end
  end

  assign head_room   = head_reserved < HEAD_COUNT_W'(HEAD_DEPTH);
  assign head_bypass = finish_valid_i && queue_count_q == '0 && queue_reading_q == '0 && head_room;
  assign queue_push  = finish_valid_i && !head_bypass;
  assign queue_read  = queue_count_q != '0 && head_room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_write_q   <= '0;
      queue_read_q    <= '0;
      queue_count_q   <= '0;
      queue_reading_q <= '0;
    end else begin
      if (queue_push) begin
        queue_write_q <= queue_write_q == ray_index_t'(RAYS - 1) ? '0 : queue_write_q + 1'b1;
      end
      if (queue_read) begin
        queue_read_q <= queue_read_q == ray_index_t'(RAYS - 1) ? '0 : queue_read_q + 1'b1;
      end
      queue_count_q   <= queue_count_q + pending_t'(queue_push) - pending_t'(queue_read);
      queue_reading_q <= {queue_reading_q[READ_LATENCY-2:0], queue_read};
    end
  end

  chf_ram_1r1w #(
      .DEPTH       (RAYS),
      .WIDTH       ($bits(slot_t)),
      .FORCE_MACROS(1'b1),
      .MAP         (CFG.rays >= 64 ? RAM_SPLIT : RAM_MACROS)
  ) u_done_ram (
      .clk_i  (clk_i),
      .re_i   (queue_read),
      .raddr_i(queue_read_q),
      .rdata_o(queue_rdata),
      .we_i   (queue_push),
      .waddr_i(queue_write_q),
      .wdata_i(finish_i.slot)
  );

  // Head buffer
  assign head_in_valid = head_bypass || queue_reading_q[READ_LATENCY-1];
  assign head_in = head_bypass ? finish_i.slot : queue_rdata;

  chf_fifo #(
      .T    (slot_t),
      .DEPTH(HEAD_DEPTH)
  ) u_done_head (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (head_in_valid),
      .in_ready_o (head_in_ready),
      .in_data_i  (head_in),
      .out_valid_o(done_valid),
      .out_ready_i(drain_pop),
      .out_data_o (done_slot),
      .count_o    (head_count)
  );

  // ==========================================================================
  // Drain
  // ==========================================================================

  write_count_t inflight_q;
  write_count_t write_count;
  logic         result_accept;
  logic         write_in_ready;
  logic         write_valid;
  write_t       write_head;
  logic         read_valid;
  slot_t        read_slot;
  logic         stage_valid_q;
  write_t       stage_q;
  addr_t        job_result_base;

  assign drain_pop = done_valid && (inflight_q + write_count < write_count_t'(WRITE_DEPTH));

  chf_delay #(
      .T      (slot_t),
      .LATENCY(SLOT_DELAY)
  ) u_slot_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(drain_pop),
      .data_i (done_slot),
      .valid_o(read_valid),
      .data_o (read_slot)
  );

  // Result address
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= read_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    stage_q.request.addr <= job_result_base + {read_record.index, 3'b000};
    stage_q.request.data <= read_result;
    stage_q.request.strb <= RESULT_STRB;
    stage_q.slot         <= read_slot;
    stage_q.epoch        <= read_record.epoch;
    stage_q.completion   <= read_record.completion;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + write_count_t'(drain_pop) - write_count_t'(stage_valid_q);
    end
  end

  chf_fifo #(
      .T    (write_t),
      .DEPTH(WRITE_DEPTH)
  ) u_write_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (stage_valid_q),
      .in_ready_o (write_in_ready),
      .in_data_i  (stage_q),
      .out_valid_o(write_valid),
      .out_ready_i(result_accept),
      .out_data_o (write_head),
      .count_o    (write_count)
  );

  // ==========================================================================
  // Result writes
  // ==========================================================================

  logic result_valid;
  logic outstanding_ready;
  logic outstanding_valid;
  response_t write_sent;
  response_t response_head;
  completion_t response_completion;
  logic [$clog2(OUTSTANDING + 1)-1:0] outstanding_count;
  logic slot_free_valid_q;
  slot_t slot_free_q;
  epoch_t slot_free_epoch_q;

  // Valid waits for room in the response queue, which only grows on acceptance
  assign result_valid = write_valid && outstanding_ready;
  assign result_accept = result_valid && wr_req_ready_i[WR_RESULT];

  assign write_sent = '{
          completion: write_head.completion,
          slot: write_head.slot,
          epoch: write_head.epoch
      };

  chf_fifo #(
      .T    (response_t),
      .DEPTH(OUTSTANDING)
  ) u_response_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (result_accept),
      .in_ready_o (outstanding_ready),
      .in_data_i  (write_sent),
      .out_valid_o(outstanding_valid),
      .out_ready_i(wr_resp_valid_i[WR_RESULT]),
      .out_data_o (response_head),
      .count_o    (outstanding_count)
  );

  assign response_completion = response_head.completion;

  // Slot release at the write response
  // The slot and its epoch reference are held until the response, because
  // the AW and W handshakes only show that the interconnect took the write.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_free_valid_q <= 1'b0;
      slot_free_q       <= '0;
      slot_free_epoch_q <= '0;
    end else begin
      slot_free_valid_q <= wr_resp_valid_i[WR_RESULT];
      if (wr_resp_valid_i[WR_RESULT]) begin
        slot_free_q       <= response_head.slot;
        slot_free_epoch_q <= response_head.epoch;
      end
    end
  end

  // ==========================================================================
  // Completion table
  // ==========================================================================

  // One entry per job from its descriptor fetch to its completion, taken and
  // freed in ring order. Pending counts the admitted rays whose result write
  // has no response yet.
  logic        [COMPLETIONS-1:0] entry_valid_q;
  logic        [COMPLETIONS-1:0] closed_q;
  logic        [COMPLETIONS-1:0] issued_q;
  logic        [COMPLETIONS-1:0] aborted_q;
  logic        [COMPLETIONS-1:0] write_error_q;
  addr_t                         status_addr_q   [COMPLETIONS];
  addr_t                         result_base_q   [COMPLETIONS];
  pending_t                      pending_q       [COMPLETIONS];
  job_status_e                   admitted_code_q [COMPLETIONS];
  entry_t                        issue_ptr_q;
  entry_t                        head_ptr_q;
  logic                          status_load;
  logic                          status_response;
  logic                          result_response;

  assign result_response = wr_resp_valid_i[WR_RESULT];
  assign status_response = wr_resp_valid_i[WR_STATUS];
  assign job_result_base = result_base_q[entry_of(read_record.completion)];

  for (genvar c = 0; c < COMPLETIONS; c++) begin : g_entry
    logic start;
    logic close;
    logic abort;
    logic admit;
    logic response;
    logic issue;
    logic complete;

    assign start    = job_start_valid_i && entry_of(job_start_i.completion) == entry_t'(c);
    assign close    = job_admitted_valid_i && entry_of(job_admitted_i.completion) == entry_t'(c);
    assign abort    = job_abort_valid_i && entry_of(job_abort_i) == entry_t'(c);
    assign admit    = admit_valid_i && entry_of(admit_i.completion) == entry_t'(c);
    assign response = result_response && entry_of(response_completion) == entry_t'(c);
    assign issue    = status_load && issue_ptr_q == entry_t'(c);
    assign complete = status_response && head_ptr_q == entry_t'(c);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_valid_q[c]   <= 1'b0;
        closed_q[c]        <= 1'b0;
        issued_q[c]        <= 1'b0;
        aborted_q[c]       <= 1'b0;
        write_error_q[c]   <= 1'b0;
        status_addr_q[c]   <= '0;
        result_base_q[c]   <= '0;
        pending_q[c]       <= '0;
        admitted_code_q[c] <= JOB_OK;
      end else begin
        if (start) begin
          entry_valid_q[c] <= 1'b1;
          closed_q[c]      <= 1'b0;
          issued_q[c]      <= 1'b0;
          aborted_q[c]     <= 1'b0;
          write_error_q[c] <= 1'b0;
          status_addr_q[c] <= job_start_i.status_addr;
          result_base_q[c] <= job_start_i.result_base;
        end else if (complete) begin
          entry_valid_q[c] <= 1'b0;
          closed_q[c]      <= 1'b0;
          issued_q[c]      <= 1'b0;
        end

        // A failed job may report its start and its close in one cycle
        if (close) begin
          closed_q[c]        <= 1'b1;
          admitted_code_q[c] <= job_admitted_i.code;
        end

        if (issue) issued_q[c] <= 1'b1;

        if (abort && entry_valid_q[c]) aborted_q[c] <= 1'b1;

        pending_q[c] <= pending_q[c] + pending_t'(admit) - pending_t'(response);

        if (response && wr_resp_error_i[WR_RESULT]) write_error_q[c] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Status writes
  // ==========================================================================

  // Status writes go out in ring order, one per cycle, without waiting for
  // the previous response. Responses return in order, so each completes the
  // oldest entry.
  logic               issue_ready;
  job_status_e        final_code;
  job_status_e        abort_code;
  addr_t              status_addr;
  logic        [31:0] status_word;
  logic               status_valid_q;
  mem_wr_req_t        status_request_q;
  logic               job_complete_q;

  assign issue_ready = entry_valid_q[issue_ptr_q] && closed_q[issue_ptr_q] &&
      !issued_q[issue_ptr_q] && pending_q[issue_ptr_q] == '0;
  assign status_load = issue_ready && (!status_valid_q || wr_req_ready_i[WR_STATUS]);

  // Codes are numbered by precedence
  assign abort_code = aborted_q[issue_ptr_q] ? JOB_ABORTED : JOB_OK;
  always_comb begin
    if (write_error_q[issue_ptr_q]) begin
      final_code = JOB_WRITE_ERROR;
    end else if (admitted_code_q[issue_ptr_q] > abort_code) begin
      final_code = admitted_code_q[issue_ptr_q];
    end else begin
      final_code = abort_code;
    end
  end

  assign status_addr = status_addr_q[issue_ptr_q];
  assign status_word = {1'b1, 23'd0, final_code};

  // chf_mem reports a failed status write in ERROR_STATUS, and the job completes all the same
  logic unused_status_error;
  assign unused_status_error = wr_resp_error_i[WR_STATUS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_valid_q   <= 1'b0;
      status_request_q <= '0;
      issue_ptr_q      <= '0;
      head_ptr_q       <= '0;
      job_complete_q   <= 1'b0;
    end else begin
      job_complete_q <= status_response;
      if (status_load) begin
        status_valid_q        <= 1'b1;
        issue_ptr_q           <= issue_ptr_q + 1'b1;
        status_request_q.addr <= {status_addr[ADDR_W-1:3], 3'b000};
        if (status_addr[2]) begin
          status_request_q.data <= {status_word, 32'd0};
          status_request_q.strb <= STATUS_HIGH_STRB;
        end else begin
          status_request_q.data <= {32'd0, status_word};
          status_request_q.strb <= STATUS_LOW_STRB;
        end
      end else if (wr_req_ready_i[WR_STATUS]) begin
        status_valid_q <= 1'b0;
      end
      if (status_response) head_ptr_q <= head_ptr_q + 1'b1;
    end
  end

  logic unused_admitted;
  assign unused_admitted = ^{job_admitted_i.admitted, admit_i.index[31:ADDR_W-3]};

  // ==========================================================================
  // Statistics
  // ==========================================================================

  if (CFG.statistics) begin : g_stats
    logic [STAT_COUNTERS-1:0][31:0] count_q;
    logic [STAT_COUNTERS-1:0][ 2:0] increment;
    logic [STAT_COUNTERS-1:0][ 2:0] increment_q;
    logic                           commit_wait_q;
    logic                           commit_wait_rise;
    logic                           commit_wait_rise_q;

    always_comb begin
      increment                   = '0;
      increment[STAT_CYCLES]      = 3'(busy_i);
      increment[STAT_STEPS]       = 3'(cone_stat_i.step);
      increment[STAT_PASSES]      = 3'(box_stat_i.passes);
      increment[STAT_TWO_PASS]    = 3'(box_stat_i.two_pass);
      increment[STAT_REPLAYS]     = 3'(rayq_stat_i.issue_replay);
      increment[STAT_TOKENS]      = 3'(rayq_stat_i.issue_token);
      increment[STAT_LOOKUPS]     = bcache_stat_i.lookups;
      increment[STAT_HITS]        = bcache_stat_i.hits;
      increment[STAT_MISSES]      = bcache_stat_i.misses;
      increment[STAT_CONFLICTS]   = bcache_stat_i.conflicts;
      increment[STAT_RAYS]        = 3'(result_accept);
      increment[STAT_FILLS]       = 3'(bcache_stat_i.fill);
      increment[STAT_ADMITS]      = 3'(rayq_stat_i.admit);
      increment[STAT_COMMIT_WAIT] = 3'(rayq_stat_i.commit_wait);
    end

    // COMMIT_WAIT restarts at 1 in the first waiting cycle and holds once the wait ends
    assign commit_wait_rise = rayq_stat_i.commit_wait && !commit_wait_q;

    // Event register
    // The events are registered to keep the counter adders off the late
    // paths from the other units. Events in the cycle of a clear are dropped,
    // so a counter still reads 0 from the cycle after the clear.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        increment_q        <= '0;
        commit_wait_q      <= 1'b0;
        commit_wait_rise_q <= 1'b0;
      end else begin
        commit_wait_q      <= rayq_stat_i.commit_wait;
        increment_q        <= stat_clear_i ? '0 : increment;
        commit_wait_rise_q <= commit_wait_rise && !stat_clear_i;
      end
    end

    // Counters
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= '0;
      end else if (stat_clear_i) begin
        count_q <= '0;
      end else begin
        for (int i = 0; i < STAT_COUNTERS; i++) begin
          if (i == STAT_COMMIT_WAIT && commit_wait_rise_q) begin
            count_q[i] <= 32'd1;
          end else begin
            count_q[i] <= count_q[i] + 32'(increment_q[i]);
          end
        end
      end
    end

    assign stats_o = count_q;

    logic unused_stats;
    assign unused_stats = ^{rayq_stat_i.issue_step, rayq_stat_i.issue_finish,
                            bcache_stat_i.turn_start, bcache_stat_i.turn_end,
                            bcache_stat_i.turn_slot};
  end else begin : g_no_stats
    assign stats_o = '0;

    logic unused_stats;
    assign unused_stats = ^{rayq_stat_i, box_stat_i, bcache_stat_i, cone_stat_i, busy_i,
                            stat_clear_i};
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  always_comb begin
    wr_req_valid_o            = '0;
    wr_req_o                  = '0;
    wr_req_valid_o[WR_RESULT] = result_valid;
    wr_req_o[WR_RESULT]       = write_head.request;
    wr_req_valid_o[WR_STATUS] = status_valid_q;
    wr_req_o[WR_STATUS]       = status_request_q;
  end

  assign slot_free_valid_o = slot_free_valid_q;
  assign slot_free_o = slot_free_q;
  assign slot_free_epoch_o = slot_free_epoch_q;
  assign job_complete_o = job_complete_q;

  assign idle_o = !done_valid && queue_count_q == '0 && queue_reading_q == '0 &&
      inflight_q == '0 && !write_valid && !outstanding_valid && entry_valid_q == '0 &&
      !status_valid_q && !slot_free_valid_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Queues
  a_done_never_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      finish_valid_i |-> 32'(queue_count_q) + 32'(head_reserved) < RAYS)
  else $error("chf_result: done queue full at a finish");

  a_done_head_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_reserved <= HEAD_COUNT_W'(HEAD_DEPTH) && (!head_in_valid || head_in_ready))
  else $error("chf_result: done queue head overflow");

  a_done_bypass_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(head_bypass && (queue_read || queue_reading_q != '0)))
  else $error("chf_result: done queue bypass passed a queued slot");

  a_write_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !stage_valid_q || write_in_ready)
  else $error("chf_result: write queue overflow");

  a_inflight_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inflight_q + write_count <= write_count_t'(WRITE_DEPTH))
  else $error("chf_result: drain credits exceeded");

  a_done_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(queue_count_q) <= RAYS)
  else $error("chf_result: done queue count out of range");

  a_outstanding_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding_count <= ($clog2(
      OUTSTANDING + 1
  ))'(OUTSTANDING))
  else $error("chf_result: response queue count out of range");

  // Write handshakes hold until accepted
  a_result_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid && !wr_req_ready_i[WR_RESULT] |=> result_valid && $stable(
      write_head.request
  ))
  else $error("chf_result: result write changed before it was accepted");

  a_status_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_req_valid_o[WR_STATUS] && !wr_req_ready_i[WR_STATUS] |=>
      wr_req_valid_o[WR_STATUS] && $stable(
      wr_req_o[WR_STATUS]
  ))
  else $error("chf_result: status write changed before it was accepted");

  // Responses match requests
  a_result_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !wr_resp_valid_i[WR_RESULT] || outstanding_valid)
  else $error("chf_result: result write response without a write outstanding");

  // A slot is released only by its own result write's response
  a_free_after_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_free_valid_o |-> $past(
      wr_resp_valid_i[WR_RESULT] && outstanding_valid
  ))
  else $error("chf_result: slot %0d released before its write response", slot_free_o);

  a_status_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !wr_resp_valid_i[WR_STATUS] || (entry_valid_q[head_ptr_q] && issued_q[head_ptr_q]))
  else $error("chf_result: status write response without a write outstanding");

  // Job protocol from the ray queue
  entry_t start_entry;
  entry_t close_entry;
  entry_t admit_entry;
  entry_t drain_entry;
  logic   start_and_close;

  assign start_entry = entry_of(job_start_i.completion);
  assign close_entry = entry_of(job_admitted_i.completion);
  assign admit_entry = entry_of(admit_i.completion);
  assign drain_entry = entry_of(read_record.completion);
  assign start_and_close = job_start_valid_i && job_start_i.completion == job_admitted_i.completion;

  a_job_start_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_start_valid_i |-> int'(job_start_i.completion) < COMPLETIONS &&
      !entry_valid_q[start_entry])
  else $error("chf_result: job_start for entry %0d, which is in use", job_start_i.completion);

  a_job_admitted_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_admitted_valid_i |-> entry_valid_q[close_entry] || start_and_close)
  else $error("chf_result: job_admitted for entry %0d without job_start", close_entry);

  a_job_admitted_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_admitted_valid_i |-> !closed_q[close_entry] || start_and_close)
  else $error("chf_result: second job_admitted for entry %0d", close_entry);

  a_admit_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      admit_valid_i |-> entry_valid_q[admit_entry] && !closed_q[admit_entry])
  else $error("chf_result: ray admitted for entry %0d outside its admission", admit_entry);

  a_drain_job_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !read_valid || entry_valid_q[drain_entry])
  else $error("chf_result: result of slot %0d names an entry not in use", read_slot);

  a_status_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_ready |-> status_addr[1:0] == 2'b00)
  else $error("chf_result: status address %h is not word aligned", status_addr);

  // Admissions counted per entry match the count at close
  logic [31:0] admits_q[COMPLETIONS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < COMPLETIONS; c++) admits_q[c] <= '0;
    end else begin
      if (job_start_valid_i) admits_q[start_entry] <= '0;
      if (admit_valid_i) admits_q[admit_entry] <= admits_q[admit_entry] + 32'd1;
    end
  end

  a_admitted_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_admitted_valid_i && !start_and_close |-> admits_q[close_entry] ==
      job_admitted_i.admitted)
  else
    $error(
        "chf_result: entry %0d closed with %0d rays, %0d admitted",
        close_entry,
        job_admitted_i.admitted,
        admits_q[close_entry]
    );

  for (genvar c = 0; c < COMPLETIONS; c++) begin : g_entry_checks
    a_pending_no_underflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(g_entry[c].response && !g_entry[c].admit && pending_q[c] == '0))
    else $error("chf_result: entry %0d has more responses than admitted rays", c);
  end

  // Exactly one result per admitted ray
  logic       [RAYS-1:0] occupied_q;
  logic       [RAYS-1:0] finished_q;
  ray_index_t            admit_ray;
  ray_index_t            finish_ray;
  ray_index_t            free_ray;

  assign admit_ray  = ray_of(admit_i.slot);
  assign finish_ray = ray_of(finish_i.slot);
  assign free_ray   = ray_of(slot_free_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupied_q <= '0;
      finished_q <= '0;
    end else begin
      if (slot_free_valid_q) begin
        occupied_q[free_ray] <= 1'b0;
        finished_q[free_ray] <= 1'b0;
      end
      if (admit_valid_i) occupied_q[admit_ray] <= 1'b1;
      if (finish_valid_i) finished_q[finish_ray] <= 1'b1;
    end
  end

  a_slot_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(admit_valid_i && int'(admit_i.slot) >= RAYS) &&
      !(finish_valid_i && int'(finish_i.slot) >= RAYS))
  else $error("chf_result: slot number out of range");

  a_admit_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(admit_valid_i && occupied_q[admit_ray]))
  else $error("chf_result: slot %0d admitted while occupied", admit_i.slot);

  a_finish_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(finish_valid_i && (finished_q[finish_ray] || !occupied_q[finish_ray])))
  else $error("chf_result: slot %0d finished twice or without admission", finish_i.slot);
`endif

endmodule
