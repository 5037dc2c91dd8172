// ============================================================================
// chf_axil_checker.sv : AXI4-Lite slave protocol assertions
// ============================================================================

module chf_axil_checker
  import chf_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input axil_req_t  req_i,
    input axil_resp_t resp_i
);

  // ==========================================================================
  // Transactions in flight
  // ==========================================================================

  logic aw_seen_q;
  logic w_seen_q;
  logic read_open_q;
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;

  assign aw_fire = req_i.aw_valid && resp_i.aw_ready;
  assign w_fire  = req_i.w_valid && resp_i.w_ready;
  assign b_fire  = resp_i.b_valid && req_i.b_ready;
  assign ar_fire = req_i.ar_valid && resp_i.ar_ready;
  assign r_fire  = resp_i.r_valid && req_i.r_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_seen_q   <= 1'b0;
      w_seen_q    <= 1'b0;
      read_open_q <= 1'b0;
    end else begin
      if (b_fire) begin
        aw_seen_q <= 1'b0;
        w_seen_q  <= 1'b0;
      end else begin
        if (aw_fire) aw_seen_q <= 1'b1;
        if (w_fire) w_seen_q <= 1'b1;
      end
      if (ar_fire) read_open_q <= 1'b1;
      else if (r_fire) read_open_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   resp_i.b_valid && !req_i.b_ready |=> resp_i.b_valid && $stable(
      resp_i.b_resp
  ))
  else chf_tb_pkg::tb_error("AXI-Lite B dropped or changed before B ready");

  a_r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   resp_i.r_valid && !req_i.r_ready |=> resp_i.r_valid && $stable(
      resp_i.r
  ))
  else chf_tb_pkg::tb_error("AXI-Lite R dropped or changed before R ready");

  a_b_after_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_i.b_valid |-> aw_seen_q && w_seen_q)
  else chf_tb_pkg::tb_error("AXI-Lite B before both AW and W were accepted");

  a_r_after_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_i.r_valid |-> read_open_q)
  else chf_tb_pkg::tb_error("AXI-Lite R without a read");

  a_b_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   resp_i.b_valid |-> resp_i.b_resp inside {AXI_OKAY, AXI_SLVERR})
  else chf_tb_pkg::tb_error("AXI-Lite B is neither OKAY nor SLVERR");

  a_r_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   resp_i.r_valid |-> resp_i.r.resp inside {AXI_OKAY, AXI_SLVERR})
  else chf_tb_pkg::tb_error("AXI-Lite R is neither OKAY nor SLVERR");

  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_i.aw_valid && !resp_i.aw_ready |=> req_i.aw_valid && $stable(
      req_i.aw
  ))
  else chf_tb_pkg::tb_error("testbench AXI-Lite AW unstable");

  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_i.w_valid && !resp_i.w_ready |=> req_i.w_valid && $stable(
      req_i.w
  ))
  else chf_tb_pkg::tb_error("testbench AXI-Lite W unstable");

  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_i.ar_valid && !resp_i.ar_ready |=> req_i.ar_valid && $stable(
      req_i.ar
  ))
  else chf_tb_pkg::tb_error("testbench AXI-Lite AR unstable");

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {resp_i.aw_ready, resp_i.w_ready, resp_i.b_valid, resp_i.ar_ready, resp_i.r_valid}
  ))
  else chf_tb_pkg::tb_error("AXI-Lite ready or valid is unknown");

  c_w_first :
  cover property (@(posedge clk_i) disable iff (!rst_ni) w_fire && !aw_seen_q && !aw_fire);
  c_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) b_fire && resp_i.b_resp == AXI_SLVERR);

endmodule
