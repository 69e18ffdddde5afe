// Tracker retirement of coherent reads and refused write-backs

module slv_trk_retire
  import slv_pkg::*;
#(
    parameter  int unsigned ENTRIES = 128,
    parameter  int unsigned LANES   = 2,
    localparam int unsigned LOCAL_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1
) (
    input logic clk,
    input logic rst_n,

    // Entry table view
    input logic [ENTRIES-1:0] entry_retire,

    output logic [  LANES-1:0]              retire_valid,
    output logic [  LANES-1:0][LOCAL_W-1:0] retire_index,
    output logic [ENTRIES-1:0]              retire_set
);

  localparam int unsigned LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int unsigned GROUP = ENTRIES / LANES;
  localparam int unsigned GROUP_W = (GROUP > 1) ? $clog2(GROUP) : 1;

  if ((LANES < 2) || ((LANES & (LANES - 1)) != 0) || (GROUP * LANES != ENTRIES)) begin : g_bad_lanes
    $error("slv_trk_retire: LANES must be a power of two that divides ENTRIES");
  end

  // Retire one entry per lane, each lane serving every LANES-th entry
  // The pick is registered, so that a retirement reaches the allocation compare from flops like
  // a memory completion. The entry picked last cycle is left out until it has retired.
  logic [LANES-1:0] pick_valid_e;
  logic [LANES-1:0][GROUP_W-1:0] pick_e;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [GROUP-1:0] lane_request_p;
    /* verilator lint_off UNUSEDSIGNAL */
    // The index output is used instead of the grant vector.
    logic [GROUP-1:0] lane_grant_p;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [GROUP_W-1:0] lane_pick_p;
    logic lane_pick_valid_p;

    always_comb begin
      for (int unsigned member = 0; member < GROUP; member++) begin
        lane_request_p[member] = entry_retire[member*LANES+lane] &&
            !(pick_valid_e[lane] && (pick_e[lane] == GROUP_W'(member)));
      end
    end

    slv_rr_arb #(
        .N(GROUP)
    ) u_lane_arb (
        .clk            (clk),
        .rst_n          (rst_n),
        .arb_req        (lane_request_p),
        .arb_advance    (1'b1),
        .arb_grant      (lane_grant_p),
        .arb_grant_idx  (lane_pick_p),
        .arb_grant_valid(lane_pick_valid_p)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pick_valid_e[lane] <= 1'b0;
      end else begin
        pick_valid_e[lane] <= lane_pick_valid_p;
      end
    end

    always_ff @(posedge clk) begin
      if (lane_pick_valid_p) begin
        pick_e[lane] <= lane_pick_p;
      end
    end

    assign retire_valid[lane] = pick_valid_e[lane];
    assign retire_index[lane] = LOCAL_W'({pick_e[lane], LANE_W'(lane)});

    for (genvar member = 0; member < GROUP; member++) begin : g_member
      assign retire_set[member*LANES+lane] = pick_valid_e[lane] &&
          (pick_e[lane] == GROUP_W'(member));
    end
  end

endmodule
