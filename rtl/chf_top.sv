// ============================================================================
// chf_top.sv : Chiffonade-RTU top level
// ============================================================================

module chf_top
  import chf_pkg::*;
#(
    parameter chf_cfg_t CFG         = CHF_CFG,
    parameter type      axi_req_t   = chf_pkg::axi_req_t,
    parameter type      axi_resp_t  = chf_pkg::axi_resp_t,
    parameter type      axil_req_t  = chf_pkg::axil_req_t,
    parameter type      axil_resp_t = chf_pkg::axil_resp_t
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  axil_req_t  axil_req_i,
    output axil_resp_t axil_resp_o,
    output axi_req_t   axi_req_o,
    input  axi_resp_t  axi_resp_i,
    output logic       irq_o
);

  // General ray slots and the reserved slots above them
  localparam int unsigned SLOTS = ray_slots(CFG);

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic rst_n;

  chf_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // ==========================================================================
  // Nets
  // ==========================================================================

  // Registers
  logic                                    enable;
  addr_t                                   ring_base;
  logic          [              4:0]       ring_log2;
  logic          [             15:0]       ring_tail;
  addr_t                                   atlas_base;
  staging_t                                staging;
  logic                                    record_read;
  inst_t                                   record_index;
  inst_record_t                            record;
  logic                                    commit;
  logic                                    abort_valid;
  logic          [             15:0]       abort_index;
  logic                                    stat_clear;

  // Epochs
  logic                                    staging_busy;
  logic                                    commit_pending;
  seq_t                                    current_seq;
  logic                                    retire_valid;
  seq_t                                    retire_seq;
  rayq_params_t  [   MAX_EPOCHS-1:0]       rayq_params;
  fold_params_t  [   MAX_EPOCHS-1:0]       fold_params;
  cone_params_t  [   MAX_EPOCHS-1:0]       cone_params;
  cache_params_t [   MAX_EPOCHS-1:0]       cache_params;
  logic                                    lookup_valid;
  seq_t                                    lookup_seq;
  epoch_state_e                            lookup_state;
  epoch_t                                  lookup_slot;
  logic                                    token_request;
  epoch_t                                  token_epoch;
  logic                                    box_token_valid;
  inst_t                                   box_token_index;
  box_view_t                               box_token_view;
  logic                                    xform_token_valid;
  inst_t                                   xform_token_index;
  xform_view_t                             xform_token_view;
  inst_t                                   cache_token_index;
  inval_entry_t                            cache_token_inval;

  // Ray queue control
  logic          [             15:0]       fetch_ptr;
  logic                                    job_fetched;
  logic                                    ray_admit;
  epoch_t                                  ray_admit_epoch;
  logic                                    job_ref;
  epoch_t                                  job_ref_epoch;
  logic                                    job_unref;
  epoch_t                                  job_unref_epoch;
  logic                                    admit_valid;
  admit_t                                  admit;
  logic                                    job_start_valid;
  job_start_t                              job_start;
  logic                                    job_admitted_valid;
  job_admitted_t                           job_admitted;
  logic                                    job_abort_valid;
  completion_t                             job_abort;
  logic                                    job_complete;
  logic                                    slot_free_valid;
  slot_t                                   slot_free;
  epoch_t                                  slot_free_epoch;

  // Step pipeline
  logic                                    issue_valid;
  issue_t                                  issue;
  logic          [              1:0]       credit;
  logic                                    pass_valid;
  pass_t                                   pass;
  logic                                    grid_valid;
  grid_pass_t                              grid;
  logic                                    sample_valid;
  sample_pass_t                            sample;
  logic                                    distance_valid;
  dist_pass_t                              distance;
  logic                                    fold_valid;
  fold_t                                   fold;
  logic                                    writeback_valid;
  writeback_t                              writeback;
  logic                                    finish_valid;
  finish_t                                 finish;
  logic                                    token_done_valid;
  token_done_t                             token_done;
  logic                                    wake_valid;
  logic          [        SLOTS-1:0]       wake_mask;

  // Memory ports
  logic          [   RD_SOURCES-1:0]       rd_req_valid;
  logic          [   RD_SOURCES-1:0]       rd_req_ready;
  mem_rd_req_t   [   RD_SOURCES-1:0]       rd_req;
  logic          [   RD_SOURCES-1:0]       rd_beat_valid;
  logic          [   RD_SOURCES-1:0]       rd_beat_ready;
  mem_rd_beat_t  [   RD_SOURCES-1:0]       rd_beat;
  logic          [   WR_SOURCES-1:0]       wr_req_valid;
  logic          [   WR_SOURCES-1:0]       wr_req_ready;
  mem_wr_req_t   [   WR_SOURCES-1:0]       wr_req;
  logic          [   WR_SOURCES-1:0]       wr_resp_valid;
  logic          [   WR_SOURCES-1:0]       wr_resp_error;

  // Status
  err_vec_t                                mem_error;
  err_vec_t                                rayq_error;
  logic          [STAT_COUNTERS-1:0][31:0] stats;
  rayq_stat_t                              rayq_stat;
  box_stat_t                               box_stat;
  bcache_stat_t                            bcache_stat;
  cone_stat_t                              cone_stat;
  logic                                    mem_idle;
  logic                                    rayq_idle;
  logic                                    bcache_idle;
  logic                                    result_idle;
  logic                                    idle;

  assign idle = mem_idle & rayq_idle & bcache_idle & result_idle;

  // ==========================================================================
  // Registers
  // ==========================================================================

  chf_regs #(
      .CFG        (CFG),
      .axil_req_t (axil_req_t),
      .axil_resp_t(axil_resp_t)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .axil_req_i      (axil_req_i),
      .axil_resp_o     (axil_resp_o),
      .enable_o        (enable),
      .ring_base_o     (ring_base),
      .ring_log2_o     (ring_log2),
      .ring_tail_o     (ring_tail),
      .atlas_base_o    (atlas_base),
      .staging_o       (staging),
      .record_read_i   (record_read),
      .record_index_i  (record_index),
      .record_o        (record),
      .commit_o        (commit),
      .staging_busy_i  (staging_busy),
      .commit_pending_i(commit_pending),
      .current_seq_i   (current_seq),
      .retire_valid_i  (retire_valid),
      .retire_seq_i    (retire_seq),
      .abort_valid_o   (abort_valid),
      .abort_index_o   (abort_index),
      .job_done_i      (job_complete),
      .idle_i          (idle),
      .error_i         (mem_error | rayq_error),
      .stats_i         (stats),
      .stat_clear_o    (stat_clear),
      .irq_o           (irq_o)
  );

  // ==========================================================================
  // Epochs
  // ==========================================================================

  chf_epoch #(
      .CFG(CFG)
  ) u_epoch (
      .clk_i              (clk_i),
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
      .rayq_params_o      (rayq_params),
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
      .ray_free_i         (slot_free_valid),
      .ray_free_epoch_i   (slot_free_epoch),
      .job_ref_i          (job_ref),
      .job_ref_epoch_i    (job_ref_epoch),
      .job_unref_i        (job_unref),
      .job_unref_epoch_i  (job_unref_epoch),
      .token_request_o    (token_request),
      .token_epoch_o      (token_epoch),
      .token_done_valid_i (token_done_valid),
      .token_done_i       (token_done),
      .box_token_valid_i  (box_token_valid),
      .box_token_index_i  (box_token_index),
      .box_token_view_o   (box_token_view),
      .xform_token_valid_i(xform_token_valid),
      .xform_token_index_i(xform_token_index),
      .xform_token_view_o (xform_token_view),
      .cache_token_index_i(cache_token_index),
      .cache_token_inval_o(cache_token_inval)
  );

  // ==========================================================================
  // Memory master
  // ==========================================================================

  chf_mem #(
      .CFG       (CFG),
      .axi_req_t (axi_req_t),
      .axi_resp_t(axi_resp_t)
  ) u_mem (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .axi_req_o      (axi_req_o),
      .axi_resp_i     (axi_resp_i),
      .rd_req_valid_i (rd_req_valid),
      .rd_req_ready_o (rd_req_ready),
      .rd_req_i       (rd_req),
      .rd_beat_valid_o(rd_beat_valid),
      .rd_beat_ready_i(rd_beat_ready),
      .rd_beat_o      (rd_beat),
      .wr_req_valid_i (wr_req_valid),
      .wr_req_ready_o (wr_req_ready),
      .wr_req_i       (wr_req),
      .wr_resp_valid_o(wr_resp_valid),
      .wr_resp_error_o(wr_resp_error),
      .error_o        (mem_error),
      .idle_o         (mem_idle)
  );

  // ==========================================================================
  // Ray queue and scheduler
  // ==========================================================================

  chf_rayq #(
      .CFG(CFG)
  ) u_rayq (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .enable_i            (enable),
      .ring_base_i         (ring_base),
      .ring_log2_i         (ring_log2),
      .ring_tail_i         (ring_tail),
      .abort_valid_i       (abort_valid),
      .abort_index_i       (abort_index),
      .fetch_ptr_o         (fetch_ptr),
      .job_fetched_o       (job_fetched),
      .rd_req_valid_o      (rd_req_valid[RD_LIST:RD_DESC]),
      .rd_req_ready_i      (rd_req_ready[RD_LIST:RD_DESC]),
      .rd_req_o            (rd_req[RD_LIST:RD_DESC]),
      .rd_beat_valid_i     (rd_beat_valid[RD_LIST:RD_DESC]),
      .rd_beat_ready_o     (rd_beat_ready[RD_LIST:RD_DESC]),
      .rd_beat_i           (rd_beat[RD_LIST:RD_DESC]),
      .lookup_valid_o      (lookup_valid),
      .lookup_seq_o        (lookup_seq),
      .lookup_state_i      (lookup_state),
      .lookup_slot_i       (lookup_slot),
      .params_i            (rayq_params),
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
      .error_o             (rayq_error),
      .stat_o              (rayq_stat),
      .idle_o              (rayq_idle)
  );

  // ==========================================================================
  // Box stage
  // ==========================================================================

  chf_box #(
      .CFG(CFG)
  ) u_box (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .issue_valid_i(issue_valid),
      .issue_i      (issue),
      .credit_o     (credit),
      .pass_valid_o (pass_valid),
      .pass_o       (pass),
      .token_valid_o(box_token_valid),
      .token_index_o(box_token_index),
      .token_view_i (box_token_view),
      .stat_o       (box_stat)
  );

  // ==========================================================================
  // Transform
  // ==========================================================================

  chf_xform #(
      .CFG(CFG)
  ) u_xform (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .pass_valid_i (pass_valid),
      .pass_i       (pass),
      .grid_valid_o (grid_valid),
      .grid_o       (grid),
      .token_valid_o(xform_token_valid),
      .token_index_o(xform_token_index),
      .token_view_i (xform_token_view)
  );

  // ==========================================================================
  // Brick cache
  // ==========================================================================

  chf_bcache #(
      .CFG(CFG)
  ) u_bcache (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .grid_valid_i      (grid_valid),
      .grid_i            (grid),
      .sample_valid_o    (sample_valid),
      .sample_o          (sample),
      .params_i          (cache_params),
      .atlas_base_i      (atlas_base),
      .token_index_o     (cache_token_index),
      .token_inval_i     (cache_token_inval),
      .token_done_valid_o(token_done_valid),
      .token_done_o      (token_done),
      .wake_valid_o      (wake_valid),
      .wake_mask_o       (wake_mask),
      .slot_free_valid_i (slot_free_valid),
      .slot_free_i       (slot_free),
      .writeback_valid_i (writeback_valid),
      .writeback_i       (writeback),
      .rd_req_valid_o    (rd_req_valid[RD_IND:RD_BRICK]),
      .rd_req_ready_i    (rd_req_ready[RD_IND:RD_BRICK]),
      .rd_req_o          (rd_req[RD_IND:RD_BRICK]),
      .rd_beat_valid_i   (rd_beat_valid[RD_IND:RD_BRICK]),
      .rd_beat_ready_o   (rd_beat_ready[RD_IND:RD_BRICK]),
      .rd_beat_i         (rd_beat[RD_IND:RD_BRICK]),
      .stat_o            (bcache_stat),
      .idle_o            (bcache_idle)
  );

  // ==========================================================================
  // Trilinear samplers
  // ==========================================================================

  chf_trilin #(
      .CFG(CFG)
  ) u_trilin (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .sample_valid_i(sample_valid),
      .sample_i      (sample),
      .dist_valid_o  (distance_valid),
      .dist_o        (distance)
  );

  // ==========================================================================
  // Fold
  // ==========================================================================

  chf_fold #(
      .CFG(CFG)
  ) u_fold (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .dist_valid_i(distance_valid),
      .dist_i      (distance),
      .params_i    (fold_params),
      .fold_valid_o(fold_valid),
      .fold_o      (fold)
  );

  // ==========================================================================
  // Cone update
  // ==========================================================================

  chf_cone #(
      .CFG(CFG)
  ) u_cone (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .fold_valid_i     (fold_valid),
      .fold_i           (fold),
      .params_i         (cone_params),
      .writeback_valid_o(writeback_valid),
      .writeback_o      (writeback),
      .finish_valid_o   (finish_valid),
      .finish_o         (finish),
      .stat_o           (cone_stat)
  );

  // ==========================================================================
  // Results and completion
  // ==========================================================================

  chf_result #(
      .CFG(CFG)
  ) u_result (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .finish_valid_i      (finish_valid),
      .finish_i            (finish),
      .admit_valid_i       (admit_valid),
      .admit_i             (admit),
      .job_start_valid_i   (job_start_valid),
      .job_start_i         (job_start),
      .job_admitted_valid_i(job_admitted_valid),
      .job_admitted_i      (job_admitted),
      .job_abort_valid_i   (job_abort_valid),
      .job_abort_i         (job_abort),
      .job_complete_o      (job_complete),
      .slot_free_valid_o   (slot_free_valid),
      .slot_free_o         (slot_free),
      .slot_free_epoch_o   (slot_free_epoch),
      .wr_req_valid_o      (wr_req_valid),
      .wr_req_ready_i      (wr_req_ready),
      .wr_req_o            (wr_req),
      .wr_resp_valid_i     (wr_resp_valid),
      .wr_resp_error_i     (wr_resp_error),
      .rayq_stat_i         (rayq_stat),
      .box_stat_i          (box_stat),
      .bcache_stat_i       (bcache_stat),
      .cone_stat_i         (cone_stat),
      .busy_i              (~idle),
      .stat_clear_i        (stat_clear),
      .stats_o             (stats),
      .idle_o              (result_idle)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    if (CFG.candidates != CANDS) $error("chf_top: candidates must be %0d", CANDS);
    if (CFG.sampler_lanes != LANES) $error("chf_top: sampler lanes must be %0d", LANES);
    if (CFG.rays > MAX_RAYS) $error("chf_top: at most %0d rays", MAX_RAYS);
    if (SLOTS > MAX_SLOTS) $error("chf_top: at most %0d ray slots", MAX_SLOTS);
    if (CFG.epoch_slots > MAX_EPOCHS) $error("chf_top: at most %0d epoch slots", MAX_EPOCHS);
    if (CFG.jobs > MAX_JOBS) $error("chf_top: at most %0d jobs", MAX_JOBS);
  end

  a_irq_known :
  assert property (@(posedge clk_i) disable iff (!rst_n) !$isunknown(irq_o));
`endif

endmodule
