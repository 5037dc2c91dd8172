// ============================================================================
// chf_reset_sync.sv : reset synchronizer, asynchronous assert
// ============================================================================

module chf_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [1:0] sync_q;

  // Two flops on deassertion, to avoid a metastable reset release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= 2'b00;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_no = sync_q[1];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_release_delayed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_no |-> $past(rst_ni, 2))
  else $error("chf_reset_sync released before two clock edges");
`endif

endmodule
