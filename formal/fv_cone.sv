// ============================================================================
// fv_cone.sv : formal harness of chf_cone
// ============================================================================

module fv_cone
  import chf_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          fold_valid_i,
    input fold_t                         fold_i,
    input cone_params_t [MAX_EPOCHS-1:0] params_i
);

  localparam chf_cfg_t CFG = CHF_CFG_FORMAL;

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic initial_q = 1'b1;

  always @(posedge clk_i) initial_q <= 1'b0;

  // Reset in the first cycle only, which keeps the bounded check short
  always_comb begin
    assume (rst_ni != initial_q);
  end

  // ==========================================================================
  // Unit
  // ==========================================================================

  chf_cone #(
      .CFG(CFG)
  ) u_cone (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .fold_valid_i     (fold_valid_i),
      .fold_i           (fold_i),
      .params_i         (params_i),
      .writeback_valid_o(),
      .writeback_o      (),
      .finish_valid_o   (),
      .finish_o         (),
      .stat_o           ()
  );

  // ==========================================================================
  // Assumptions
  // ==========================================================================

  // A ray that steps has t at most tmax, and tokens end at the cache
  always_comb begin
    if (rst_ni && fold_valid_i) begin
      assume (fold_i.side.kind != PASS_TOKEN);
      assume (fold_i.side.slot < SLOT_W'(ray_slots(CFG)) && fold_i.side.epoch[1] == 1'b0);
      if (fold_i.side.kind != PASS_FINISH) assume (fold_i.side.t <= fold_i.side.tmax);
    end
  end

  // ==========================================================================
  // Covers
  // ==========================================================================

  // Front and write of the cone RAM
  c_first_step :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_cone.front_valid && u_cone.front.first_step && u_cone.front.kind == PASS_STEP);

  c_step_advances :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_cone.early_valid_q && u_cone.early_q.kind == PASS_STEP && !u_cone.early_q.lit &&
          u_cone.early_q.t_after > u_cone.early_q.t);

  c_step_lit :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_cone.early_valid_q && u_cone.early_q.kind == PASS_STEP && u_cone.early_q.lit);

  c_aperture_shrinks :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_cone.write_q && u_cone.write_entry_q.aperture < u_cone.aperture_entry_q);

  c_aperture_kept :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_cone.write_q && u_cone.write_entry_q.aperture == u_cone.aperture_entry_q);

  // Write-back of t
  c_writeback_advance :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_cone.writeback_valid_o && u_cone.writeback_o.action == WB_READY &&
          u_cone.writeback_o.t > u_cone.t_entry_q);

  c_writeback_lit :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_cone.finish_valid_o && u_cone.finish_o.result.status == RAY_LIT &&
          u_cone.finish_o.result.exit_t > u_cone.t_entry_q);

  c_writeback_replay :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_cone.writeback_valid_o && u_cone.writeback_o.action == WB_REPLAY);

endmodule
