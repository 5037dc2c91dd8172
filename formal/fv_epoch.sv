// ============================================================================
// fv_epoch.sv : formal harness of chf_epoch
// ============================================================================

module fv_epoch
  import chf_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input scalars_t        scalars_i,
    input logic            commit_i,
    input logic     [15:0] ring_tail_i,
    input logic            job_fetched_i,
    input logic            lookup_valid_i,
    input seq_t            lookup_seq_i,
    input logic            ray_admit_i,
    input epoch_t          ray_admit_epoch_i,
    input logic            ray_free_i,
    input epoch_t          ray_free_epoch_i,
    input logic            job_ref_i,
    input logic            job_unref_i,
    input epoch_t          job_unref_epoch_i,
    input logic            token_done_valid_i
);

  localparam chf_cfg_t CFG = CHF_CFG_FORMAL;
  localparam int unsigned SLOTS = CFG.epoch_slots;
  localparam logic [4:0] RING_LOG2 = 5'd3;

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic initial_q = 1'b1;

  always @(posedge clk_i) initial_q <= 1'b0;

  // Reset in the first cycle, and at any time later
  always_comb begin
    if (initial_q) assume (!rst_ni);
  end

  // ==========================================================================
  // Unit
  // ==========================================================================

  staging_t                      staging;
  logic                          staging_busy;
  logic                          commit_pending;
  seq_t                          current_seq;
  logic                          retire_valid;
  seq_t                          retire_seq;
  rayq_params_t [MAX_EPOCHS-1:0] params;
  logic         [          15:0] fetch_ptr_q;
  epoch_state_e                  lookup_state;
  epoch_t                        lookup_slot;
  logic                          token_request;
  epoch_t                        token_epoch;
  token_done_t                   token_done;
  logic                          lookup_live_q;
  epoch_t                        lookup_slot_q;

  always_comb begin
    staging         = '0;
    staging.scalars = scalars_i;
  end

  chf_epoch #(
      .CFG(CFG)
  ) u_epoch (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .staging_i          (staging),
      .commit_i           (commit_i),
      .staging_busy_o     (staging_busy),
      .commit_pending_o   (commit_pending),
      .current_seq_o      (current_seq),
      .retire_valid_o     (retire_valid),
      .retire_seq_o       (retire_seq),
      .rayq_params_o      (params),
      .fold_params_o      (),
      .cone_params_o      (),
      .cache_params_o     (),
      .ring_log2_i        (RING_LOG2),
      .ring_tail_i        (ring_tail_i),
      .fetch_ptr_i        (fetch_ptr_q),
      .job_fetched_i      (job_fetched_i),
      .lookup_valid_i     (lookup_valid_i),
      .lookup_seq_i       (lookup_seq_i),
      .lookup_state_o     (lookup_state),
      .lookup_slot_o      (lookup_slot),
      .ray_admit_i        (ray_admit_i),
      .ray_admit_epoch_i  (ray_admit_epoch_i),
      .ray_free_i         (ray_free_i),
      .ray_free_epoch_i   (ray_free_epoch_i),
      .job_ref_i          (job_ref_i),
      .job_ref_epoch_i    (lookup_slot_q),
      .job_unref_i        (job_unref_i),
      .job_unref_epoch_i  (job_unref_epoch_i),
      .token_request_o    (token_request),
      .token_epoch_o      (token_epoch),
      .token_done_valid_i (token_done_valid_i),
      .token_done_i       (token_done),
      .box_token_valid_i  (1'b0),
      .box_token_index_i  ('0),
      .box_token_view_o   (),
      .xform_token_valid_i(1'b0),
      .xform_token_index_i('0),
      .xform_token_view_o (),
      .cache_token_index_i('0),
      .cache_token_inval_o()
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  // Job fetch pointer of chf_rayq
  logic [15:0] posted;

  assign posted = (ring_tail_i - fetch_ptr_q) & 16'h0007;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fetch_ptr_q <= '0;
    else if (job_fetched_i) fetch_ptr_q <= (fetch_ptr_q + 16'd1) & 16'h0007;
  end

  // A bind follows a lookup that found a live slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_live_q <= 1'b0;
      lookup_slot_q <= '0;
    end else begin
      lookup_live_q <= lookup_valid_i && lookup_state == EPOCH_LIVE;
      lookup_slot_q <= lookup_slot;
    end
  end

  // Copy tokens leave in index order, one sequence per commit
  logic   token_busy_q;
  epoch_t token_epoch_q;
  inst_t  token_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_busy_q  <= 1'b0;
      token_epoch_q <= '0;
      token_index_q <= '0;
    end else if (token_request) begin
      token_busy_q  <= 1'b1;
      token_epoch_q <= token_epoch;
      token_index_q <= '0;
    end else if (token_done_valid_i) begin
      token_index_q <= token_index_q + 1'b1;
      if (token_done.last) token_busy_q <= 1'b0;
    end
  end

  assign token_done = '{
          epoch: token_epoch_q,
          index: token_index_q,
          last: token_index_q == inst_t'(INSTANCES - 1)
      };

  // Reference counts seen by the environment
  logic [3:0] rays_q[SLOTS];
  logic [2:0] jobs_q[SLOTS];
  logic [4:0] rays_total;
  logic [3:0] jobs_total;

  always_comb begin
    rays_total = '0;
    jobs_total = '0;
    for (int s = 0; s < SLOTS; s++) begin
      rays_total += 5'(rays_q[s]);
      jobs_total += 4'(jobs_q[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < SLOTS; s++) begin
        rays_q[s] <= '0;
        jobs_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        rays_q[s] <= rays_q[s] + 4'(ray_admit_i && ray_admit_epoch_i == epoch_t'(s))
            - 4'(ray_free_i && ray_free_epoch_i == epoch_t'(s));
        jobs_q[s] <= jobs_q[s] + 3'(job_ref_i && lookup_slot_q == epoch_t'(s))
            - 3'(job_unref_i && job_unref_epoch_i == epoch_t'(s));
      end
    end
  end

  // ==========================================================================
  // Assumptions
  // ==========================================================================

  // The register file refuses COMMIT and staging writes while the bank is busy
  logic     busy_q;
  scalars_t scalars_q;

  always_ff @(posedge clk_i) begin
    busy_q    <= staging_busy;
    scalars_q <= scalars_i;
  end

  always_comb begin
    if (rst_ni) begin
      assume (!(commit_i && staging_busy));
      if (busy_q && !initial_q) assume (scalars_i == scalars_q);
      assume (!(job_fetched_i && posted == '0));
      assume (!job_ref_i || (lookup_live_q && jobs_total < 4'(CFG.jobs)));
      assume (!job_unref_i || (int'(job_unref_epoch_i) < SLOTS && jobs_q[job_unref_epoch_i] != '0));
      assume (!ray_admit_i || (int'(ray_admit_epoch_i) < SLOTS && jobs_q[ray_admit_epoch_i] != '0
          && rays_total < 5'(ray_slots(
          CFG
      ))));
      assume (!ray_free_i || (int'(ray_free_epoch_i) < SLOTS && rays_q[ray_free_epoch_i] != '0));
      assume (!token_done_valid_i || token_busy_q);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    // An epoch with a job or a ray outstanding stays live
    p_outstanding_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (rays_q[s] == '0 && jobs_q[s] == '0) || params[s].live);

    // The unit's count is the environment's
    l_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        u_epoch.refcount_q[s] == 4'(rays_q[s]) + 4'(jobs_q[s]));
  end

  l_tokens :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (token_busy_q || token_request) == (u_epoch.tokens_busy_q != '0) &&
      u_epoch.tokens_busy_q != 2'b11 &&
      (!token_busy_q || u_epoch.tokens_busy_q[token_epoch_q[0]]) &&
      !(token_busy_q && token_request) &&
      (!token_request || u_epoch.tokens_busy_q[token_epoch[0]]) &&
      !token_epoch_q[1] && !token_epoch[1] &&
      (!u_epoch.pending_q || (!token_busy_q && !token_request)));

  l_environment :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !lookup_slot_q[1] && (!lookup_live_q || u_epoch.live_q[lookup_slot_q[0]]) &&
      rays_total <= 5'(ray_slots(
      CFG
  )) && jobs_total <= 4'(CFG.jobs));

  logic unused;
  assign unused = ^{commit_pending, current_seq, retire_valid, retire_seq, lookup_slot};

  // ==========================================================================
  // Covers
  // ==========================================================================

  // Epoch slots that held a ray since their last release
  logic [SLOTS-1:0] served_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      served_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (ray_admit_i && ray_admit_epoch_i == epoch_t'(s)) served_q[s] <= 1'b1;
        else if (u_epoch.release_pick[s]) served_q[s] <= 1'b0;
      end
    end
  end

  c_commit_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni) u_epoch.take && u_epoch.pending_q);

  c_both_live :
  cover property (@(posedge clk_i) disable iff (!rst_ni) u_epoch.live_q == '1);

  c_lookup_stalled :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      lookup_valid_i && lookup_state == EPOCH_STALLED);

  c_lookup_future :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      lookup_valid_i && lookup_state == EPOCH_FUTURE);

  c_tokens_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni) token_done_valid_i && token_done.last);

  c_ray_and_job :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rays_q[0] != '0 && jobs_q[0] != '0);

  c_awaiting_lookup :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_epoch.superseded_q[0] && u_epoch.awaiting_lookup_q[0] != '0);

  c_release_served :
  cover property (@(posedge clk_i) disable iff (!rst_ni) u_epoch.release_pick[0] && served_q[0]);

  c_retire :
  cover property (@(posedge clk_i) disable iff (!rst_ni) retire_valid);

endmodule
