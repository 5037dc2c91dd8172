// ============================================================================
// chf_axi_checker.sv : AXI4 master protocol assertions
// ============================================================================

module chf_axi_checker
  import chf_pkg::*;
#(
    parameter int unsigned R_STALL_LIMIT = 4096
) (
    input logic      clk_i,
    input logic      rst_ni,
    input logic      armed_i,
    input axi_req_t  req_i,
    input axi_resp_t resp_i
);

  // ==========================================================================
  // Outstanding reads by ID
  // ==========================================================================

  logic [31:0] outstanding_q;
  logic [31:0] r_stall_q;
  logic        ar_fire;
  logic        r_fire;
  logic        r_done;
  logic [12:0] ar_end;
  logic [12:0] aw_end;
  logic        strb_ok;

  assign ar_fire = req_i.ar_valid && resp_i.ar_ready;
  assign r_fire  = resp_i.r_valid && req_i.r_ready;
  assign r_done  = r_fire && resp_i.r.last;
  assign ar_end  = {1'b0, req_i.ar.addr[11:0]} + 13'({req_i.ar.len, 5'd0}) + 13'd32;
  assign aw_end  = {1'b0, req_i.aw.addr[11:0]} + 13'({req_i.aw.len, 5'd0}) + 13'd32;

  always_comb begin
    strb_ok = 1'b0;
    for (int lane = 0; lane < 4; lane++) if (req_i.w.strb == (32'hFF << (8 * lane))) strb_ok = 1'b1;
    if (req_i.w.strb == 32'hF000_0000) strb_ok = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      r_stall_q     <= '0;
    end else begin
      if (r_done) outstanding_q[resp_i.r.id] <= 1'b0;
      if (ar_fire) outstanding_q[req_i.ar.id] <= 1'b1;
      r_stall_q <= (resp_i.r_valid && !req_i.r_ready) ? r_stall_q + 1 : '0;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_i.ar_valid && !resp_i.ar_ready |=> req_i.ar_valid && $stable(
      req_i.ar
  ))
  else chf_tb_pkg::tb_error("AR dropped or changed before AR ready");

  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_i.aw_valid && !resp_i.aw_ready |=> req_i.aw_valid && $stable(
      req_i.aw
  ))
  else chf_tb_pkg::tb_error("AW dropped or changed before AW ready");

  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_i.w_valid && !resp_i.w_ready |=> req_i.w_valid && $stable(
      req_i.w
  ))
  else chf_tb_pkg::tb_error("W dropped or changed before W ready");

  a_ar_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_i.ar_valid |-> req_i.ar.burst == 2'b01 && req_i.ar.size == 3'd5)
  else chf_tb_pkg::tb_error($sformatf("AR burst %0d size %0d", req_i.ar.burst, req_i.ar.size));

  a_ar_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_i.ar_valid |-> req_i.ar.addr[4:0] == 5'd0 && req_i.ar.len <= 8'd15 &&
                   ar_end <= 13'd4096)
  else
    chf_tb_pkg::tb_error(
        $sformatf("AR %08h len %0d unaligned, too long or across 4 KB", req_i.ar.addr, req_i.ar.len
        ));

  a_ar_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_fire |-> !outstanding_q[req_i.ar.id])
  else chf_tb_pkg::tb_error($sformatf("ARID %0d reused while outstanding", req_i.ar.id));

  a_aw_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_i.aw_valid |-> req_i.aw.burst == 2'b01 && req_i.aw.size == 3'd5 &&
                   req_i.aw.len == 8'd0 && req_i.aw.addr[4:0] == 5'd0 && aw_end <= 13'd4096)
  else
    chf_tb_pkg::tb_error($sformatf(
                         "AW %08h len %0d size %0d burst %0d",
                         req_i.aw.addr,
                         req_i.aw.len,
                         req_i.aw.size,
                         req_i.aw.burst
                         ));

  a_aw_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i.aw_valid |-> req_i.aw.id == '0)
  else chf_tb_pkg::tb_error("AWID is not 0");

  a_w_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i.w_valid |-> req_i.w.last && strb_ok)
  else chf_tb_pkg::tb_error($sformatf("W strobes %08h last %0d", req_i.w.strb, req_i.w.last));

  a_b_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_i.b_valid |-> req_i.b_ready)
  else chf_tb_pkg::tb_error("B held off by the master");

  a_r_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_stall_q < R_STALL_LIMIT)
  else chf_tb_pkg::tb_error("R held off by the master for too long");

  a_r_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_i.r_valid |-> outstanding_q[resp_i.r.id])
  else chf_tb_pkg::tb_error("memory model returned data for an idle ID");

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {req_i.ar_valid, req_i.aw_valid, req_i.w_valid, req_i.r_ready, req_i.b_ready}
  ))
  else chf_tb_pkg::tb_error("AXI valid or ready is unknown");

  // Flops start random and see no reset edge at time zero, so the check waits
  // for the edges that armed_i counts
  a_reset_idle :
  assert property (@(posedge clk_i) armed_i && !rst_ni && $past(
      !rst_ni
  ) |-> !req_i.ar_valid && !req_i.aw_valid && !req_i.w_valid)
  else chf_tb_pkg::tb_error("AXI request valid during reset");

  // ==========================================================================
  // Cover points
  // ==========================================================================

  c_ar_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) req_i.ar_valid && !resp_i.ar_ready);
  c_aw_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) req_i.aw_valid && !resp_i.aw_ready);
  c_w_before_aw :
  cover property (@(posedge clk_i) disable iff (!rst_ni) req_i.w_valid && !req_i.aw_valid);
  c_r_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni) resp_i.r_valid && !req_i.r_ready);
  c_reads_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) &outstanding_q);
  c_long_burst :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ar_fire && req_i.ar.len == 8'd15);

endmodule
