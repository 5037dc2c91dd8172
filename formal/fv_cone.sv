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

endmodule
