// Eviction records

module slv_sf_evict
  import slv_pkg::*;
#(
    parameter  int unsigned EVICT_RESERVE = 2,
    parameter  int unsigned WAYS          = 8,
    parameter  int unsigned BIT_ENTRIES   = 16,
    parameter  int unsigned BLOCK_SHIFT   = 28,
    localparam int unsigned RECORD_IDX_W  = (EVICT_RESERVE > 1) ? $clog2(EVICT_RESERVE) : 1,
    localparam int unsigned WAY_IDX_W     = (WAYS > 1) ? $clog2(WAYS) : 1,
    localparam int unsigned TABLE_IDX_W   = (BIT_ENTRIES > 1) ? $clog2(BIT_ENTRIES) : 1
) (
    input logic clk,
    input logic rst_n,

    // Open a record for a miss in a full set
    output logic                   evict_free_s3,
    input  logic                   lookup_evict_open_s3,
    input  logic [  TRK_IDX_W-1:0] lookup_evict_open_requester_s3,
    input  logic [     HOST_W-1:0] lookup_evict_open_host_s3,
    input  logic                   lookup_evict_open_exclusive_s3,
    input  logic [ DPA_LINE_W-1:0] lookup_evict_open_line_s3,
    input  logic [ DPA_LINE_W-1:0] lookup_evict_open_victim_s3,
    input  logic [  WAY_IDX_W-1:0] lookup_evict_open_way_s3,
    input  logic [TABLE_IDX_W-1:0] lookup_evict_open_table_index_s3,

    // Eviction entries from the tracker, in the order of the SF_EVICT outcomes
    input logic                 trk_sf_evict_valid,
    input logic [TRK_IDX_W-1:0] trk_sf_evict_entry,

    // Find the record of an eviction lookup
    input  logic [   TRK_IDX_W-1:0] lookup_evict_match_entry_s2,
    output logic                    evict_match_found_s2,
    output logic [RECORD_IDX_W-1:0] evict_match_index_s2,

    // Read and close a record in the decide stage
    input  logic [RECORD_IDX_W-1:0] lookup_evict_read_index_s3,
    output logic [   TRK_IDX_W-1:0] evict_read_requester_s3,
    output logic [      HOST_W-1:0] evict_read_host_s3,
    output logic                    evict_read_exclusive_s3,
    output logic [  DPA_LINE_W-1:0] evict_read_line_s3,
    output logic [   WAY_IDX_W-1:0] evict_read_way_s3,
    output logic [ TABLE_IDX_W-1:0] evict_read_table_index_s3,
    input  logic                    lookup_evict_close_s3,

    // Completion of executed evictions
    input logic                 table_evict_done_valid,
    input logic [TRK_IDX_W-1:0] table_evict_done_entry,

    // Victims inside a block being flushed
    input  logic [BLOCK_IDX_W-1:0] walk_evict_block,
    output logic                   evict_walk_block_busy,

    // Record states for the bound checker
    output logic [EVICT_RESERVE-1:0][1:0] evict_state
);

  localparam int unsigned BLOCK_LINES_SHIFT = BLOCK_SHIFT - LINE_SHIFT;
  localparam int unsigned ORDER_W = RECORD_IDX_W + 1;

  typedef enum logic [1:0] {
    RECORD_FREE     = 2'd0,
    RECORD_PENDING  = 2'd1,
    RECORD_ARMED    = 2'd2,
    RECORD_EXECUTED = 2'd3
  } record_state_e;

  typedef struct packed {
    logic [TRK_IDX_W-1:0]   requester;
    logic [HOST_W-1:0]      host;
    logic                   exclusive;
    logic [DPA_LINE_W-1:0]  line;
    logic [DPA_LINE_W-1:0]  victim;
    logic [WAY_IDX_W-1:0]   way;
    logic [TABLE_IDX_W-1:0] table_index;
  } record_t;

  record_state_e [EVICT_RESERVE-1:0] state_q;
  record_t [EVICT_RESERVE-1:0] record_q;
  logic [EVICT_RESERVE-1:0][TRK_IDX_W-1:0] entry_q;
  logic [EVICT_RESERVE-1:0][ORDER_W-1:0] order_q;
  logic [ORDER_W-1:0] open_order_q;
  logic [ORDER_W-1:0] arm_order_q;

  // Take the lowest free record
  logic [EVICT_RESERVE-1:0] record_free_s3;
  logic [RECORD_IDX_W-1:0] open_index_s3;

  always_comb begin
    for (int unsigned index = 0; index < EVICT_RESERVE; index++) begin
      record_free_s3[index] = (state_q[index] == RECORD_FREE);
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */  // Opening a record needs the index only.
  slv_ffs #(
      .N(EVICT_RESERVE)
  ) u_free_ffs (
      .ffs_in    (record_free_s3),
      .ffs_valid (evict_free_s3),
      .ffs_idx   (open_index_s3),
      .ffs_onehot()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Arm the oldest pending record with the reported entry
  // Records wait for their entries in opening order, and at most EVICT_RESERVE are open, so an
  // order count one bit wider than the record index tells them apart.
  logic [EVICT_RESERVE-1:0] arm_here;

  always_comb begin
    for (int unsigned index = 0; index < EVICT_RESERVE; index++) begin
      arm_here[index] = trk_sf_evict_valid && (state_q[index] == RECORD_PENDING)
          && (order_q[index] == arm_order_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_order_q <= '0;
      arm_order_q  <= '0;
    end else begin
      if (lookup_evict_open_s3) begin
        open_order_q <= open_order_q + 1'b1;
      end
      if (trk_sf_evict_valid) begin
        arm_order_q <= arm_order_q + 1'b1;
      end
    end
  end

  // Step each record
  // A record stays taken until its eviction retires at its bi_done, because the tracker holds the
  // eviction entry until then and has only EVICT_RESERVE of them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= '{default: RECORD_FREE};
    end else begin
      for (int unsigned index = 0; index < EVICT_RESERVE; index++) begin
        if (lookup_evict_open_s3 && (open_index_s3 == RECORD_IDX_W'(index))) begin
          state_q[index] <= RECORD_PENDING;
        end else if (arm_here[index]) begin
          state_q[index] <= RECORD_ARMED;
        end else if (lookup_evict_close_s3 && (lookup_evict_read_index_s3 == RECORD_IDX_W'(index))) begin
          state_q[index] <= RECORD_EXECUTED;
        end else if ((state_q[index] == RECORD_EXECUTED) && table_evict_done_valid
                     && (table_evict_done_entry == entry_q[index])) begin
          state_q[index] <= RECORD_FREE;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < EVICT_RESERVE; index++) begin
      if (lookup_evict_open_s3 && (open_index_s3 == RECORD_IDX_W'(index))) begin
        order_q[index] <= open_order_q;
        record_q[index].requester <= lookup_evict_open_requester_s3;
        record_q[index].host <= lookup_evict_open_host_s3;
        record_q[index].exclusive <= lookup_evict_open_exclusive_s3;
        record_q[index].line <= lookup_evict_open_line_s3;
        record_q[index].victim <= lookup_evict_open_victim_s3;
        record_q[index].way <= lookup_evict_open_way_s3;
        record_q[index].table_index <= lookup_evict_open_table_index_s3;
      end
      if (arm_here[index]) begin
        entry_q[index] <= trk_sf_evict_entry;
      end
    end
  end

  // Match an eviction lookup by its tracker entry
  logic [EVICT_RESERVE-1:0] entry_match_s2;

  always_comb begin
    evict_match_index_s2 = '0;
    for (int unsigned index = 0; index < EVICT_RESERVE; index++) begin
      entry_match_s2[index] = (state_q[index] == RECORD_ARMED)
          && (entry_q[index] == lookup_evict_match_entry_s2);
      if (entry_match_s2[index]) begin
        evict_match_index_s2 = RECORD_IDX_W'(index);
      end
    end
  end

  assign evict_match_found_s2 = |entry_match_s2;

  // Read a record
  assign evict_read_requester_s3 = record_q[lookup_evict_read_index_s3].requester;
  assign evict_read_host_s3 = record_q[lookup_evict_read_index_s3].host;
  assign evict_read_exclusive_s3 = record_q[lookup_evict_read_index_s3].exclusive;
  assign evict_read_line_s3 = record_q[lookup_evict_read_index_s3].line;
  assign evict_read_way_s3 = record_q[lookup_evict_read_index_s3].way;
  assign evict_read_table_index_s3 = record_q[lookup_evict_read_index_s3].table_index;

  // Find victims of the flushed block
  logic [EVICT_RESERVE-1:0] block_match;

  always_comb begin
    for (int unsigned index = 0; index < EVICT_RESERVE; index++) begin
      block_match[index] = (state_q[index] != RECORD_FREE)
          && (BLOCK_IDX_W'(record_q[index].victim >> BLOCK_LINES_SHIFT) == walk_evict_block);
      evict_state[index] = state_q[index];
    end
  end

  assign evict_walk_block_busy = |block_match;

endmodule
