// ============================================================================
// chf_netlist_ports.sv : control bits and idle inputs of chf_top
// ============================================================================

module chf_netlist_ports
  import chf_pkg::*;
#(
    localparam int unsigned CONTROLS = 11
) (
    input  axil_resp_t          axil_resp_i,
    input  axi_req_t            axi_req_i,
    input  logic                irq_i,
    output axil_req_t           axil_req_o,
    output axi_resp_t           axi_resp_o,
    output logic [CONTROLS-1:0] controls_o
);

  // Idle bus inputs
  assign axil_req_o = '0;
  assign axi_resp_o = '0;

  // Handshakes and interrupt
  assign controls_o = {
    axil_resp_i.aw_ready,
    axil_resp_i.w_ready,
    axil_resp_i.b_valid,
    axil_resp_i.ar_ready,
    axil_resp_i.r_valid,
    axi_req_i.aw_valid,
    axi_req_i.w_valid,
    axi_req_i.b_ready,
    axi_req_i.ar_valid,
    axi_req_i.r_ready,
    irq_i
  };

endmodule
