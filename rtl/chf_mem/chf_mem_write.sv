// ============================================================================
// chf_mem_write.sv : single-beat write arbiter and response routing
// ============================================================================

module chf_mem_write
  import chf_pkg::*;
#(
    parameter int unsigned OUTSTANDING = 16
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic        [WR_SOURCES-1:0] wr_req_valid_i,
    output logic        [WR_SOURCES-1:0] wr_req_ready_o,
    input  mem_wr_req_t [WR_SOURCES-1:0] wr_req_i,
    output logic        [WR_SOURCES-1:0] wr_resp_valid_o,
    output logic        [WR_SOURCES-1:0] wr_resp_error_o,
    output axi_ax_t                      aw_o,
    output logic                         aw_valid_o,
    input  logic                         aw_ready_i,
    output axi_w_t                       w_o,
    output logic                         w_valid_o,
    input  logic                         w_ready_i,
    input  axi_b_t                       b_i,
    input  logic                         b_valid_i,
    output logic                         b_ready_o,
    output logic        [WR_SOURCES-1:0] error_o,
    output logic                         idle_o
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int unsigned SOURCE_W = $clog2(WR_SOURCES);
  localparam int unsigned CHANNEL_DEPTH = 2;
  localparam int unsigned LANES_PER_BEAT = DATA_W / 64;

  // Stage latencies
  localparam int unsigned ISSUE_LATENCY = 1;
  localparam int unsigned RESPONSE_LATENCY = 1;

  localparam logic [2:0] SIZE_32B = 3'd5;
  localparam logic [1:0] BURST_INCR = 2'b01;

  typedef logic [SOURCE_W-1:0] source_t;

  if (WR_SOURCES != 2) begin : g_sources_check
    $error("chf_mem_write: the round-robin pick serves exactly two sources");
  end

  // ==========================================================================
  // Arbitration
  // ==========================================================================

  logic        aw_ready_in;
  logic        w_ready_in;
  logic        order_ready;
  logic        can_issue;
  logic        last_q;
  source_t     pick;
  logic        issue;
  mem_wr_req_t chosen;
  axi_ax_t     aw_push;
  axi_w_t      w_push;

  assign can_issue = aw_ready_in && w_ready_in && order_ready;

  always_comb begin
    if (&wr_req_valid_i) pick = source_t'(!last_q);
    else pick = source_t'(wr_req_valid_i[1]);
  end

  assign issue  = can_issue && (|wr_req_valid_i);
  assign chosen = wr_req_i[pick];

  always_comb begin
    wr_req_ready_o       = '0;
    wr_req_ready_o[pick] = issue;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= 1'b1;
    end else if (issue) begin
      last_q <= pick[0];
    end
  end

  // Data and strobes go to the 8-byte lane of address bits 4:3
  always_comb begin
    aw_push       = '0;
    aw_push.addr  = {chosen.addr[ADDR_W-1:5], 5'b0};
    aw_push.size  = SIZE_32B;
    aw_push.burst = BURST_INCR;

    w_push        = '0;
    w_push.last   = 1'b1;
    for (int lane = 0; lane < LANES_PER_BEAT; lane++) begin
      if (chosen.addr[4:3] == 2'(lane)) begin
        w_push.data[64*lane+:64] = chosen.data;
        w_push.strb[8*lane+:8]   = chosen.strb;
      end
    end
  end

  // ==========================================================================
  // AW and W channels
  // ==========================================================================

  logic [$clog2(CHANNEL_DEPTH+1)-1:0] aw_count;
  logic [$clog2(CHANNEL_DEPTH+1)-1:0] w_count;

  chf_fifo #(
      .T    (axi_ax_t),
      .DEPTH(CHANNEL_DEPTH)
  ) u_aw_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (issue),
      .in_ready_o (aw_ready_in),
      .in_data_i  (aw_push),
      .out_valid_o(aw_valid_o),
      .out_ready_i(aw_ready_i),
      .out_data_o (aw_o),
      .count_o    (aw_count)
  );

  chf_fifo #(
      .T    (axi_w_t),
      .DEPTH(CHANNEL_DEPTH)
  ) u_w_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (issue),
      .in_ready_o (w_ready_in),
      .in_data_i  (w_push),
      .out_valid_o(w_valid_o),
      .out_ready_i(w_ready_i),
      .out_data_o (w_o),
      .count_o    (w_count)
  );

  // ==========================================================================
  // Responses
  // ==========================================================================

  // Responses on ID 0 return in issue order, so a queue of sources routes them
  logic                                order_valid;
  source_t                             order_source;
  logic    [$clog2(OUTSTANDING+1)-1:0] order_count;
  logic                                b_fire;

  chf_fifo #(
      .T    (source_t),
      .DEPTH(OUTSTANDING)
  ) u_order_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (issue),
      .in_ready_o (order_ready),
      .in_data_i  (pick),
      .out_valid_o(order_valid),
      .out_ready_i(b_fire),
      .out_data_o (order_source),
      .count_o    (order_count)
  );

  assign b_ready_o = order_valid;
  assign b_fire    = b_valid_i && b_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_resp_valid_o <= '0;
      wr_resp_error_o <= '0;
      error_o         <= '0;
    end else begin
      for (int s = 0; s < WR_SOURCES; s++) begin
        wr_resp_valid_o[s] <= b_fire && order_source == source_t'(s);
        wr_resp_error_o[s] <= b_fire && order_source == source_t'(s) && b_i.resp[1];
        error_o[s]         <= b_fire && order_source == source_t'(s) && b_i.resp[1];
      end
    end
  end

  assign idle_o = order_count == '0 && aw_count == '0 && w_count == '0;

  logic unused_b_id;
  assign unused_b_id = ^b_i.id;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_issue_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue |-> ##ISSUE_LATENCY aw_valid_o && w_valid_o);

  a_response_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_fire |-> ##RESPONSE_LATENCY (|wr_resp_valid_o));

  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
      aw_o
  ));

  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_valid_o && !w_ready_i |=> w_valid_o && $stable(
      w_o
  ));

  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_i |-> order_valid && b_i.id == '0);

  a_aw_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_valid_o |-> aw_o.len == '0 && aw_o.id == '0 && aw_o.addr[4:0] == '0);

  a_w_one_lane :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_valid_o |-> w_o.last && $countones(
      w_o.strb
  ) <= 8);

  a_request_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> chosen.addr[2:0] == '0);

  a_resp_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(wr_resp_valid_o));
`endif

endmodule
