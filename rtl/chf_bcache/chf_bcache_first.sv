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

  // A width that is not a power of two is padded with leaves that are never set
  localparam int unsigned LEAVES = 1 << INDEX_W;

  if (N < 2) begin : g_size_check
    $error("chf_bcache_first needs a width of at least 2");
  end

  // Heap order: node i has children 2i and 2i+1, the leaves are LEAVES to
  // 2 LEAVES - 1 and the root is node 1, so the depth is INDEX_W two-input steps
  logic [  LEAVES-1:0]              padded;
  logic [2*LEAVES-1:1]              node_found;
  logic [2*LEAVES-1:1][INDEX_W-1:0] node_index;

  assign padded = LEAVES'(bits_i);

  for (genvar i = 0; i < LEAVES; i++) begin : g_leaf
    assign node_found[LEAVES+i] = padded[i];
    assign node_index[LEAVES+i] = INDEX_W'(i);
  end

  for (genvar i = 1; i < LEAVES; i++) begin : g_node
    assign node_found[i] = node_found[2*i] || node_found[2*i+1];
    assign node_index[i] = node_found[2*i] ? node_index[2*i] : node_index[2*i+1];
  end

  assign found_o = node_found[1];
  assign index_o = node_index[1];

endmodule
