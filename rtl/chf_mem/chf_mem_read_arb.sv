// ============================================================================
// chf_mem_read_arb.sv : read source arbiter with fill priority and aging
// ============================================================================

module chf_mem_read_arb
  import chf_pkg::*;
#(
    parameter int unsigned AGE_LIMIT = 4
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [RD_SOURCES-1:0] request_i,
    input  logic                  enable_i,
    output logic [RD_SOURCES-1:0] grant_o
);

  // ==========================================================================
  // Classes
  // ==========================================================================

  localparam int unsigned INDEX_W = $clog2(RD_SOURCES);
  localparam int unsigned AGE_W = $clog2(AGE_LIMIT + 1);
  localparam logic [RD_SOURCES-1:0] FILL_MASK = (RD_SOURCES'(1) << RD_BRICK) |
      (RD_SOURCES'(1) << RD_IND);

  typedef logic [INDEX_W-1:0] index_t;

  // First request above the last grant, else the first request
  function automatic index_t round_robin(logic [RD_SOURCES-1:0] request, index_t last);
    index_t pick;
    pick = '0;
    for (int i = RD_SOURCES - 1; i >= 0; i--) begin
      if (request[i]) pick = index_t'(i);
    end
    for (int i = RD_SOURCES - 1; i >= 0; i--) begin
      if (request[i] && index_t'(i) > last) pick = index_t'(i);
    end
    return pick;
  endfunction

  logic   [RD_SOURCES-1:0] fill_request;
  logic   [RD_SOURCES-1:0] prefetch_request;
  logic                    serve_prefetch;
  index_t                  pick;
  index_t                  fill_last_q;
  index_t                  prefetch_last_q;
  logic   [     AGE_W-1:0] age_q;

  assign fill_request = request_i & FILL_MASK;
  assign prefetch_request = request_i & ~FILL_MASK;

  // Prefetch goes first once fills have taken AGE_LIMIT grants past it
  assign serve_prefetch = (|prefetch_request) && (!(|fill_request) || age_q >= AGE_W'(AGE_LIMIT));

  assign pick = serve_prefetch ? round_robin(
      prefetch_request, prefetch_last_q
  ) : round_robin(
      fill_request, fill_last_q
  );

  assign grant_o = (enable_i && (|request_i)) ? RD_SOURCES'(1) << pick : '0;

  // ==========================================================================
  // Round-robin and age state
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_last_q     <= index_t'(RD_IND);
      prefetch_last_q <= index_t'(RD_LIST);
      age_q           <= '0;
    end else if (|grant_o) begin
      if (serve_prefetch) begin
        prefetch_last_q <= pick;
        age_q           <= '0;
      end else begin
        fill_last_q <= pick;
        if (|prefetch_request && age_q < AGE_W'(AGE_LIMIT)) age_q <= age_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o));

  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~request_i) == '0);

  a_grant_when_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enable_i && (|request_i) |-> (|grant_o));

  a_age_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) age_q <= AGE_W'(AGE_LIMIT));
`endif

endmodule
