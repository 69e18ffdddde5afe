// Snoop filter set pipeline

module slv_sf_lookup
  import slv_pkg::*;
#(
    parameter  int unsigned PIPE          = 0,
    parameter  int unsigned NUM_PIPES     = 2,
    parameter  int unsigned NUM_HOSTS     = 8,
    parameter  int unsigned SETS          = 1024,
    parameter  int unsigned WAYS          = 8,
    parameter  int unsigned BIT_ENTRIES   = 16,
    parameter  int unsigned EVICT_RESERVE = 2,
    parameter  int unsigned BLOCK_SHIFT   = 28,
    localparam int unsigned SET_W         = (SETS > 1) ? $clog2(SETS) : 1,
    localparam int unsigned TABLE_IDX_W   = (BIT_ENTRIES > 1) ? $clog2(BIT_ENTRIES) : 1,
    localparam int unsigned RECORD_IDX_W  = (EVICT_RESERVE > 1) ? $clog2(EVICT_RESERVE) : 1
) (
    input logic clk,
    input logic rst_n,

    // Tracker
    input  logic                       trk_sf_lookup_valid,
    input  sf_lookup_t                 trk_sf_lookup,
    output logic                       sf_trk_read_ready,
    output logic                       sf_trk_wrback_ready,
    output logic                       sf_trk_result_valid,
    output sf_result_t                 sf_trk_result,
    input  logic                       trk_sf_evict_valid,
    input  logic       [TRK_IDX_W-1:0] trk_sf_evict_entry,

    // Walkers
    input  logic                   walk_init_active,
    input  logic [      SET_W-1:0] walk_init_set,
    input  logic                   walk_valid_s0,
    input  logic                   walk_flush_s0,
    input  logic [      SET_W-1:0] walk_set_s0,
    input  logic [  NUM_HOSTS-1:0] walk_hosts_s0,
    input  logic [BLOCK_IDX_W-1:0] walk_block,
    output logic                   lookup_walk_grant_s0,
    output logic                   lookup_walk_more_valid_s3,
    output logic [      SET_W-1:0] lookup_walk_more_set_s3,
    output logic                   lookup_reset_busy,
    output logic                   lookup_flush_busy,
    output logic                   lookup_walk_block_busy,

    // Back-invalidate table
    input  logic                   table_free_s0,
    input  logic [TABLE_IDX_W-1:0] table_free_index_s0,
    output logic                   lookup_table_reserve_s0,
    output logic                   lookup_table_release_s3,
    output logic [TABLE_IDX_W-1:0] lookup_table_release_index_s3,
    output logic                   lookup_table_start_s3,
    output logic [TABLE_IDX_W-1:0] lookup_table_start_index_s3,
    output logic [ DPA_LINE_W-1:0] lookup_table_start_line_s3,
    output logic [  NUM_HOSTS-1:0] lookup_table_start_hosts_s3,
    output logic                   lookup_table_start_owner_valid_s3,
    output logic [     HOST_W-1:0] lookup_table_start_owner_s3,
    output logic                   lookup_table_start_tracked_s3,
    output logic [  TRK_IDX_W-1:0] lookup_table_start_entry_s3,
    output logic [ DPA_LINE_W-1:0] lookup_table_check_line_s2,
    output logic [     HOST_W-1:0] lookup_table_check_host_s2,
    input  logic                   table_lookup_owner_match_s2,

    // Completion of executed evictions
    input logic                 table_lookup_done_valid,
    input logic [TRK_IDX_W-1:0] table_lookup_done_entry,

    // Pipeline state for the bound checker
    output logic [EVICT_RESERVE-1:0][1:0] evict_state
);

  typedef slv_sf_pkg::way_format#(
      .NUM_PIPES  (NUM_PIPES),
      .NUM_HOSTS  (NUM_HOSTS),
      .SETS       (SETS),
      .BLOCK_SHIFT(BLOCK_SHIFT)
  ) sf_way;
  typedef sf_way::way_t way_t;

  localparam int unsigned WAY_TAG_W = slv_sf_pkg::way_tag_width(NUM_PIPES, SETS, BLOCK_SHIFT);
  localparam int unsigned WAY_USED_W = slv_sf_pkg::way_used_width(
      NUM_PIPES, NUM_HOSTS, SETS, BLOCK_SHIFT
  );
  localparam int unsigned WAY_W = slv_sf_pkg::way_width(NUM_PIPES, NUM_HOSTS, SETS, BLOCK_SHIFT);
  localparam int unsigned WAY_IDX_W = (WAYS > 1) ? $clog2(WAYS) : 1;
  localparam int unsigned ROW_W = WAYS * WAY_W;

  typedef enum logic [1:0] {
    KIND_LOOKUP = 2'd0,
    KIND_RESET  = 2'd1,
    KIND_FLUSH  = 2'd2
  } kind_e;

  typedef struct packed {
    kind_e                  kind;
    sf_lookup_t             lookup;
    logic [SET_W-1:0]       set;
    logic [NUM_HOSTS-1:0]   hosts;
    logic [TABLE_IDX_W-1:0] table_index;
  } operation_t;

  // Pipeline registers
  logic valid_s1;
  operation_t operation_s1;
  logic valid_s2;
  operation_t operation_s2;
  logic bypass_set_s2;
  logic valid_s3;
  operation_t operation_s3;
  logic write_s4;
  logic [SET_W-1:0] set_s4;
  logic [WAYS-1:0][WAY_W-1:0] row_s4;

  // S0: share the port between lookups and walkers
  // A read starts only when no read started in the last cycle and no operation is in the decide
  // stage. Its set is then never written in its read cycle, and a pending write of its set is in
  // the write register when it compares.
  logic slot_free_s0;
  logic walk_turn_q;
  logic walk_first_s0;
  logic lookup_wrback_s0;
  logic lookup_accept_s0;
  operation_t operation_s0;

  // Hold lookups for the walkers' turn only while a walker can take the slot, because a flush
  // operation may wait for a table entry that waits for a WrBack at this port.
  assign slot_free_s0 = !walk_init_active && !valid_s1 && !valid_s3;
  assign walk_first_s0 = walk_turn_q && walk_valid_s0;
  assign sf_trk_wrback_ready = slot_free_s0 && !walk_first_s0;
  assign sf_trk_read_ready = slot_free_s0 && !walk_first_s0 && table_free_s0;
  assign lookup_wrback_s0 = (trk_sf_lookup.op == OP_WRBACK) || (trk_sf_lookup.op == OP_EVICT);
  assign lookup_accept_s0 = trk_sf_lookup_valid
      && (lookup_wrback_s0 ? sf_trk_wrback_ready : sf_trk_read_ready);
  assign lookup_walk_grant_s0 = walk_valid_s0 && slot_free_s0 && !lookup_accept_s0;
  assign lookup_table_reserve_s0 = (lookup_accept_s0 && !lookup_wrback_s0)
      || (lookup_walk_grant_s0 && walk_flush_s0);

  // Give the walkers the next slot after a lookup passed them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_turn_q <= 1'b0;
    end else if (lookup_walk_grant_s0) begin
      walk_turn_q <= 1'b0;
    end else if (walk_valid_s0 && lookup_accept_s0) begin
      walk_turn_q <= 1'b1;
    end
  end

  always_comb begin
    operation_s0.lookup = lookup_accept_s0 ? trk_sf_lookup : '0;
    operation_s0.table_index = table_free_index_s0;
    operation_s0.hosts = walk_hosts_s0;
    if (lookup_accept_s0) begin
      operation_s0.kind = KIND_LOOKUP;
      operation_s0.set  = trk_sf_lookup.dpa_line[SET_W-1:0];
    end else begin
      operation_s0.kind = walk_flush_s0 ? KIND_FLUSH : KIND_RESET;
      operation_s0.set  = walk_set_s0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= lookup_accept_s0 || lookup_walk_grant_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_accept_s0 || lookup_walk_grant_s0) begin
      operation_s1 <= operation_s0;
    end
  end

  // S1: read the set
  logic ram_ce;
  logic ram_we;
  logic [SET_W-1:0] ram_addr;
  logic [ROW_W-1:0] ram_wdata;
  logic [ROW_W-1:0] ram_rdata_s2;

  always_comb begin
    ram_ce = walk_init_active || write_s4 || valid_s1;
    ram_we = walk_init_active || write_s4;
    if (walk_init_active) begin
      ram_addr  = walk_init_set;
      ram_wdata = '0;
    end else if (write_s4) begin
      ram_addr  = set_s4;
      ram_wdata = row_s4;
    end else begin
      ram_addr  = operation_s1.set;
      ram_wdata = row_s4;
    end
  end

  slv_ram_1p #(
      .WORDS(SETS),
      .WIDTH(ROW_W)
  ) u_set_ram (
      .clk      (clk),
      .ram_ce   (ram_ce),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(ram_rdata_s2)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      operation_s2  <= operation_s1;
      bypass_set_s2 <= valid_s3 && (operation_s3.set == operation_s1.set);
    end
  end

  // S2: take a pending write of the same set
  logic [WAYS-1:0][WAY_W-1:0] row_s2;
  way_t [WAYS-1:0] ways_s2;

  always_comb begin
    row_s2 = (bypass_set_s2 && write_s4) ? row_s4 : ram_rdata_s2;
    for (int unsigned way = 0; way < WAYS; way++) begin
      ways_s2[way] = way_t'(row_s2[way][WAY_USED_W-1:0]);
    end
  end

  // S2: compare tags and classify the ways
  // The flushed block is held by the walker until its last operation has left the pipeline.
  logic [WAY_TAG_W-1:0] request_tag_s2;
  logic [WAYS-1:0] occupied_s2;
  logic [WAYS-1:0] unmarked_s2;
  logic [WAYS-1:0] hit_s2;
  logic [WAYS-1:0] flush_candidate_s2;

  assign request_tag_s2 = WAY_TAG_W'(slv_sf_pkg::tag_bits(
      operation_s2.lookup.dpa_line, NUM_PIPES, SETS, BLOCK_SHIFT
  ));

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      occupied_s2[way] = (ways_s2[way].sharers != '0) || ways_s2[way].mark;
      unmarked_s2[way] = !ways_s2[way].mark;
      hit_s2[way] = occupied_s2[way] && (ways_s2[way].tag == request_tag_s2);
      flush_candidate_s2[way] = (ways_s2[way].sharers != '0) && !ways_s2[way].mark &&
          (slv_sf_pkg::block_of_way(DPA_LINE_W'(ways_s2[way].tag), DPA_LINE_W'(operation_s2.set),
                                    NUM_PIPES, SETS, BLOCK_SHIFT) == walk_block);
    end
  end

  // S2: find the first empty way
  // The way selects below use only the one-hot outputs of their find-first-set.
  /* verilator lint_off PINCONNECTEMPTY */
  logic [WAYS-1:0] free_onehot_s2;

  slv_ffs #(
      .N(WAYS)
  ) u_free_ffs (
      .ffs_in    (~occupied_s2),
      .ffs_valid (),
      .ffs_idx   (),
      .ffs_onehot(free_onehot_s2)
  );

  // S2: pick the first unmarked way at or after the victim pointer
  logic [WAY_IDX_W-1:0] victim_pointer_q;
  logic [WAYS-1:0] victim_window_s2;
  logic [2*WAYS-1:0] victim_double_s2;

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      victim_window_s2[way] = unmarked_s2[way] && (WAY_IDX_W'(way) >= victim_pointer_q);
    end
  end

  slv_ffs #(
      .N(2 * WAYS)
  ) u_victim_ffs (
      .ffs_in    ({unmarked_s2, victim_window_s2}),
      .ffs_valid (),
      .ffs_idx   (),
      .ffs_onehot(victim_double_s2)
  );

  // S2: find the first way of the flushed block
  logic [WAYS-1:0] flush_first_s2;

  slv_ffs #(
      .N(WAYS)
  ) u_flush_ffs (
      .ffs_in    (flush_candidate_s2),
      .ffs_valid (),
      .ffs_idx   (),
      .ffs_onehot(flush_first_s2)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // S2: check the earlier owners and match the eviction record
  logic evict_match_found_s2;
  logic [RECORD_IDX_W-1:0] evict_match_index_s2;

  assign lookup_table_check_line_s2 = operation_s2.lookup.dpa_line;
  assign lookup_table_check_host_s2 = operation_s2.lookup.host;

  // S2 to S3 register
  way_t [WAYS-1:0] ways_s3;
  logic [WAYS-1:0] hit_s3;
  logic [WAYS-1:0] free_s3;
  logic [WAYS-1:0] victim_s3;
  logic [WAYS-1:0] flush_first_s3;
  logic flush_more_s3;
  logic owner_match_s3;
  logic record_found_s3;
  logic [RECORD_IDX_W-1:0] record_index_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      operation_s3 <= operation_s2;
      ways_s3 <= ways_s2;
      hit_s3 <= hit_s2;
      free_s3 <= free_onehot_s2;
      victim_s3 <= victim_double_s2[WAYS-1:0] | victim_double_s2[2*WAYS-1:WAYS];
      flush_first_s3 <= flush_first_s2;
      flush_more_s3 <= (flush_candidate_s2 & ~flush_first_s2) != '0;
      owner_match_s3 <= table_lookup_owner_match_s2;
      record_found_s3 <= evict_match_found_s2;
      record_index_s3 <= evict_match_index_s2;
    end
  end

  // S3: decide the operation
  logic [WAYS-1:0][WAY_W-1:0] row_s3;
  logic evict_free_s3;
  logic [TRK_IDX_W-1:0] evict_read_requester_s3;
  logic [HOST_W-1:0] evict_read_host_s3;
  logic evict_read_exclusive_s3;
  logic [DPA_LINE_W-1:0] evict_read_line_s3;
  logic [WAY_IDX_W-1:0] evict_read_way_s3;
  logic [TABLE_IDX_W-1:0] evict_read_table_index_s3;
  logic decide_write_s3;
  logic [WAYS-1:0][WAY_W-1:0] decide_row_next_s3;
  logic decide_result_valid_s3;
  sf_result_t decide_result_s3;
  logic decide_evict_open_s3;
  logic [DPA_LINE_W-1:0] decide_evict_open_victim_s3;
  logic [WAY_IDX_W-1:0] decide_evict_open_way_s3;
  logic decide_evict_close_s3;
  logic decide_walk_more_s3;
  logic decide_victim_advance_s3;
  logic [WAY_IDX_W-1:0] decide_victim_next_s3;

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      row_s3[way] = WAY_W'(ways_s3[way]);
    end
  end

  slv_sf_decide #(
      .PIPE       (PIPE),
      .NUM_PIPES  (NUM_PIPES),
      .NUM_HOSTS  (NUM_HOSTS),
      .SETS       (SETS),
      .WAYS       (WAYS),
      .BIT_ENTRIES(BIT_ENTRIES),
      .BLOCK_SHIFT(BLOCK_SHIFT)
  ) u_decide (
      .decide_valid_s3                  (valid_s3),
      .decide_reset_s3                  (operation_s3.kind == KIND_RESET),
      .decide_flush_s3                  (operation_s3.kind == KIND_FLUSH),
      .decide_lookup_s3                 (operation_s3.lookup),
      .decide_set_s3                    (operation_s3.set),
      .decide_hosts_s3                  (operation_s3.hosts),
      .decide_table_index_s3            (operation_s3.table_index),
      .decide_row_s3                    (row_s3),
      .decide_hit_s3                    (hit_s3),
      .decide_free_s3                   (free_s3),
      .decide_victim_s3                 (victim_s3),
      .decide_flush_first_s3            (flush_first_s3),
      .decide_flush_more_s3             (flush_more_s3),
      .decide_owner_match_s3            (owner_match_s3),
      .decide_record_found_s3           (record_found_s3),
      .evict_free_s3                    (evict_free_s3),
      .evict_read_requester_s3          (evict_read_requester_s3),
      .evict_read_host_s3               (evict_read_host_s3),
      .evict_read_exclusive_s3          (evict_read_exclusive_s3),
      .evict_read_line_s3               (evict_read_line_s3),
      .evict_read_way_s3                (evict_read_way_s3),
      .evict_read_table_index_s3        (evict_read_table_index_s3),
      .decide_write_s3                  (decide_write_s3),
      .decide_row_next_s3               (decide_row_next_s3),
      .decide_result_valid_s3           (decide_result_valid_s3),
      .decide_result_s3                 (decide_result_s3),
      .decide_table_release_s3          (lookup_table_release_s3),
      .decide_table_release_index_s3    (lookup_table_release_index_s3),
      .decide_table_start_s3            (lookup_table_start_s3),
      .decide_table_start_index_s3      (lookup_table_start_index_s3),
      .decide_table_start_line_s3       (lookup_table_start_line_s3),
      .decide_table_start_hosts_s3      (lookup_table_start_hosts_s3),
      .decide_table_start_owner_valid_s3(lookup_table_start_owner_valid_s3),
      .decide_table_start_owner_s3      (lookup_table_start_owner_s3),
      .decide_table_start_tracked_s3    (lookup_table_start_tracked_s3),
      .decide_table_start_entry_s3      (lookup_table_start_entry_s3),
      .decide_evict_open_s3             (decide_evict_open_s3),
      .decide_evict_open_victim_s3      (decide_evict_open_victim_s3),
      .decide_evict_open_way_s3         (decide_evict_open_way_s3),
      .decide_evict_close_s3            (decide_evict_close_s3),
      .decide_walk_more_s3              (decide_walk_more_s3),
      .decide_victim_advance_s3         (decide_victim_advance_s3),
      .decide_victim_next_s3            (decide_victim_next_s3)
  );

  // Keep the eviction records
  slv_sf_evict #(
      .EVICT_RESERVE(EVICT_RESERVE),
      .WAYS         (WAYS),
      .BIT_ENTRIES  (BIT_ENTRIES),
      .BLOCK_SHIFT  (BLOCK_SHIFT)
  ) u_evict (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .evict_free_s3                   (evict_free_s3),
      .lookup_evict_open_s3            (decide_evict_open_s3),
      .lookup_evict_open_requester_s3  (operation_s3.lookup.entry),
      .lookup_evict_open_host_s3       (operation_s3.lookup.host),
      .lookup_evict_open_exclusive_s3  (operation_s3.lookup.op == OP_RDE),
      .lookup_evict_open_line_s3       (operation_s3.lookup.dpa_line),
      .lookup_evict_open_victim_s3     (decide_evict_open_victim_s3),
      .lookup_evict_open_way_s3        (decide_evict_open_way_s3),
      .lookup_evict_open_table_index_s3(operation_s3.table_index),
      .trk_sf_evict_valid              (trk_sf_evict_valid),
      .trk_sf_evict_entry              (trk_sf_evict_entry),
      .lookup_evict_match_entry_s2     (operation_s2.lookup.entry),
      .evict_match_found_s2            (evict_match_found_s2),
      .evict_match_index_s2            (evict_match_index_s2),
      .lookup_evict_read_index_s3      (record_index_s3),
      .evict_read_requester_s3         (evict_read_requester_s3),
      .evict_read_host_s3              (evict_read_host_s3),
      .evict_read_exclusive_s3         (evict_read_exclusive_s3),
      .evict_read_line_s3              (evict_read_line_s3),
      .evict_read_way_s3               (evict_read_way_s3),
      .evict_read_table_index_s3       (evict_read_table_index_s3),
      .lookup_evict_close_s3           (decide_evict_close_s3),
      .table_evict_done_valid          (table_lookup_done_valid),
      .table_evict_done_entry          (table_lookup_done_entry),
      .walk_evict_block                (walk_block),
      .evict_walk_block_busy           (lookup_walk_block_busy),
      .evict_state                     (evict_state)
  );

  // Move the victim pointer past each victim
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      victim_pointer_q <= '0;
    end else if (decide_victim_advance_s3) begin
      victim_pointer_q <= decide_victim_next_s3;
    end
  end

  // S4: write the set and present the outcome
  logic result_valid_s4;
  sf_result_t result_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_s4 <= 1'b0;
      result_valid_s4 <= 1'b0;
    end else begin
      write_s4 <= decide_write_s3;
      result_valid_s4 <= decide_result_valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      set_s4 <= operation_s3.set;
      row_s4 <= decide_row_next_s3;
      result_s4 <= decide_result_s3;
    end
  end

  assign sf_trk_result_valid = result_valid_s4;
  assign sf_trk_result = result_s4;

  // Report walker progress
  assign lookup_walk_more_valid_s3 = decide_walk_more_s3;
  assign lookup_walk_more_set_s3 = operation_s3.set;

  assign lookup_reset_busy = (valid_s1 && (operation_s1.kind == KIND_RESET))
      || (valid_s2 && (operation_s2.kind == KIND_RESET))
      || (valid_s3 && (operation_s3.kind == KIND_RESET));
  assign lookup_flush_busy = (valid_s1 && (operation_s1.kind == KIND_FLUSH))
      || (valid_s2 && (operation_s2.kind == KIND_FLUSH))
      || (valid_s3 && (operation_s3.kind == KIND_FLUSH));

endmodule
