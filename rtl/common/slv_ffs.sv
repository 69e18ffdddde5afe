// Find first set

module slv_ffs #(
    parameter int unsigned N = 8,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [    N-1:0] ffs_in,
    output logic             ffs_valid,
    output logic [IDX_W-1:0] ffs_idx,
    output logic [    N-1:0] ffs_onehot
);

  localparam int unsigned LEVELS = (N > 1) ? $clog2(N) : 0;
  localparam int unsigned LEAVES = 1 << LEVELS;

  // Pad leaves to a power of two
  logic [LEAVES-1:0] leaf_valid;

  always_comb begin
    leaf_valid = '0;
    leaf_valid[N-1:0] = ffs_in;
  end

  // Reduce pairs, lower half first
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int unsigned NODES = LEAVES >> level;
    localparam int unsigned NODE_IDX_W = (level > 0) ? level : 1;

    logic [NODES-1:0] node_valid;

    if (level == 0) begin : g_pair
      assign node_valid = leaf_valid;
    end else begin : g_pair
      logic [NODES-1:0][NODE_IDX_W-1:0] node_idx;

      for (genvar node = 0; node < NODES; node++) begin : g_node
        logic low_valid;
        logic high_valid;

        assign low_valid = g_level[level-1].node_valid[2*node];
        assign high_valid = g_level[level-1].node_valid[2*node+1];
        assign node_valid[node] = low_valid || high_valid;

        if (level == 1) begin : g_bit
          assign node_idx[node] = !low_valid;
        end else begin : g_word
          assign node_idx[node] = low_valid ?
              {1'b0, g_level[level-1].g_pair.node_idx[2*node][level-2:0]} :
              {1'b1, g_level[level-1].g_pair.node_idx[2*node+1][level-2:0]};
        end
      end
    end
  end

  assign ffs_valid = g_level[LEVELS].node_valid[0];

  if (LEVELS == 0) begin : g_single
    assign ffs_idx = '0;
  end else begin : g_tree
    assign ffs_idx = g_level[LEVELS].g_pair.node_idx[0];
  end

  // Decode the index
  always_comb begin
    ffs_onehot = '0;
    for (int unsigned bit_index = 0; bit_index < N; bit_index++) begin
      ffs_onehot[bit_index] = ffs_valid && (ffs_idx == IDX_W'(bit_index));
    end
  end

endmodule
