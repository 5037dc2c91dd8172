// ============================================================================
// chf_bcache_compare.sv : tag and lane key compare of one cache
// ============================================================================

module chf_bcache_compare
  import chf_pkg::*;
#(
    parameter  chf_cfg_t    CFG    = CHF_CFG,
    parameter  int unsigned SETS   = 16,
    parameter  int unsigned WAYS   = 8,
    parameter  int unsigned KEY_W  = 15,
    parameter  bit          RANGE  = 1'b0,
    localparam int unsigned MSHRS  = CFG.mshrs,
    localparam int unsigned MSHR_W = MSHRS > 1 ? $clog2(MSHRS) : 1,
    localparam int unsigned SET_W  = $clog2(SETS),
    localparam int unsigned WAY_W  = WAYS > 1 ? $clog2(WAYS) : 1,
    localparam int unsigned TAG_W  = KEY_W - SET_W
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic [ LANES-1:0]                        need_i,
    input  logic [ LANES-1:0][ KEY_W-1:0]            key_i,
    input  logic [ LANES-1:0]                        mshr_match_i,
    input  logic [ LANES-1:0][MSHR_W-1:0]            mshr_index_i,
    output logic [ LANES-1:0]                        bypass_o,
    output logic [ LANES-1:0]                        need_o,
    output logic [ LANES-1:0]                        hit_o,
    output logic [ LANES-1:0]                        error_o,
    output logic [ LANES-1:0][ WAY_W-1:0]            way_o,
    output logic [ LANES-1:0]                        match_o,
    output logic [ LANES-1:0][MSHR_W-1:0]            index_o,
    output logic [ LANES-1:0][ KEY_W-1:0]            key_o,
    output logic [ LANES-1:0][ LANES-1:0]            equal_o,
    input  logic [LANE_W-1:0]                        request_lane_i,
    output logic [ KEY_W-1:0]                        request_key_o,
    input  logic [  WAYS-1:0]                        held_i,
    output logic                                     victim_found_o,
    output logic [ WAY_W-1:0]                        victim_way_o,
    input  logic                                     grant_i,
    input  logic                                     install_i,
    input  logic [ KEY_W-1:0]                        install_key_i,
    input  logic [ WAY_W-1:0]                        install_way_i,
    input  logic                                     install_error_i,
    input  logic                                     inval_i,
    input  logic [ KEY_W-1:0]                        inval_key_i,
    input  logic                                     range_i,
    input  logic [ KEY_W-1:0]                        range_low_i,
    input  logic [   KEY_W:0]                        range_high_i,
    input  logic                                     flush_i,
    output logic [  SETS-1:0][  WAYS-1:0]            tag_valid_o,
    output logic [  SETS-1:0][  WAYS-1:0][TAG_W-1:0] tag_key_o
);

  // ==========================================================================
  // Compare
  // ==========================================================================

  logic [LANES-1:0][LANES-1:0] key_equal;
  logic [LANES-1:0]            tag_hit;
  logic [LANES-1:0][WAY_W-1:0] tag_way;
  logic [LANES-1:0]            tag_error;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    for (genvar k = 0; k < LANES; k++) begin : g_equal
      assign key_equal[l][k] = key_i[l] == key_i[k];
    end
  end

  chf_bcache_tags #(
      .SETS (SETS),
      .WAYS (WAYS),
      .KEY_W(KEY_W),
      .PORTS(LANES),
      .RANGE(RANGE)
  ) u_tags (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lookup_key_i   (key_i),
      .lookup_hit_o   (tag_hit),
      .lookup_way_o   (tag_way),
      .lookup_error_o (tag_error),
      .lookup_bypass_o(bypass_o),
      .victim_set_i   (request_key_o[SET_W-1:0]),
      .victim_held_i  (held_i),
      .victim_found_o (victim_found_o),
      .victim_way_o   (victim_way_o),
      .clear_i        (grant_i),
      .clear_set_i    (request_key_o[SET_W-1:0]),
      .clear_way_i    (victim_way_o),
      .install_i      (install_i),
      .install_key_i  (install_key_i),
      .install_way_i  (install_way_i),
      .install_error_i(install_error_i),
      .inval_i        (inval_i),
      .inval_key_i    (inval_key_i),
      .range_i        (range_i),
      .range_low_i    (range_low_i),
      .range_high_i   (range_high_i),
      .flush_i        (flush_i),
      .valid_o        (tag_valid_o),
      .tag_o          (tag_key_o)
  );

  // ==========================================================================
  // Results for the allocation stage
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    need_o  <= need_i;
    hit_o   <= tag_hit;
    error_o <= tag_error;
    way_o   <= tag_way;
    match_o <= mshr_match_i;
    index_o <= mshr_index_i;
    key_o   <= key_i;
    equal_o <= key_equal;
  end

  assign request_key_o = key_o[request_lane_i];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_grant_found :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_i |-> victim_found_o)
  else $error("chf_bcache_compare way granted in a set without a victim");
`endif

endmodule
