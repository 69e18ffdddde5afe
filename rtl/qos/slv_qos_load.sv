// Load class from occupancy

module slv_qos_load
  import slv_pkg::*;
#(
    parameter int unsigned NUM_PIPES  = 2,
    parameter int unsigned NUM_MPORTS = 4
) (
    input logic clk,
    input logic rst_n,

    input logic [2:0][COUNT_W-1:0] load_threshold,

    input  logic [   NUM_PIPES-1:0][COUNT_W-1:0] trk_occupancy,
    input  logic [  NUM_MPORTS-1:0][COUNT_W-1:0] mport_queue_count,
    output logic [LOAD_CLASS_W-1:0]              load_class
);

  localparam int unsigned TERMS = NUM_PIPES + NUM_MPORTS;
  localparam int unsigned LEVELS = $clog2(TERMS);
  localparam int unsigned LEAVES = 1 << LEVELS;
  localparam int unsigned TOTAL_W = COUNT_W + LEVELS;

  logic [LEVELS:0][LEAVES-1:0][TOTAL_W-1:0] total_tree_l0;
  logic [TOTAL_W-1:0] total_l1;
  logic [LOAD_CLASS_W-1:0] class_l1;
  logic [LOAD_CLASS_W-1:0] class_l2;

  // Add the occupancies in a tree
  always_comb begin
    total_tree_l0 = '0;
    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      total_tree_l0[0][pipe] = TOTAL_W'(trk_occupancy[pipe]);
    end
    for (int unsigned port = 0; port < NUM_MPORTS; port++) begin
      total_tree_l0[0][NUM_PIPES+port] = TOTAL_W'(mport_queue_count[port]);
    end
    for (int unsigned level = 1; level <= LEVELS; level++) begin
      for (int unsigned node = 0; node < (LEAVES >> level); node++) begin
        total_tree_l0[level][node] = total_tree_l0[level-1][2*node] +
            total_tree_l0[level-1][2*node+1];
      end
    end
  end

  // Register the total, then the class
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_l1 <= '0;
    end else begin
      total_l1 <= total_tree_l0[LEVELS][0];
    end
  end

  always_comb begin
    if (total_l1 < TOTAL_W'(load_threshold[0])) begin
      class_l1 = LOAD_CLASS_W'(0);
    end else if (total_l1 < TOTAL_W'(load_threshold[1])) begin
      class_l1 = LOAD_CLASS_W'(1);
    end else if (total_l1 < TOTAL_W'(load_threshold[2])) begin
      class_l1 = LOAD_CLASS_W'(2);
    end else begin
      class_l1 = LOAD_CLASS_W'(3);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_l2 <= '0;
    end else begin
      class_l2 <= class_l1;
    end
  end

  assign load_class = class_l2;

endmodule
