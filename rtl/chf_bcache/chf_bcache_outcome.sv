// ============================================================================
// chf_bcache_outcome.sv : lane outcomes and cache statistics
// ============================================================================

module chf_bcache_outcome
  import chf_pkg::*;
  import chf_bcache_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               valid_i,
    input  carry_t                             carry_i,
    input  status_t      [LANES-1:0]           status_i,
    input  logic         [LANES-1:0][7:0][7:0] sample_i,
    input  logic                               brick_install_i,
    input  logic                               ind_install_i,
    output logic                               sample_valid_o,
    output sample_pass_t                       sample_o,
    output bcache_stat_t                       stat_o
);

  // ==========================================================================
  // Lane outcomes
  // ==========================================================================

  always_comb begin
    sample_o.side  = carry_i.side;
    sample_o.floor = carry_i.floor;
    sample_o.park  = 1'b0;
    for (int unsigned l = 0; l < LANES; l++) begin
      sample_lane_t lane;
      lane.valid = carry_i.lane[l].valid;
      lane.cand = carry_i.lane[l].cand;
      lane.dist_scale = carry_i.lane[l].dist_scale;
      lane.sample = sample_i[l];
      lane.parity = {
        carry_i.lane[l].cell_z[0], carry_i.lane[l].cell_y[0], carry_i.lane[l].cell_x[0]
      };
      lane.weight_x = carry_i.lane[l].weight_x;
      lane.weight_y = carry_i.lane[l].weight_y;
      lane.weight_z = carry_i.lane[l].weight_z;
      lane.value = '0;
      unique case (status_i[l].state)
        STATE_OUTSIDE, STATE_MARGIN: begin
          lane.outcome = LANE_VALUE;
          lane.value   = carry_i.lane[l].margin;
        end
        STATE_SAMPLE:  lane.outcome = LANE_SAMPLE;
        STATE_PENDING: lane.outcome = LANE_PENDING;
        STATE_ERROR:   lane.outcome = LANE_ERROR;
        default:       lane.outcome = LANE_VALUE;
      endcase
      sample_o.lane[l] = lane;
      if (status_i[l].park) sample_o.park = 1'b1;
    end
    sample_o.floor_second = carry_i.floor_second;
  end

  assign sample_valid_o = valid_i;

  // ==========================================================================
  // Statistics
  // ==========================================================================

  logic [2:0] fill_backlog_q;
  logic [1:0] fills_done;

  assign fills_done = 2'(brick_install_i) + 2'(ind_install_i);

  always_comb begin
    stat_o = '0;
    if (valid_i) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        unique case (status_i[l].state)
          STATE_SAMPLE, STATE_MARGIN, STATE_ERROR: begin
            stat_o.lookups = stat_o.lookups + 3'd1;
            stat_o.hits    = stat_o.hits + 3'd1;
          end
          STATE_PENDING: begin
            stat_o.lookups = stat_o.lookups + 3'd1;
            if (status_i[l].miss) stat_o.misses = stat_o.misses + 3'd1;
            else stat_o.conflicts = stat_o.conflicts + 3'd1;
          end
          default: ;
        endcase
      end
    end
    stat_o.fill = fill_backlog_q != '0 || fills_done != '0;
  end

  // Two fills can finish in one cycle, so the fill event is spread out
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_backlog_q <= '0;
    end else begin
      fill_backlog_q <= fill_backlog_q + 3'(fills_done) - 3'(stat_o.fill);
    end
  end

  // ==========================================================================
  // Unused
  // ==========================================================================

  logic [LANES-1:0] unused_outside;

  for (genvar l = 0; l < LANES; l++) begin : g_unused
    assign unused_outside[l] = carry_i.lane[l].outside;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_fill_backlog :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_backlog_q < 3'd6)
  else $error("chf_bcache_outcome fill statistic backlog grows");
`endif

endmodule
