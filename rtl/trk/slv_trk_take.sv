// Tracker DRS take match

module slv_trk_take
  import slv_pkg::*;
#(
    parameter  int unsigned ENTRIES   = 128,
    parameter  int unsigned NUM_HOSTS = 8,
    parameter  int unsigned LANES     = 2,
    localparam int unsigned LOCAL_W   = (ENTRIES > 1) ? $clog2(ENTRIES) : 1
) (
    input logic clk,
    input logic rst_n,

    // Entry table view
    input logic [ENTRIES-1:0] entry_drs,

    // Slot and class of each allocated request
    input logic                  alloc_valid,
    input logic [   LOCAL_W-1:0] alloc_index,
    /* verilator lint_off UNUSEDSIGNAL */
    // A half's slot pool is no larger than its entries, and the top slot bit is the pipeline.
    input logic [SLOT_IDX_W-1:0] alloc_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                  alloc_coherent,
    input op_e                   alloc_op,

    // DRS lines handed to the host ports
    input logic [NUM_HOSTS-1:0]                 hport_trk_drs_take,
    /* verilator lint_off UNUSEDSIGNAL */
    // The same holds for the slot of each take.
    input logic [NUM_HOSTS-1:0][SLOT_IDX_W-1:0] hport_trk_drs_slot,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [ENTRIES-1:0] take_hit
);

  localparam int unsigned ROWS = ENTRIES;
  localparam int unsigned ROW_W = LOCAL_W;
  localparam int unsigned GROUP = ROWS / LANES;
  localparam int unsigned GROUP_W = (GROUP > 1) ? $clog2(GROUP) : 1;

  if ((LANES < 2) || ((LANES & (LANES - 1)) != 0) || (GROUP * LANES != ROWS)) begin : g_bad_lanes
    $error("slv_trk_take: LANES must be a power of two that divides the slots of a half");
  end

  // Register the takes, which come late in the host port's cycle
  logic [NUM_HOSTS-1:0] take_valid_e;
  logic [NUM_HOSTS-1:0][ROW_W-1:0] take_row_e;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_valid_e <= '0;
    end else begin
      take_valid_e <= hport_trk_drs_take;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      if (hport_trk_drs_take[host]) begin
        take_row_e[host] <= hport_trk_drs_slot[host][ROW_W-1:0];
      end
    end
  end

  // Record the entry of each slot at allocation
  // A slot is taken only after the allocation of its read, and no other request is given the slot
  // until its line is out, so each row names the take's entry. A row keeps a freed entry until the
  // slot is allocated again, which is why only a row of a coherent read queues a take.
  logic [ROWS-1:0] row_coherent_read_q;
  logic [ROWS-1:0][LOCAL_W-1:0] row_entry_q;
  logic [ROWS-1:0] row_alloc;
  logic alloc_coherent_read;

  assign alloc_coherent_read = alloc_coherent &&
      ((alloc_op == OP_RDNC) || (alloc_op == OP_RDS) || (alloc_op == OP_RDE));

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    assign row_alloc[row] = alloc_valid && (alloc_slot[ROW_W-1:0] == ROW_W'(row));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        row_coherent_read_q[row] <= 1'b0;
      end else if (row_alloc[row]) begin
        row_coherent_read_q[row] <= alloc_coherent_read;
      end
    end

    always_ff @(posedge clk) begin
      if (row_alloc[row]) begin
        row_entry_q[row] <= alloc_index;
      end
    end
  end

  // Queue the takes of coherent reads, one bit per slot
  // A slot is taken once per allocation, so a queued take never meets a second one.
  logic [ROWS-1:0] take_rows_e;
  logic [ROWS-1:0] take_queued_q;
  logic [ROWS-1:0] take_request_e;
  logic [ROWS-1:0] take_grant_e;

  always_comb begin
    take_rows_e = '0;
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      for (int unsigned row = 0; row < ROWS; row++) begin
        if (take_valid_e[host] && (take_row_e[host] == ROW_W'(row))) begin
          take_rows_e[row] = 1'b1;
        end
      end
    end
  end

  assign take_request_e = take_queued_q | (take_rows_e & row_coherent_read_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_queued_q <= '0;
    end else begin
      take_queued_q <= take_request_e & ~take_grant_e;
    end
  end

  // Serve one queued take per lane, each lane serving every LANES-th slot
  // A take still queued when its slot is allocated again wins its lane in that cycle, because the
  // row is rewritten at the end of the cycle.
  logic [LANES-1:0] lane_valid_e;
  logic [LANES-1:0][LOCAL_W-1:0] lane_entry_e;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [GROUP-1:0] lane_request_e;
    logic [GROUP-1:0] lane_alloc_e;
    logic lane_force_e;
    logic [GROUP-1:0] lane_arb_grant_e;
    /* verilator lint_off UNUSEDSIGNAL */
    // The grant vector is used instead of the index output.
    logic [GROUP_W-1:0] lane_arb_index_e;
    /* verilator lint_on UNUSEDSIGNAL */
    logic lane_arb_valid_e;
    logic [GROUP-1:0] lane_grant_e;

    always_comb begin
      for (int unsigned member = 0; member < GROUP; member++) begin
        lane_request_e[member] = take_request_e[member*LANES+lane];
        lane_alloc_e[member]   = row_alloc[member*LANES+lane];
      end
    end

    assign lane_force_e = (lane_request_e & lane_alloc_e) != '0;

    slv_rr_arb #(
        .N(GROUP)
    ) u_lane_arb (
        .clk            (clk),
        .rst_n          (rst_n),
        .arb_req        (lane_request_e),
        .arb_advance    (!lane_force_e),
        .arb_grant      (lane_arb_grant_e),
        .arb_grant_idx  (lane_arb_index_e),
        .arb_grant_valid(lane_arb_valid_e)
    );

    assign lane_grant_e = lane_force_e ? lane_alloc_e : lane_arb_grant_e;
    assign lane_valid_e[lane] = lane_force_e || lane_arb_valid_e;

    // Read the granted row through a one-hot AND-OR
    always_comb begin
      lane_entry_e[lane] = '0;
      for (int unsigned member = 0; member < GROUP; member++) begin
        if (lane_grant_e[member]) begin
          lane_entry_e[lane] |= row_entry_q[member*LANES+lane];
        end
      end
    end

    for (genvar member = 0; member < GROUP; member++) begin : g_member
      assign take_grant_e[member*LANES+lane] = lane_grant_e[member];
    end
  end

  // Decode the lanes to the coherent reads waiting on their DRS
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      take_hit[entry] = 1'b0;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (lane_valid_e[lane] && (lane_entry_e[lane] == LOCAL_W'(entry))) begin
          take_hit[entry] = entry_drs[entry];
        end
      end
    end
  end

endmodule
