// ============================================================================
// chf_bcache_tags.sv : set-associative tag array in flops
// ============================================================================

module chf_bcache_tags #(
    parameter  int unsigned SETS  = 16,
    parameter  int unsigned WAYS  = 8,
    parameter  int unsigned KEY_W = 15,
    parameter  int unsigned PORTS = 4,
    parameter  bit          RANGE = 1'b0,
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned WAY_W = WAYS > 1 ? $clog2(WAYS) : 1,
    localparam int unsigned TAG_W = KEY_W - SET_W
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic [PORTS-1:0][KEY_W-1:0]            lookup_key_i,
    output logic [PORTS-1:0]                       lookup_hit_o,
    output logic [PORTS-1:0][WAY_W-1:0]            lookup_way_o,
    output logic [PORTS-1:0]                       lookup_error_o,
    output logic [PORTS-1:0]                       lookup_bypass_o,
    input  logic [SET_W-1:0]                       victim_set_i,
    input  logic [ WAYS-1:0]                       victim_held_i,
    output logic                                   victim_found_o,
    output logic [WAY_W-1:0]                       victim_way_o,
    input  logic                                   clear_i,
    input  logic [SET_W-1:0]                       clear_set_i,
    input  logic [WAY_W-1:0]                       clear_way_i,
    input  logic                                   install_i,
    input  logic [KEY_W-1:0]                       install_key_i,
    input  logic [WAY_W-1:0]                       install_way_i,
    input  logic                                   install_error_i,
    input  logic                                   inval_i,
    input  logic [KEY_W-1:0]                       inval_key_i,
    input  logic                                   range_i,
    input  logic [KEY_W-1:0]                       range_low_i,
    input  logic [  KEY_W:0]                       range_high_i,
    input  logic                                   flush_i,
    output logic [ SETS-1:0][ WAYS-1:0]            valid_o,
    output logic [ SETS-1:0][ WAYS-1:0][TAG_W-1:0] tag_o
);

  // ==========================================================================
  // State
  // ==========================================================================

  logic [SETS-1:0][ WAYS-1:0]            valid_q;
  logic [SETS-1:0][ WAYS-1:0]            error_q;
  logic [SETS-1:0][ WAYS-1:0][TAG_W-1:0] tag_q;
  logic [SETS-1:0][WAY_W-1:0]            pointer_q;

  assign valid_o = valid_q;
  assign tag_o   = tag_q;

  if ((1 << SET_W) != SETS || (1 << WAY_W) != WAYS) begin : g_size_check
    $error("chf_bcache_tags needs power-of-two sets and ways");
  end

  // ==========================================================================
  // Lookup ports
  // ==========================================================================

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    logic [SET_W-1:0] set;
    logic [TAG_W-1:0] tag;
    logic [ WAYS-1:0] match;

    assign set = lookup_key_i[p][SET_W-1:0];
    assign tag = lookup_key_i[p][KEY_W-1:SET_W];

    for (genvar w = 0; w < WAYS; w++) begin : g_way
      assign match[w] = valid_q[set][w] && tag_q[set][w] == tag;
    end

    // A lookup also sees the line installed in its own cycle
    assign lookup_bypass_o[p] = install_i && install_key_i == lookup_key_i[p];

    always_comb begin
      lookup_way_o[p] = '0;
      for (int unsigned w = 0; w < WAYS; w++) begin
        if (match[w]) lookup_way_o[p] |= WAY_W'(w);
      end
      if (lookup_bypass_o[p]) lookup_way_o[p] = install_way_i;
    end

    assign lookup_hit_o[p]   = |match || lookup_bypass_o[p];
    assign lookup_error_o[p] = lookup_bypass_o[p] ? install_error_i : |(match & error_q[set]);
  end

  // ==========================================================================
  // Victim choice
  // ==========================================================================

  // An empty way is taken first, otherwise the first way at or after the
  // set's round-robin pointer. A way that a live MSHR fills is never taken.
  logic [ WAYS-1:0] victim_open;
  logic [ WAYS-1:0] victim_empty;
  logic [WAY_W-1:0] victim_pointer;

  assign victim_open    = ~victim_held_i;
  assign victim_empty   = victim_open & ~valid_q[victim_set_i];
  assign victim_pointer = pointer_q[victim_set_i];
  assign victim_found_o = |victim_open;

  always_comb begin
    logic found;
    victim_way_o = '0;
    found = 1'b0;
    for (int unsigned step = 0; step < WAYS; step++) begin
      logic [WAY_W-1:0] way;
      way = victim_pointer + WAY_W'(step);
      if (!found && victim_open[way]) begin
        victim_way_o = way;
        found = 1'b1;
      end
    end
    if (|victim_empty) begin
      found = 1'b0;
      for (int unsigned w = 0; w < WAYS; w++) begin
        if (!found && victim_empty[w]) begin
          victim_way_o = WAY_W'(w);
          found = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Invalidation
  // ==========================================================================

  logic [SETS-1:0][WAYS-1:0] drop;

  for (genvar s = 0; s < SETS; s++) begin : g_set
    for (genvar w = 0; w < WAYS; w++) begin : g_way
      logic [KEY_W-1:0] key;
      logic             by_key;
      logic             by_range;

      assign key    = {tag_q[s][w], SET_W'(s)};
      assign by_key = inval_i && inval_key_i == key;

      if (RANGE) begin : g_range
        assign by_range = range_i && key >= range_low_i && {1'b0, key} < range_high_i;
      end else begin : g_no_range
        assign by_range = 1'b0;
      end

      assign drop[s][w] = valid_q[s][w] && (by_key || by_range ||
                                            (clear_i && clear_set_i == SET_W'(s) &&
                                             clear_way_i == WAY_W'(w)));
    end
  end

  if (!RANGE) begin : g_range_unused
    logic unused_range;
    assign unused_range = range_i ^ (^range_low_i) ^ (^range_high_i);
  end

  // ==========================================================================
  // Update
  // ==========================================================================

  logic [SET_W-1:0] install_set;
  logic [TAG_W-1:0] install_tag;

  assign install_set = install_key_i[SET_W-1:0];
  assign install_tag = install_key_i[KEY_W-1:SET_W];

  // A clear, invalidate or flush of the installing way wins over the install
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      error_q   <= '0;
      pointer_q <= '0;
    end else begin
      if (install_i) begin
        valid_q[install_set][install_way_i] <= 1'b1;
        error_q[install_set][install_way_i] <= install_error_i;
      end
      for (int unsigned s = 0; s < SETS; s++) begin
        for (int unsigned w = 0; w < WAYS; w++) begin
          if (drop[s][w]) valid_q[s][w] <= 1'b0;
        end
      end
      if (flush_i) valid_q <= '0;
      if (clear_i) begin
        pointer_q[clear_set_i] <= clear_way_i + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (install_i) begin
      tag_q[install_set][install_way_i] <= install_tag;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Two ways of one set never hold the same key
  logic duplicate;

  always_comb begin
    duplicate = 1'b0;
    for (int unsigned s = 0; s < SETS; s++) begin
      for (int unsigned a = 0; a < WAYS; a++) begin
        for (int unsigned b = a + 1; b < WAYS; b++) begin
          if (valid_q[s][a] && valid_q[s][b] && tag_q[s][a] == tag_q[s][b]) duplicate = 1'b1;
        end
      end
    end
  end

  a_one_way_per_key :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !duplicate)
  else $error("chf_bcache_tags two ways hold one key");

  a_install_empty_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      install_i |-> !valid_q[install_set][install_way_i])
  else $error("chf_bcache_tags install over a valid line");

  a_install_not_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(install_i && clear_i && clear_set_i == install_set && clear_way_i == install_way_i))
  else $error("chf_bcache_tags install and victim clear of one way");

  a_victim_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      victim_found_o |-> !victim_held_i[victim_way_o])
  else $error("chf_bcache_tags victim way is held by an MSHR");

  a_flush_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |=> valid_q == '0)
  else $error("chf_bcache_tags valid line after a flush");

  a_known_hits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(valid_q))
  else $error("chf_bcache_tags valid bits unknown");
`endif

endmodule
