// ============================================================================
// chf_xform_lane.sv : world-to-grid transform of one sampler lane
// ============================================================================

module chf_xform_lane
  import chf_pkg::*;
#(
    parameter int unsigned LATENCY = 6
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          valid_i,
    input  fix_t                          position_i  [3],
    input  xform_view_t                   view_i,
    input  logic        [           15:0] ind_offset_i,
    output logic                          valid_o,
    output logic                          outside_o,
    output logic        [IND_INDEX_W-1:0] ind_index_o,
    output logic        [            2:0] cell_o      [3],
    output logic        [            7:0] weight_o    [3]
);

  // ==========================================================================
  // Latencies
  // ==========================================================================

  localparam int unsigned PARTIAL_LATENCY = 1;
  localparam int unsigned TREE_LATENCY = 3;
  localparam int unsigned TRANSLATE_LATENCY = 1;
  localparam int unsigned DECODE_LATENCY = 1;
  localparam int unsigned TRANSLATE_AT = PARTIAL_LATENCY + TREE_LATENCY;
  localparam int unsigned DECODE_AT = TRANSLATE_AT + TRANSLATE_LATENCY;
  localparam int unsigned STAGES = DECODE_AT + DECODE_LATENCY;

  if (STAGES != LATENCY) begin : g_latency_check
    $error("chf_xform_lane: stages add up to %0d, parent expects %0d", STAGES, LATENCY);
  end

  // ==========================================================================
  // Side-band
  // ==========================================================================

  typedef struct packed {
    logic [GRID_LOG2_W-1:0] grid_log2_x;
    logic [GRID_LOG2_W-1:0] grid_log2_y;
    logic [GRID_LOG2_W-1:0] grid_log2_z;
    logic [15:0]            ind_offset;
  } grid_side_t;

  logic       [2:0][31:0] translate_aligned;
  grid_side_t             grid_side;
  grid_side_t             grid_aligned;
  logic                   translate_valid;
  logic                   grid_valid;

  assign grid_side = '{
          grid_log2_x: view_i.grid_log2_x,
          grid_log2_y: view_i.grid_log2_y,
          grid_log2_z: view_i.grid_log2_z,
          ind_offset: ind_offset_i
      };

  chf_delay #(
      .T      (logic [2:0][31:0]),
      .LATENCY(TRANSLATE_AT)
  ) u_translate_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .data_i ({view_i.translate_z, view_i.translate_y, view_i.translate_x}),
      .valid_o(translate_valid),
      .data_o (translate_aligned)
  );

  chf_delay #(
      .T      (grid_side_t),
      .LATENCY(DECODE_AT)
  ) u_grid_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .data_i (grid_side),
      .valid_o(grid_valid),
      .data_o (grid_aligned)
  );

  // ==========================================================================
  // Partial products
  // ==========================================================================

  // Each M * P is split on the halves of P. The high half is signed, the low
  // half unsigned, and the two halves are summed separately down the tree.
  coef_t              coefficient   [3][3];
  logic signed [31:0] partial_high_q[3][3];
  logic signed [32:0] partial_low_q [3][3];

  assign coefficient[0][0] = view_i.m00;
  assign coefficient[0][1] = view_i.m01;
  assign coefficient[0][2] = view_i.m02;
  assign coefficient[1][0] = view_i.m10;
  assign coefficient[1][1] = view_i.m11;
  assign coefficient[1][2] = view_i.m12;
  assign coefficient[2][0] = view_i.m20;
  assign coefficient[2][1] = view_i.m21;
  assign coefficient[2][2] = view_i.m22;

  always_ff @(posedge clk_i) begin
    for (int a = 0; a < 3; a++) begin
      for (int k = 0; k < 3; k++) begin
        partial_high_q[a][k] <= coefficient[a][k] * $signed(position_i[k][31:16]);
        partial_low_q[a][k]  <= coefficient[a][k] * $signed({1'b0, position_i[k][15:0]});
      end
    end
  end

  // ==========================================================================
  // Adder tree
  // ==========================================================================

  logic signed [32:0] high_pair_q[3];
  logic signed [31:0] high_last_q[3];
  logic signed [33:0] low_pair_q [3];
  logic signed [32:0] low_last_q [3];
  logic signed [33:0] high_q     [3];
  logic signed [34:0] low_q      [3];
  logic signed [34:0] coarse_q   [3];
  logic        [ 5:0] fine_q     [3];

  always_ff @(posedge clk_i) begin
    for (int a = 0; a < 3; a++) begin
      high_pair_q[a] <= partial_high_q[a][0] + partial_high_q[a][1];
      high_last_q[a] <= partial_high_q[a][2];
      low_pair_q[a]  <= partial_low_q[a][0] + partial_low_q[a][1];
      low_last_q[a]  <= partial_low_q[a][2];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int a = 0; a < 3; a++) begin
      high_q[a] <= high_pair_q[a] + $signed({high_last_q[a][31], high_last_q[a]});
      low_q[a]  <= low_pair_q[a] + $signed({low_last_q[a][32], low_last_q[a]});
    end
  end

  // floor(S / 2^10) = high * 2^6 + (low >>> 10), taken as a coarse part in
  // units of 2^6 and the six fine bits of low below it
  always_ff @(posedge clk_i) begin
    for (int a = 0; a < 3; a++) begin
      coarse_q[a] <= high_q[a] + (low_q[a] >>> 16);
      fine_q[a]   <= low_q[a][15:10];
    end
  end

  // ==========================================================================
  // Translation
  // ==========================================================================

  // The 41-bit add of TR is split at bit 32. The low half and its carry are
  // registered here, and the high half is finished in the decode stage.
  logic signed [40:0] scaled          [3];
  logic        [32:0] grid_low_sum    [3];
  logic        [31:0] grid_low_q      [3];
  logic               carry_q         [3];
  logic        [ 8:0] scaled_high_q   [3];
  logic               translate_sign_q[3];

  always_comb begin
    for (int a = 0; a < 3; a++) begin
      scaled[a]       = {coarse_q[a][34:0], fine_q[a]};
      grid_low_sum[a] = {1'b0, scaled[a][31:0]} + {1'b0, translate_aligned[a]};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int a = 0; a < 3; a++) begin
      grid_low_q[a]       <= grid_low_sum[a][31:0];
      carry_q[a]          <= grid_low_sum[a][32];
      scaled_high_q[a]    <= scaled[a][40:32];
      translate_sign_q[a] <= translate_aligned[a][31];
    end
  end

  // ==========================================================================
  // Decode
  // ==========================================================================

  logic [ 8:0] grid_high    [3];
  logic [23:0] range_mask   [3];
  logic [ 2:0] grid_log2    [3];
  logic [ 6:0] brick        [3];
  logic [18:0] cell_scaled  [3];
  logic [ 3:0] z_shift;
  logic [23:0] brick_offset;
  logic        outside;

  assign grid_log2[0] = grid_aligned.grid_log2_x;
  assign grid_log2[1] = grid_aligned.grid_log2_y;
  assign grid_log2[2] = grid_aligned.grid_log2_z;

  // G >= 2^(16 + L) when any bit from 16 + L to 39 is set
  always_comb begin
    outside = 1'b0;
    for (int a = 0; a < 3; a++) begin
      grid_high[a] = scaled_high_q[a] + {9{translate_sign_q[a]}} + 9'(carry_q[a]);
      range_mask[a] = 24'hff_ffff << grid_log2[a];
      outside        = outside || grid_high[a][8] ||
          (|({grid_high[a][7:0], grid_low_q[a][31:16]} & range_mask[a]));
      brick[a] = grid_low_q[a][22:16];
      cell_scaled[a] = {grid_low_q[a][15:0], 3'b000} - {3'b000, grid_low_q[a][15:0]};
    end
  end

  // Inside the grid the three brick indices occupy disjoint bits, so they are
  // merged with shifts and ORs and take a single add of the offset.
  assign z_shift = {1'b0, grid_log2[0]} + {1'b0, grid_log2[1]};
  assign brick_offset = 24'(brick[0]) | (24'(brick[1]) << grid_log2[0]) |
      (24'(brick[2]) << z_shift);

  always_ff @(posedge clk_i) begin
    outside_o   <= outside;
    ind_index_o <= 24'(grid_aligned.ind_offset) + brick_offset;
    for (int a = 0; a < 3; a++) begin
      cell_o[a]   <= cell_scaled[a][18:16];
      weight_o[a] <= cell_scaled[a][15:8];
    end
  end

  logic [LATENCY-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= LATENCY'({valid_q, valid_i});
    end
  end

  assign valid_o = valid_q[LATENCY-1];

  logic unused_cell_fraction;
  assign unused_cell_fraction = ^{cell_scaled[0][7:0], cell_scaled[1][7:0], cell_scaled[2][7:0]};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_cell_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o |-> cell_o[0] <= 3'd6 && cell_o[1] <= 3'd6 && cell_o[2] <= 3'd6)
  else $error("chf_xform_lane: cell above 6");

  a_side_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      translate_valid == valid_q[TRANSLATE_AT-1] && grid_valid == valid_q[DECODE_AT-1]);

  a_index_width :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && !outside_o |-> ind_index_o < 24'h80_0000)
  else $error("chf_xform_lane: entry index beyond 23 bits");
`endif

endmodule
