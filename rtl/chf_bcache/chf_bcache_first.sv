// ============================================================================
// chf_bcache_first.sv : lowest set bit by a balanced tree
// ============================================================================

module chf_bcache_first #(
    parameter  int unsigned N       = 256,
    localparam int unsigned INDEX_W = $clog2(N)
) (
    input  logic [      N-1:0] bits_i,
    output logic               found_o,
    output logic [INDEX_W-1:0] index_o
);

  if (N < 2 || (1 << INDEX_W) != N) begin : g_size_check
    $error("chf_bcache_first needs a power-of-two width of at least 2");
  end

  // Heap order: node i has children 2i and 2i+1, the leaves are N to 2N-1 and
  // the root is node 1, so the depth is log2(N) two-input steps
  logic [2*N-1:1]              node_found;
  logic [2*N-1:1][INDEX_W-1:0] node_index;

  for (genvar i = 0; i < N; i++) begin : g_leaf
    assign node_found[N+i] = bits_i[i];
    assign node_index[N+i] = INDEX_W'(i);
  end

  for (genvar i = 1; i < N; i++) begin : g_node
    assign node_found[i] = node_found[2*i] || node_found[2*i+1];
    assign node_index[i] = node_found[2*i] ? node_index[2*i] : node_index[2*i+1];
  end

  assign found_o = node_found[1];
  assign index_o = node_index[1];

endmodule
