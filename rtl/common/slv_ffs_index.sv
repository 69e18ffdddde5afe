// Find first set, index only

module slv_ffs_index #(
    parameter int unsigned N = 8,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [    N-1:0] ffs_in,
    output logic             ffs_valid,
    output logic [IDX_W-1:0] ffs_idx
);

  localparam int unsigned LEVELS = (N > 1) ? $clog2(N) : 0;
  localparam int unsigned LEAVES = 1 << LEVELS;

  if (LEVELS == 0) begin : g_single
    assign ffs_valid = ffs_in[0];
    assign ffs_idx   = '0;
  end else begin : g_tree
    // Pad leaves to a power of two
    logic [LEAVES-1:0] leaf_valid;

    always_comb begin
      leaf_valid = '0;
      leaf_valid[N-1:0] = ffs_in;
    end

    // Merge pairs upward, taking the lower half's index when it has a request
    // An empty node gives all ones, as slv_ffs does, because the round-robin pick builds its idle
    // index on that value.
    for (genvar level = 0; level <= LEVELS; level++) begin : g_up
      localparam int unsigned NODES = LEAVES >> level;
      localparam int unsigned NODE_IDX_W = (level > 0) ? level : 1;

      logic [NODES-1:0] node_valid;
      /* verilator lint_off UNUSEDSIGNAL */
      // A leaf has no index bits, so its index is a placeholder.
      logic [NODES-1:0][NODE_IDX_W-1:0] node_idx;
      /* verilator lint_on UNUSEDSIGNAL */

      if (level == 0) begin : g_leaf
        assign node_valid = leaf_valid;
        assign node_idx   = '0;
      end else begin : g_node
        for (genvar node = 0; node < NODES; node++) begin : g_pair
          logic low_valid;

          assign low_valid = g_up[level-1].node_valid[2*node];
          assign node_valid[node] = low_valid || g_up[level-1].node_valid[2*node+1];

          if (level == 1) begin : g_bottom
            assign node_idx[node] = !low_valid;
          end else begin : g_upper
            assign node_idx[node] = {
              !low_valid,
              low_valid ? g_up[level-1].node_idx[2*node] : g_up[level-1].node_idx[2*node+1]
            };
          end
        end
      end
    end

    assign ffs_valid = g_up[LEVELS].node_valid[0];
    assign ffs_idx   = g_up[LEVELS].node_idx[0];
  end

endmodule
