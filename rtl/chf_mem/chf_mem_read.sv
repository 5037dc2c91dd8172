// ============================================================================
// chf_mem_read.sv : read splitter, tracker and beat routing
// ============================================================================

module chf_mem_read
  import chf_pkg::*;
#(
    parameter chf_cfg_t CFG = CHF_CFG
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic         [RD_SOURCES-1:0] rd_req_valid_i,
    output logic         [RD_SOURCES-1:0] rd_req_ready_o,
    input  mem_rd_req_t  [RD_SOURCES-1:0] rd_req_i,
    output logic         [RD_SOURCES-1:0] rd_beat_valid_o,
    input  logic         [RD_SOURCES-1:0] rd_beat_ready_i,
    output mem_rd_beat_t [RD_SOURCES-1:0] rd_beat_o,
    output axi_ax_t                       ar_o,
    output logic                          ar_valid_o,
    input  logic                          ar_ready_i,
    input  axi_r_t                        r_i,
    input  logic                          r_valid_i,
    output logic                          r_ready_o,
    output logic         [RD_SOURCES-1:0] error_o,
    output logic                          idle_o
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int unsigned READS = CFG.reads;
  localparam int unsigned ID_BITS = $clog2(READS);
  localparam int unsigned SOURCE_W = $clog2(RD_SOURCES);
  localparam int unsigned MAX_BURST = 16;
  localparam int unsigned PAGE_BEATS = 4096 / BEAT_BYTES;
  localparam int unsigned AGE_LIMIT = 4;
  localparam int unsigned AR_FIFO_DEPTH = 2;

  // Stage latencies
  localparam int unsigned SPLIT_LATENCY = 1;
  localparam int unsigned BEAT_LATENCY = 1;

  localparam logic [2:0] SIZE_32B = 3'd5;
  localparam logic [1:0] BURST_INCR = 2'b01;

  typedef logic [ID_BITS-1:0] id_t;
  typedef logic [SOURCE_W-1:0] source_t;

  if (READS < 2 || READS > (1 << AXI_ID_W) || (1 << ID_BITS) != READS) begin : g_reads_check
    $error("chf_mem_read: reads must be a power of two from 2 to %0d", 1 << AXI_ID_W);
  end

  // ==========================================================================
  // Arbitration
  // ==========================================================================

  logic                         split_load;
  logic        [RD_SOURCES-1:0] grant;
  mem_rd_req_t                  granted;
  source_t                      granted_source;

  chf_mem_read_arb #(
      .AGE_LIMIT(AGE_LIMIT)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(rd_req_valid_i),
      .enable_i (split_load),
      .grant_o  (grant)
  );

  assign rd_req_ready_o = grant;

  always_comb begin
    granted        = '0;
    granted_source = '0;
    for (int s = 0; s < RD_SOURCES; s++) begin
      if (grant[s]) begin
        granted        = rd_req_i[s];
        granted_source = source_t'(s);
      end
    end
  end

  // ==========================================================================
  // Burst splitter
  // ==========================================================================

  // Current request: next beat address, beats left and beat offset
  logic                 split_valid_q;
  source_t              split_source_q;
  logic    [ADDR_W-1:5] split_line_q;
  logic    [       5:0] split_left_q;
  logic    [       4:0] split_offset_q;
  logic    [       7:0] split_tag_q;

  logic    [       7:0] page_left;
  logic    [       5:0] burst_beats;
  logic                 burst_last;
  logic                 burst_fire;
  logic                 ar_fifo_ready;
  axi_ax_t              ar_push;

  // Tracker
  logic    [ READS-1:0] entry_valid_q;
  source_t              entry_source_q [READS];
  logic    [       7:0] entry_tag_q    [READS];
  logic    [       4:0] entry_offset_q [READS];
  logic                 entry_last_q   [READS];
  logic    [       3:0] entry_count_q  [READS];
  logic                 free_found;
  id_t                  free_id;

  // Beats to the next 4 KB boundary, 1 to 128
  assign page_left = 8'(PAGE_BEATS) - 8'(split_line_q[11:5]);

  always_comb begin
    burst_beats = split_left_q;
    if (burst_beats > 6'(MAX_BURST)) burst_beats = 6'(MAX_BURST);
    if (8'(burst_beats) > page_left) burst_beats = 6'(page_left);
  end

  assign burst_last = burst_beats == split_left_q;
  assign burst_fire = split_valid_q && ar_fifo_ready && free_found;
  assign split_load = !split_valid_q || (burst_fire && burst_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_valid_q <= 1'b0;
    end else if (|grant) begin
      split_valid_q <= 1'b1;
    end else if (burst_fire && burst_last) begin
      split_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|grant) begin
      split_source_q <= granted_source;
      split_line_q   <= granted.addr[ADDR_W-1:5];
      split_left_q   <= 6'(granted.beats_minus_one) + 6'd1;
      split_offset_q <= '0;
      split_tag_q    <= granted.tag;
    end else if (burst_fire) begin
      split_line_q   <= split_line_q + (ADDR_W - 5)'(burst_beats);
      split_left_q   <= split_left_q - burst_beats;
      split_offset_q <= split_offset_q + 5'(burst_beats);
    end
  end

  // Lowest free tracker entry
  always_comb begin
    free_found = 1'b0;
    free_id    = '0;
    for (int e = READS - 1; e >= 0; e--) begin
      if (!entry_valid_q[e]) begin
        free_found = 1'b1;
        free_id    = id_t'(e);
      end
    end
  end

  always_comb begin
    ar_push       = '0;
    ar_push.id    = AXI_ID_W'(free_id);
    ar_push.addr  = {split_line_q, 5'b0};
    ar_push.len   = 8'(burst_beats - 6'd1);
    ar_push.size  = SIZE_32B;
    ar_push.burst = BURST_INCR;
  end

  // ==========================================================================
  // AR channel
  // ==========================================================================

  logic [$clog2(AR_FIFO_DEPTH+1)-1:0] ar_count;

  chf_fifo #(
      .T    (axi_ax_t),
      .DEPTH(AR_FIFO_DEPTH)
  ) u_ar_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (burst_fire),
      .in_ready_o (ar_fifo_ready),
      .in_data_i  (ar_push),
      .out_valid_o(ar_valid_o),
      .out_ready_i(ar_ready_i),
      .out_data_o (ar_o),
      .count_o    (ar_count)
  );

  // ==========================================================================
  // Tracker and R channel
  // ==========================================================================

  // Beat stage, already resolved to its source
  logic         beat_valid_q;
  source_t      beat_source_q;
  mem_rd_beat_t beat_q;
  logic         beat_take;
  logic         r_fire;
  id_t          r_id;

  assign r_id      = r_i.id[ID_BITS-1:0];
  assign beat_take = beat_valid_q && rd_beat_ready_i[beat_source_q];
  assign r_ready_o = !beat_valid_q || beat_take;
  assign r_fire    = r_valid_i && r_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
    end else begin
      if (burst_fire) entry_valid_q[free_id] <= 1'b1;
      if (r_fire && r_i.last) entry_valid_q[r_id] <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (burst_fire) begin
      entry_source_q[free_id] <= split_source_q;
      entry_tag_q[free_id]    <= split_tag_q;
      entry_offset_q[free_id] <= split_offset_q;
      entry_last_q[free_id]   <= burst_last;
      entry_count_q[free_id]  <= '0;
    end
    if (r_fire) begin
      entry_count_q[r_id] <= entry_count_q[r_id] + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else if (r_fire) begin
      beat_valid_q <= 1'b1;
    end else if (beat_take) begin
      beat_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_fire) begin
      beat_source_q <= entry_source_q[r_id];
      beat_q.data   <= r_i.data;
      beat_q.tag    <= entry_tag_q[r_id];
      beat_q.beat   <= entry_offset_q[r_id] + 5'(entry_count_q[r_id]);
      beat_q.last   <= r_i.last && entry_last_q[r_id];
      beat_q.error  <= r_i.resp[1];
    end
  end

  always_comb begin
    for (int s = 0; s < RD_SOURCES; s++) begin
      rd_beat_valid_o[s] = beat_valid_q && beat_source_q == source_t'(s);
      rd_beat_o[s]       = beat_q;
    end
  end

  // ==========================================================================
  // Errors and idle
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_o <= '0;
    end else begin
      for (int s = 0; s < RD_SOURCES; s++) begin
        error_o[s] <= beat_take && beat_q.error && beat_source_q == source_t'(s);
      end
    end
  end

  assign idle_o = !split_valid_q && !(|entry_valid_q) && ar_count == '0 && !beat_valid_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [$clog2(READS+1)-1:0] outstanding;
  logic [                3:0] entry_len_q [READS];

  always_ff @(posedge clk_i) begin
    if (burst_fire) entry_len_q[free_id] <= 4'(burst_beats - 6'd1);
  end

  always_comb begin
    outstanding = '0;
    for (int e = 0; e < READS; e++) outstanding += $bits(outstanding)'(entry_valid_q[e]);
  end

  a_split_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|grant) |-> ##SPLIT_LATENCY split_valid_q);

  a_beat_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_fire |-> ##BEAT_LATENCY beat_valid_q);

  a_outstanding_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding <= $bits(
      outstanding
  )'(READS));

  a_id_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(burst_fire && entry_valid_q[free_id]));

  a_ar_no_4k_cross :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(ar_valid_o && 13'(ar_o.addr[11:0]) + ((13'(ar_o.len) + 13'd1) << 5) > 13'd4096));

  a_ar_burst_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_o |-> ar_o.len < 8'(MAX_BURST) && ar_o.size == SIZE_32B && ar_o.burst == BURST_INCR
      && ar_o.addr[4:0] == '0);

  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      ar_o
  ));

  a_r_known_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(r_fire && !(entry_valid_q[r_id] && AXI_ID_W'(r_id) == r_i.id)));

  a_r_burst_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_fire |-> entry_count_q[r_id] <= entry_len_q[r_id]
      && (r_i.last == (entry_count_q[r_id] == entry_len_q[r_id])));

  a_beat_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_q && !beat_take |=> beat_valid_q && $stable(
      beat_q
  ) && $stable(
      beat_source_q
  ));

  a_beat_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rd_beat_valid_o));

  a_split_left :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      split_valid_q |-> split_left_q != '0 && split_left_q <= 6'd32);
`endif

endmodule
