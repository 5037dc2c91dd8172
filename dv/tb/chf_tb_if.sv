// ============================================================================
// chf_tb_if.sv : testbench interfaces for the unit's ports
// ============================================================================

interface chf_tb_if (
    input logic clk_i
);
  logic   rst_n;
  logic   irq;
  longint cycle;
endinterface

interface chf_axi_if (
    input logic clk_i,
    input logic rst_ni
);
  chf_pkg::axi_req_t  req;
  chf_pkg::axi_resp_t resp;
endinterface

interface chf_axil_if (
    input logic clk_i,
    input logic rst_ni
);
  chf_pkg::axil_req_t  req;
  chf_pkg::axil_resp_t resp;
endinterface
