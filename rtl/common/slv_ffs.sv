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

  if (LEVELS == 0) begin : g_single
    assign ffs_valid  = ffs_in[0];
    assign ffs_idx    = '0;
    assign ffs_onehot = ffs_in;
  end else begin : g_tree
    // Pad leaves to a power of two
    logic [LEAVES-1:0] leaf_valid;

    always_comb begin
      leaf_valid = '0;
      leaf_valid[N-1:0] = ffs_in;
    end

    // Reduce pairs upward
    for (genvar level = 0; level <= LEVELS; level++) begin : g_up
      localparam int unsigned NODES = LEAVES >> level;

      logic [NODES-1:0] node_valid;

      if (level == 0) begin : g_leaf
        assign node_valid = leaf_valid;
      end else begin : g_node
        for (genvar node = 0; node < NODES; node++) begin : g_pair
          assign node_valid[node] = g_up[level-1].node_valid[2*node] ||
              g_up[level-1].node_valid[2*node+1];
        end
      end
    end

    assign ffs_valid = g_up[LEVELS].node_valid[0];

    // Pass the hit down, to the lower half when it has a request
    for (genvar depth = 0; depth <= LEVELS; depth++) begin : g_down
      localparam int unsigned NODES = 1 << depth;
      localparam int unsigned LEVEL = LEVELS - depth;

      /* verilator lint_off UNUSEDSIGNAL */
      // Leaves past N are padding, so their hits are never read.
      logic [NODES-1:0] node_hit;
      /* verilator lint_on UNUSEDSIGNAL */

      if (depth == 0) begin : g_root
        assign node_hit = g_up[LEVELS].node_valid;
      end else begin : g_node
        for (genvar node = 0; node < NODES / 2; node++) begin : g_pair
          assign node_hit[2*node] = g_down[depth-1].node_hit[node] &&
              g_up[LEVEL].node_valid[2*node];
          assign node_hit[2*node+1] = g_down[depth-1].node_hit[node] &&
              !g_up[LEVEL].node_valid[2*node];
        end
      end
    end

    assign ffs_onehot = g_down[LEVELS].node_hit[N-1:0];

    // Encode the index from the upper halves that hold the hit
    // Give all ones for an empty input, because the round-robin arbiter's idle index is built on
    // that value.
    for (genvar level = 0; level < LEVELS; level++) begin : g_index
      localparam int unsigned NODES = LEAVES >> level;

      logic [NODES/2-1:0] upper_hit;

      for (genvar node = 0; node < NODES / 2; node++) begin : g_pair
        assign upper_hit[node] = g_down[LEVELS-level].node_hit[2*node+1];
      end

      assign ffs_idx[level] = (|upper_hit) || !ffs_valid;
    end
  end

endmodule
