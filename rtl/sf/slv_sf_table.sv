// Back-invalidate table

module slv_sf_table
  import slv_pkg::*;
#(
    parameter  int unsigned PIPE        = 0,
    parameter  int unsigned NUM_PIPES   = 2,
    parameter  int unsigned NUM_HOSTS   = 8,
    parameter  int unsigned BIT_ENTRIES = 16,
    parameter  int unsigned BLOCK_SHIFT = 28,
    localparam int unsigned TABLE_IDX_W = (BIT_ENTRIES > 1) ? $clog2(BIT_ENTRIES) : 1
) (
    input logic clk,
    input logic rst_n,

    // Reservation at the filter port
    output logic                   table_free_s0,
    output logic [TABLE_IDX_W-1:0] table_free_index_s0,
    input  logic                   lookup_table_reserve_s0,

    // Decide stage
    input logic                   lookup_table_release_s3,
    input logic [TABLE_IDX_W-1:0] lookup_table_release_index_s3,
    input logic                   lookup_table_start_s3,
    input logic [TABLE_IDX_W-1:0] lookup_table_start_index_s3,
    input logic [ DPA_LINE_W-1:0] lookup_table_start_line_s3,
    input logic [  NUM_HOSTS-1:0] lookup_table_start_hosts_s3,
    input logic                   lookup_table_start_owner_valid_s3,
    input logic [     HOST_W-1:0] lookup_table_start_owner_s3,
    input logic                   lookup_table_start_tracked_s3,
    input logic [  TRK_IDX_W-1:0] lookup_table_start_entry_s3,

    // Earlier owner check for a WrBack
    input  logic [DPA_LINE_W-1:0] lookup_table_check_line_s2,
    input  logic [    HOST_W-1:0] lookup_table_check_host_s2,
    output logic                  table_lookup_owner_match_s2,

    // Entries of a block being flushed
    input  logic [BLOCK_IDX_W-1:0] walk_table_block,
    output logic                   table_walk_block_busy,

    // Host ports
    output logic       [NUM_HOSTS-1:0]                      sf_hport_bisnp_valid,
    output bisnp_msg_t [NUM_HOSTS-1:0]                      sf_hport_bisnp,
    input  logic       [NUM_HOSTS-1:0]                      hport_sf_bisnp_take,
    input  logic       [NUM_HOSTS-1:0]                      hport_sf_birsp_valid,
    input  logic       [NUM_HOSTS-1:0][          TAG_W-1:0] hport_sf_birsp_tag,
    input  range_t     [NUM_HOSTS-1:0][RANGES_PER_HOST-1:0] csr_sf_range,

    // Completion to the tracker
    output logic                 sf_trk_bi_done_valid,
    output logic [TRK_IDX_W-1:0] sf_trk_bi_done_entry,

    // Entry states for the bound checker
    output logic [BIT_ENTRIES-1:0][1:0] table_state
);

  localparam int unsigned BLOCK_LINES_SHIFT = BLOCK_SHIFT - LINE_SHIFT;
  localparam logic PIPE_BIT = (NUM_PIPES > 1) ? PIPE[0] : 1'b0;
  localparam logic [TAG_W-BI_LOCAL_W-1:0] OWN_TAG_HIGH = (TAG_W - BI_LOCAL_W)'(PIPE_BIT);

  typedef enum logic [1:0] {
    ENTRY_FREE     = 2'd0,
    ENTRY_RESERVED = 2'd1,
    ENTRY_ACTIVE   = 2'd2,
    ENTRY_DONE     = 2'd3
  } entry_state_e;

  entry_state_e [BIT_ENTRIES-1:0] state_q;
  entry_state_e [BIT_ENTRIES-1:0] state_next;
  logic [BIT_ENTRIES-1:0][DPA_LINE_W-1:0] line_q;
  logic [BIT_ENTRIES-1:0][NUM_HOSTS-1:0] pending_q;
  logic [BIT_ENTRIES-1:0][NUM_HOSTS-1:0] pending_next;
  logic [BIT_ENTRIES-1:0][NUM_HOSTS-1:0] unsent_q;
  logic [BIT_ENTRIES-1:0][NUM_HOSTS-1:0] unsent_next;
  logic [BIT_ENTRIES-1:0] owner_valid_q;
  logic [BIT_ENTRIES-1:0][HOST_W-1:0] owner_q;
  logic [BIT_ENTRIES-1:0] tracked_q;
  logic [BIT_ENTRIES-1:0][TRK_IDX_W-1:0] waiter_q;

  // Offer the lowest free entry
  logic [BIT_ENTRIES-1:0] entry_free_s0;

  always_comb begin
    for (int unsigned index = 0; index < BIT_ENTRIES; index++) begin
      entry_free_s0[index] = (state_q[index] == ENTRY_FREE);
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */  // The offer needs the index only.
  slv_ffs #(
      .N(BIT_ENTRIES)
  ) u_free_ffs (
      .ffs_in    (entry_free_s0),
      .ffs_valid (table_free_s0),
      .ffs_idx   (table_free_index_s0),
      .ffs_onehot()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Decode back-invalidate responses of this pipeline
  logic [BIT_ENTRIES-1:0][NUM_HOSTS-1:0] acked;

  always_comb begin
    acked = '0;
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      if (hport_sf_birsp_valid[host]
          && (hport_sf_birsp_tag[host][TAG_W-1:BI_LOCAL_W] == OWN_TAG_HIGH)
          && (32'(hport_sf_birsp_tag[host][BI_LOCAL_W-1:0]) < BIT_ENTRIES)) begin
        acked[TABLE_IDX_W'(hport_sf_birsp_tag[host][BI_LOCAL_W-1:0])][host] = 1'b1;
      end
    end
  end

  // Send back-invalidates per host
  logic [NUM_HOSTS-1:0] pick_valid_b0;
  logic [NUM_HOSTS-1:0][TABLE_IDX_W-1:0] pick_index_b0;

  for (genvar host = 0; host < NUM_HOSTS; host++) begin : g_host
    logic [BIT_ENTRIES-1:0] host_unsent_b0;

    always_comb begin
      for (int unsigned index = 0; index < BIT_ENTRIES; index++) begin
        host_unsent_b0[index] = unsent_q[index][host];
      end
    end

    slv_sf_bisnp #(
        .PIPE       (PIPE),
        .NUM_PIPES  (NUM_PIPES),
        .BIT_ENTRIES(BIT_ENTRIES),
        .BLOCK_SHIFT(BLOCK_SHIFT)
    ) u_bisnp (
        .clk                 (clk),
        .rst_n               (rst_n),
        .table_unsent_b0     (host_unsent_b0),
        .table_line          (line_q),
        .csr_sf_range        (csr_sf_range[host]),
        .bisnp_pick_valid_b0 (pick_valid_b0[host]),
        .bisnp_pick_index_b0 (pick_index_b0[host]),
        .sf_hport_bisnp_valid(sf_hport_bisnp_valid[host]),
        .sf_hport_bisnp      (sf_hport_bisnp[host]),
        .hport_sf_bisnp_take (hport_sf_bisnp_take[host])
    );
  end

  // Report emptied entries, one a cycle
  logic [BIT_ENTRIES-1:0] entry_done_r0;
  logic [BIT_ENTRIES-1:0] done_grant_r0;
  logic [TABLE_IDX_W-1:0] done_index_r0;
  logic done_valid_r0;
  logic done_valid_r1;
  logic [TRK_IDX_W-1:0] done_entry_r1;

  always_comb begin
    for (int unsigned index = 0; index < BIT_ENTRIES; index++) begin
      entry_done_r0[index] = (state_q[index] == ENTRY_DONE);
    end
  end

  slv_rr_arb #(
      .N(BIT_ENTRIES)
  ) u_done_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .arb_req        (entry_done_r0),
      .arb_advance    (1'b1),
      .arb_grant      (done_grant_r0),
      .arb_grant_idx  (done_index_r0),
      .arb_grant_valid(done_valid_r0)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_r1 <= 1'b0;
    end else begin
      done_valid_r1 <= done_valid_r0;
    end
  end

  always_ff @(posedge clk) begin
    if (done_valid_r0) begin
      done_entry_r1 <= waiter_q[done_index_r0];
    end
  end

  assign sf_trk_bi_done_valid = done_valid_r1;
  assign sf_trk_bi_done_entry = done_entry_r1;

  // Step each entry
  logic [BIT_ENTRIES-1:0] start_here_s3;

  always_comb begin
    for (int unsigned index = 0; index < BIT_ENTRIES; index++) begin
      start_here_s3[index]   = lookup_table_start_s3 && (lookup_table_start_index_s3 == TABLE_IDX_W'(index));
      state_next[index] = state_q[index];
      pending_next[index] = pending_q[index] & ~acked[index];
      unsent_next[index] = unsent_q[index];

      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        if (pick_valid_b0[host] && (pick_index_b0[host] == TABLE_IDX_W'(index))) begin
          unsent_next[index][host] = 1'b0;
        end
      end

      case (state_q[index])
        ENTRY_FREE: begin
          if (lookup_table_reserve_s0 && (table_free_index_s0 == TABLE_IDX_W'(index))) begin
            state_next[index] = ENTRY_RESERVED;
          end
        end
        ENTRY_RESERVED: begin
          if (lookup_table_release_s3 && (lookup_table_release_index_s3 == TABLE_IDX_W'(index))) begin
            state_next[index] = ENTRY_FREE;
          end else if (start_here_s3[index]) begin
            pending_next[index] = lookup_table_start_hosts_s3;
            unsent_next[index]  = lookup_table_start_hosts_s3;
            if (lookup_table_start_hosts_s3 != '0) begin
              state_next[index] = ENTRY_ACTIVE;
            end else if (lookup_table_start_tracked_s3) begin
              state_next[index] = ENTRY_DONE;
            end else begin
              state_next[index] = ENTRY_FREE;
            end
          end
        end
        ENTRY_ACTIVE: begin
          if (pending_q[index] == '0) begin
            state_next[index] = tracked_q[index] ? ENTRY_DONE : ENTRY_FREE;
          end
        end
        default: begin
          if (done_grant_r0[index]) begin
            state_next[index] = ENTRY_FREE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= '{default: ENTRY_FREE};
      pending_q <= '0;
      unsent_q  <= '0;
    end else begin
      state_q   <= state_next;
      pending_q <= pending_next;
      unsent_q  <= unsent_next;
    end
  end

  // Record the line and waiter of a started entry
  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < BIT_ENTRIES; index++) begin
      if (start_here_s3[index]) begin
        line_q[index] <= lookup_table_start_line_s3;
        owner_valid_q[index] <= lookup_table_start_owner_valid_s3;
        owner_q[index] <= lookup_table_start_owner_s3;
        tracked_q[index] <= lookup_table_start_tracked_s3;
        waiter_q[index] <= lookup_table_start_entry_s3;
      end
    end
  end

  // Match a WrBack against the earlier owners
  logic [BIT_ENTRIES-1:0] owner_match_s2;

  always_comb begin
    for (int unsigned index = 0; index < BIT_ENTRIES; index++) begin
      owner_match_s2[index] = (state_q[index] == ENTRY_ACTIVE) && owner_valid_q[index]
          && (owner_q[index] == lookup_table_check_host_s2)
          && (line_q[index] == lookup_table_check_line_s2);
    end
  end

  assign table_lookup_owner_match_s2 = |owner_match_s2;

  // Find entries of the flushed block
  logic [BIT_ENTRIES-1:0] block_match;

  always_comb begin
    for (int unsigned index = 0; index < BIT_ENTRIES; index++) begin
      block_match[index] = ((state_q[index] == ENTRY_ACTIVE) || (state_q[index] == ENTRY_DONE))
          && (BLOCK_IDX_W'(line_q[index] >> BLOCK_LINES_SHIFT) == walk_table_block);
    end
  end

  assign table_walk_block_busy = |block_match;

  always_comb begin
    for (int unsigned index = 0; index < BIT_ENTRIES; index++) begin
      table_state[index] = state_q[index];
    end
  end

endmodule
