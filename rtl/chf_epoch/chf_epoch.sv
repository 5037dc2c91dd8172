// ============================================================================
// chf_epoch.sv : epoch slots, reference counts and commit
// ============================================================================

module chf_epoch
  import chf_pkg::*;
#(
    parameter chf_cfg_t CFG = CHF_CFG
) (
    input logic clk_i,
    input logic rst_ni,
    input staging_t staging_i,
    output logic record_read_o,
    output inst_t record_index_o,
    input inst_record_t record_i,
    input logic commit_i,
    output logic staging_busy_o,
    output logic commit_pending_o,
    output seq_t current_seq_o,
    output logic retire_valid_o,
    output seq_t retire_seq_o,
    output rayq_params_t [MAX_EPOCHS-1:0] rayq_params_o,
    output fold_params_t [MAX_EPOCHS-1:0] fold_params_o,
    output cone_params_t [MAX_EPOCHS-1:0] cone_params_o,
    output cache_params_t [MAX_EPOCHS-1:0] cache_params_o,
    input logic [4:0] ring_log2_i,
    input logic [15:0] ring_tail_i,
    input logic [15:0] fetch_ptr_i,
    input logic job_fetched_i,
    input logic lookup_valid_i,
    input seq_t lookup_seq_i,
    output epoch_state_e lookup_state_o,
    output epoch_t lookup_slot_o,
    input logic ray_admit_i,
    input epoch_t ray_admit_epoch_i,
    input logic ray_free_i,
    input epoch_t ray_free_epoch_i,
    input logic job_ref_i,
    input epoch_t job_ref_epoch_i,
    input logic job_unref_i,
    input epoch_t job_unref_epoch_i,
    output logic token_request_o,
    output epoch_t token_epoch_o,
    input logic token_done_valid_i,
    input token_done_t token_done_i,
    input logic box_token_valid_i,
    input inst_t box_token_index_i,
    output box_view_t box_token_view_o,
    input logic xform_token_valid_i,
    input inst_t xform_token_index_i,
    output xform_view_t xform_token_view_o,
    input inst_t cache_token_index_i,
    output inval_entry_t cache_token_inval_o
);

  localparam int unsigned SLOTS = CFG.epoch_slots;
  localparam int unsigned COUNT_W = $clog2(ray_slots(CFG) + CFG.jobs + 1);
  localparam int unsigned FUTURE_WINDOW = 128;

  localparam int unsigned SLOT_INDEX_W = SLOTS > 1 ? $clog2(SLOTS) : 1;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [15:0] ring_count_t;
  typedef logic [SLOT_INDEX_W-1:0] slot_index_t;

  // Builds with fewer slots drop the high epoch bits, which the range
  // assertions check to be zero.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic slot_index_t slot_of(epoch_t epoch);
    return slot_index_t'(epoch);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic ring_count_t ring_mask(logic [4:0] log2);
    if (log2 >= 5'd16) return 16'hFFFF;
    return 16'((17'd1 << log2) - 17'd1);
  endfunction

  if (SLOTS < 1 || SLOTS > MAX_EPOCHS) begin : g_slots_check
    $error("chf_epoch: epoch_slots must be 1 to %0d", MAX_EPOCHS);
  end

  // ==========================================================================
  // Slot state
  // ==========================================================================

  logic        [SLOTS-1:0] live_q;
  logic        [SLOTS-1:0] superseded_q;
  logic        [SLOTS-1:0] tokens_busy_q;
  seq_t                    seq_q            [SLOTS];
  scalars_t                scalars_q        [SLOTS];
  count_t                  refcount_q       [SLOTS];
  ring_count_t             awaiting_lookup_q[SLOTS];
  logic                    pending_q;
  seq_t                    current_q;
  logic                    token_request_q;
  epoch_t                  token_epoch_q;
  logic                    retire_valid_q;
  seq_t                    retire_seq_q;

  // ==========================================================================
  // Commit
  // ==========================================================================

  logic                    any_free;
  epoch_t                  free_index;
  logic                    take;
  logic                    window_full;
  seq_t                    next_seq;
  ring_count_t             posted;
  ring_count_t             snapshot;

  // Lowest free slot
  always_comb begin
    any_free   = 1'b0;
    free_index = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (!live_q[s]) begin
        any_free   = 1'b1;
        free_index = epoch_t'(s);
      end
    end
  end

  // Held while the newest epoch is 127 ahead of the oldest unretired one, so
  // that unretired sequence numbers never alias
  assign window_full = seq_t'(current_q - retire_seq_q) >= seq_t'(FUTURE_WINDOW);
  assign take        = any_free && !window_full && (pending_q || commit_i);
  assign next_seq    = current_q + seq_t'(1);

  // Entries posted and not yet looked up. job_fetched pulses at the first
  // lookup of a job, and a pulse in the snapshot cycle is taken off here.
  assign posted      = (ring_tail_i - fetch_ptr_i) & ring_mask(ring_log2_i);
  assign snapshot    = (job_fetched_i && posted != '0) ? posted - ring_count_t'(1) : posted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q       <= 1'b0;
      current_q       <= '0;
      token_request_q <= 1'b0;
      token_epoch_q   <= '0;
    end else begin
      if (take) begin
        pending_q <= 1'b0;
        current_q <= next_seq;
      end else if (commit_i) begin
        pending_q <= 1'b1;
      end
      token_request_q <= take;
      if (take) token_epoch_q <= free_index;
    end
  end

  // ==========================================================================
  // Reference counts
  // ==========================================================================

  logic [SLOTS-1:0][1:0] count_up;
  logic [SLOTS-1:0][1:0] count_down;

  for (genvar s = 0; s < SLOTS; s++) begin : g_count_events
    assign count_up[s] = 2'(ray_admit_i && ray_admit_epoch_i == epoch_t'(s)) +
        2'(job_ref_i && job_ref_epoch_i == epoch_t'(s));
    assign count_down[s] = 2'(ray_free_i && ray_free_epoch_i == epoch_t'(s)) +
        2'(job_unref_i && job_unref_epoch_i == epoch_t'(s));
  end

  // ==========================================================================
  // Lookup
  // ==========================================================================

  logic   lookup_hit;
  epoch_t lookup_index;
  seq_t   lookup_distance;

  always_comb begin
    lookup_hit   = 1'b0;
    lookup_index = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (live_q[s] && seq_q[s] == lookup_seq_i) begin
        lookup_hit   = 1'b1;
        lookup_index = epoch_t'(s);
      end
    end
  end

  assign lookup_distance = lookup_seq_i - current_q;

  // A waiting job holds back the lookup of every job behind it, so a
  // superseded slot with jobs still to be looked up can only be released after
  // the waiter binds. With every slot held that way no commit can ever take
  // one. The count drops one cycle after job_fetched, so the cycle of the
  // pulse is left out. A waiter whose own epoch takes the last slot hits it
  // and binds, because a hit outranks the stall.
  logic [SLOTS-1:0] slot_held;
  logic             stalled;

  for (genvar s = 0; s < SLOTS; s++) begin : g_held
    assign slot_held[s] = live_q[s] && (!superseded_q[s] || awaiting_lookup_q[s] != '0);
  end

  assign stalled = (&slot_held) && !job_fetched_i;

  always_comb begin
    if (lookup_hit) begin
      lookup_state_o = EPOCH_LIVE;
    end else if (lookup_distance != '0 && lookup_distance < seq_t'(FUTURE_WINDOW)) begin
      lookup_state_o = stalled ? EPOCH_STALLED : EPOCH_FUTURE;
    end else begin
      lookup_state_o = EPOCH_RETIRED;
    end
  end

  assign lookup_slot_o = lookup_index;

  // ==========================================================================
  // Retirement
  // ==========================================================================

  logic [SLOTS-1:0] release_pick;
  logic [SLOTS-1:0] expected_live;
  logic             retire_any;
  seq_t             retire_expected;

  // A slot is released by its own epoch's conditions, so a live older epoch
  // never holds a commit pending behind idle younger ones. A lookup that hits
  // the slot holds it for one cycle, because its bind reaches job_ref_i in
  // the next cycle.
  for (genvar s = 0; s < SLOTS; s++) begin : g_release
    assign release_pick[s] = live_q[s] && superseded_q[s] && !tokens_busy_q[s] &&
        awaiting_lookup_q[s] == '0 && refcount_q[s] == '0 && count_up[s] == '0 &&
        !(lookup_valid_i && lookup_hit && lookup_index == epoch_t'(s));
    assign expected_live[s] = live_q[s] && seq_q[s] == retire_expected;
  end

  // Retirements are reported in sequence order. Every committed epoch that
  // holds no slot has been released, so the successor of the last retired
  // epoch retires once no slot holds it.
  assign retire_expected = retire_seq_q + seq_t'(1);
  assign retire_any      = current_q != retire_seq_q && expected_live == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_valid_q <= 1'b0;
      retire_seq_q   <= '0;
    end else begin
      retire_valid_q <= retire_any;
      if (retire_any) retire_seq_q <= retire_expected;
    end
  end

  // ==========================================================================
  // Slot update
  // ==========================================================================

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    logic take_slot;
    logic supersede;
    logic tokens_finished;

    assign take_slot = take && free_index == epoch_t'(s);
    assign supersede = take && live_q[s] && !superseded_q[s];
    assign tokens_finished = token_done_valid_i && token_done_i.last &&
        token_done_i.epoch == epoch_t'(s);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        live_q[s]            <= 1'b0;
        superseded_q[s]      <= 1'b0;
        tokens_busy_q[s]     <= 1'b0;
        seq_q[s]             <= '0;
        refcount_q[s]        <= '0;
        awaiting_lookup_q[s] <= '0;
      end else begin
        if (take_slot) begin
          live_q[s]        <= 1'b1;
          superseded_q[s]  <= 1'b0;
          tokens_busy_q[s] <= 1'b1;
          seq_q[s]         <= next_seq;
        end else if (release_pick[s]) begin
          live_q[s]       <= 1'b0;
          superseded_q[s] <= 1'b0;
        end else if (supersede) begin
          superseded_q[s] <= 1'b1;
        end

        if (tokens_finished) tokens_busy_q[s] <= 1'b0;

        if (supersede) begin
          awaiting_lookup_q[s] <= snapshot;
        end else if (superseded_q[s] && job_fetched_i && awaiting_lookup_q[s] != '0) begin
          awaiting_lookup_q[s] <= awaiting_lookup_q[s] - ring_count_t'(1);
        end

        refcount_q[s] <= refcount_q[s] + count_t'(count_up[s]) - count_t'(count_down[s]);
      end
    end

    // Scalars are reset so that no unknown reaches a unit reading a free slot
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        scalars_q[s] <= '0;
      end else if (take_slot) begin
        scalars_q[s] <= staging_i.scalars;
      end
    end
  end

  // ==========================================================================
  // Epoch copy
  // ==========================================================================

  // The instance records are read from the bank of chf_regs, one per cycle
  // from the cycle after a commit takes its slot, into a RAM per consumer.
  // Record k is written k + RAM_READ_LATENCY + 1 cycles after the take and
  // can be read from the next cycle. Token k reaches chf_box no earlier than
  // k + 6 cycles after the take, so every token finds its record and never
  // reads the row being written. Both copies are mapped to macros, because
  // as flops they took three times the area.
  logic  copy_active_q;
  inst_t copy_index_q;
  logic  copy_valid;
  inst_t copy_index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_active_q <= 1'b0;
      copy_index_q  <= '0;
    end else if (take) begin
      copy_active_q <= 1'b1;
      copy_index_q  <= '0;
    end else if (copy_active_q) begin
      copy_active_q <= copy_index_q != inst_t'(INSTANCES - 1);
      copy_index_q  <= copy_index_q + inst_t'(1);
    end
  end

  assign record_read_o  = copy_active_q;
  assign record_index_o = copy_index_q;

  chf_delay #(
      .T      (inst_t),
      .LATENCY(RAM_READ_LATENCY)
  ) u_copy_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(copy_active_q),
      .data_i (copy_index_q),
      .valid_o(copy_valid),
      .data_o (copy_index)
  );

  chf_ram_1r1w #(
      .DEPTH       (INSTANCES),
      .WIDTH       ($bits(box_view_t)),
      .FORCE_MACROS(1'b1),
      .MAP         (RAM_MACROS)
  ) u_box_copy (
      .clk_i  (clk_i),
      .re_i   (box_token_valid_i),
      .raddr_i(box_token_index_i),
      .rdata_o(box_token_view_o),
      .we_i   (copy_valid),
      .waddr_i(copy_index),
      .wdata_i(box_view(record_i))
  );

  chf_ram_1r1w #(
      .DEPTH       (INSTANCES),
      .WIDTH       ($bits(xform_view_t)),
      .FORCE_MACROS(1'b1),
      .MAP         (RAM_MACROS)
  ) u_xform_copy (
      .clk_i  (clk_i),
      .re_i   (xform_token_valid_i),
      .raddr_i(xform_token_index_i),
      .rdata_o(xform_token_view_o),
      .we_i   (copy_valid),
      .waddr_i(copy_index),
      .wdata_i(xform_view(record_i))
  );

  logic unused_reserved;
  assign unused_reserved = ^record_i.reserved_12;

  // ==========================================================================
  // Outputs
  // ==========================================================================

  always_comb begin
    rayq_params_o = '0;
    for (int s = 0; s < SLOTS; s++) begin
      rayq_params_o[s].live       = live_q[s];
      rayq_params_o[s].inst_count = scalars_q[s].inst_count;
    end
  end

  // Unit views
  always_comb begin
    fold_params_o  = '0;
    cone_params_o  = '0;
    cache_params_o = '0;
    for (int s = 0; s < SLOTS; s++) begin
      // A build without smooth blending gives the fold a zero view, which
      // chf_fold checks, so that the fold reads every bit it is given
      if (CFG.smooth_blend) begin
        fold_params_o[s].blend_radius = scalars_q[s].blend_radius[19:0];
        fold_params_o[s].blend_factor = scalars_q[s].blend_factor;
      end
      cone_params_o[s].k                = scalars_q[s].k;
      cone_params_o[s].epsilon          = scalars_q[s].epsilon;
      cone_params_o[s].step_limit       = scalars_q[s].step_limit;
      cone_params_o[s].step_scale       = scalars_q[s].step_scale;
      cache_params_o[s].ind_base        = scalars_q[s].ind_base[ADDR_W-1:1];
      cache_params_o[s].ind_inval_base  = scalars_q[s].ind_inval_base[ADDR_W-1:$clog2(BEAT_BYTES)];
      cache_params_o[s].ind_inval_lines = scalars_q[s].ind_inval_lines;
    end
  end

  assign staging_busy_o      = pending_q || (tokens_busy_q != '0);
  assign commit_pending_o    = pending_q;
  assign current_seq_o       = current_q;
  assign retire_valid_o      = retire_valid_q;
  assign retire_seq_o        = retire_seq_q;
  assign token_request_o     = token_request_q;
  assign token_epoch_o       = token_epoch_q;

  // The staging bank cannot change while tokens are in flight
  assign cache_token_inval_o = staging_i.inval[cache_token_index_i];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Commit handshake with the register file
  a_commit_not_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(commit_i && staging_busy_o))
  else $error("chf_epoch: COMMIT accepted while the staging bank is busy");

  // A copy ends before the next can start, because the bank stays busy
  // until the last token is done
  a_copy_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> !copy_active_q && !copy_valid)
  else $error("chf_epoch: an epoch copy started while another was running");

  // A token reads its record after the copy has written it
  logic [INSTANCES-1:0] copied_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copied_q <= '0;
    end else if (take) begin
      copied_q <= '0;
    end else if (copy_valid) begin
      copied_q[copy_index] <= 1'b1;
    end
  end

  a_box_token_copied :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      box_token_valid_i |-> copied_q[box_token_index_i])
  else $error("chf_epoch: box token %0d read its record before the copy", box_token_index_i);

  a_xform_token_copied :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      xform_token_valid_i |-> copied_q[xform_token_index_i])
  else
    $error("chf_epoch: transform token %0d read its record before the copy", xform_token_index_i);

  a_copy_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_read_o |-> staging_busy_o)
  else $error("chf_epoch: epoch copy read while the staging bank is not busy");

  a_busy_after_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_i |=> staging_busy_o)
  else $error("chf_epoch: staging bank not busy after a commit");

  // Slot numbers of the event ports
  slot_index_t token_done_slot;
  slot_index_t admit_slot;
  slot_index_t ref_slot;
  slot_index_t free_slot;
  slot_index_t unref_slot;
  slot_index_t request_slot;
  ring_count_t fetch_ptr_next;

  assign token_done_slot = slot_of(token_done_i.epoch);
  assign admit_slot      = slot_of(ray_admit_epoch_i);
  assign ref_slot        = slot_of(job_ref_epoch_i);
  assign free_slot       = slot_of(ray_free_epoch_i);
  assign unref_slot      = slot_of(job_unref_epoch_i);
  assign request_slot    = slot_of(token_epoch_o);
  assign fetch_ptr_next  = (fetch_ptr_i + 16'd1) & ring_mask(ring_log2_i);

  a_token_done_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !token_done_valid_i || tokens_busy_q[token_done_slot])
  else $error("chf_epoch: token_done for slot %0d without tokens in flight", token_done_i.epoch);

  a_token_last_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      token_done_valid_i |-> token_done_i.last == (token_done_i.index == inst_t'(INSTANCES - 1)))
  else $error("chf_epoch: token_done last flag does not match index %0d", token_done_i.index);

  a_staging_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) staging_busy_o |=> $stable(staging_i))
  else $error("chf_epoch: staging bank changed while busy");

  // The fetch pointer moves exactly at the edge that ends a job_fetched cycle
  a_fetch_ptr_steps :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_fetched_i |=> fetch_ptr_i == $past(
      fetch_ptr_next
  ))
  else $error("chf_epoch: fetch pointer did not advance after job_fetched");

  a_fetch_ptr_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !job_fetched_i |=> $stable(fetch_ptr_i))
  else $error("chf_epoch: fetch pointer moved without job_fetched");

  // Reference events name live slots
  a_admit_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ray_admit_i |-> int'(ray_admit_epoch_i) < SLOTS && live_q[admit_slot])
  else $error("chf_epoch: ray admitted under slot %0d, which is not live", ray_admit_epoch_i);

  a_job_ref_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_ref_i |-> int'(job_ref_epoch_i) < SLOTS && live_q[ref_slot])
  else $error("chf_epoch: job bound to slot %0d, which is not live", job_ref_epoch_i);

  a_free_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ray_free_i |-> int'(ray_free_epoch_i) < SLOTS && live_q[free_slot])
  else $error("chf_epoch: ray freed under slot %0d, which is not live", ray_free_epoch_i);

  a_job_unref_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_unref_i |-> int'(job_unref_epoch_i) < SLOTS && live_q[unref_slot])
  else $error("chf_epoch: job unbound from slot %0d, which is not live", job_unref_epoch_i);

  a_token_epoch_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      token_request_o |-> live_q[request_slot] && tokens_busy_q[request_slot])
  else $error("chf_epoch: token request for a slot that is not live");

  // Per-slot invariants, one expression each so that a formal tool can take them
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_checks
    a_retire_count_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(release_pick[s] && refcount_q[s] != '0))
    else $error("chf_epoch: slot %0d released with %0d references", s, refcount_q[s]);

    a_retire_fetched :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(release_pick[s] && (awaiting_lookup_q[s] != '0 || !superseded_q[s])))
    else $error("chf_epoch: slot %0d released before it was superseded and drained", s);

    a_count_no_underflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        {1'b0, refcount_q[s]} + (COUNT_W + 1)'(count_up[s]) >= (COUNT_W + 1)'(count_down[s]))
    else $error("chf_epoch: slot %0d reference count underflow", s);

    a_count_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        {1'b0, refcount_q[s]} + (COUNT_W + 1)'(count_up[s]) - (COUNT_W + 1)'(count_down[s])
        < (COUNT_W + 1)'(1 << COUNT_W))
    else $error("chf_epoch: slot %0d reference count overflow", s);

    a_free_slot_unreferenced :
    assert property (@(posedge clk_i) disable iff (!rst_ni) live_q[s] || refcount_q[s] == '0)
    else $error("chf_epoch: free slot %0d holds %0d references", s, refcount_q[s]);

    a_free_slot_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        live_q[s] || (!superseded_q[s] && !tokens_busy_q[s]))
    else $error("chf_epoch: free slot %0d is superseded or has tokens in flight", s);

    // A live epoch is always younger than the last one reported retired
    a_live_unretired :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        live_q[s] |-> seq_q[s] != retire_seq_q &&
        seq_t'(seq_q[s] - retire_seq_q) <= seq_t'(FUTURE_WINDOW))
    else $error("chf_epoch: slot %0d holds epoch %0d, already retired", s, seq_q[s]);

    for (genvar other = s + 1; other < SLOTS; other++) begin : g_unique
      a_unique_seq :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(live_q[s] && live_q[other] && seq_q[s] == seq_q[other]))
      else $error("chf_epoch: slots %0d and %0d share a sequence number", s, other);
    end
  end

  a_retire_committed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_t'(current_q - retire_seq_q) <= seq_t'(FUTURE_WINDOW))
  else $error("chf_epoch: retired epoch %0d is ahead of epoch %0d", retire_seq_q, current_q);

  a_retire_in_sequence :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire_valid_o |-> retire_seq_o == $past(
      retire_seq_o
  ) + seq_t'(1))
  else $error("chf_epoch: epoch %0d retired out of sequence", retire_seq_o);

  // A stall holds only while no slot can be taken or released
  a_stall_final :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stalled |-> !take && release_pick == '0)
  else $error("chf_epoch: a slot was taken or released while every slot was held");

  // At most one slot carries the newest epoch and is not superseded
  a_one_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(live_q & ~superseded_q) <= 1)
  else $error("chf_epoch: more than one live slot is not superseded");
`endif

  // ==========================================================================
  // Formal properties
  // ==========================================================================

`ifdef CHF_FORMAL
  `define CHF_EPOCH_PROPERTIES
`elsif SYNTHESIS
`else
  `define CHF_EPOCH_PROPERTIES
`endif

`ifdef CHF_EPOCH_PROPERTIES
  logic     [SLOTS-1:0] held_q;
  seq_t                 held_seq_q     [SLOTS];
  scalars_t             held_scalars_q [SLOTS];
  seq_t                 retired_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q         <= '0;
      retired_prev_q <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        held_seq_q[s]     <= '0;
        held_scalars_q[s] <= '0;
      end
    end else begin
      retired_prev_q <= retire_seq_q;
      for (int s = 0; s < SLOTS; s++) begin
        held_q[s]         <= live_q[s] && refcount_q[s] != '0;
        held_seq_q[s]     <= seq_q[s];
        held_scalars_q[s] <= scalars_q[s];
      end
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_formal_slot
    // No epoch is released with a reference or one arriving
    f_release_unreferenced :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(release_pick[s] && (refcount_q[s] != '0 || count_up[s] != '0)));

    // A referenced slot keeps its epoch, so every read sees the admission epoch
    f_held_epoch_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !held_q[s] || (live_q[s] && seq_q[s] == held_seq_q[s] &&
        scalars_q[s] == held_scalars_q[s]));

    f_referenced_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni) live_q[s] || refcount_q[s] == '0);

    // Live epochs lie after the last retired one and up to the newest
    f_live_unretired :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !live_q[s] || (seq_q[s] != retire_seq_q &&
        seq_t'(seq_q[s] - retire_seq_q) <= seq_t'(current_q - retire_seq_q)));
  end

  // Retirements advance one sequence number at a time
  f_retire_in_sequence :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      retire_seq_q == seq_t'(retired_prev_q + seq_t'(retire_valid_q)));

  f_retire_behind_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_t'(current_q - retire_seq_q) <= seq_t'(FUTURE_WINDOW));
  `undef CHF_EPOCH_PROPERTIES
`endif

endmodule
