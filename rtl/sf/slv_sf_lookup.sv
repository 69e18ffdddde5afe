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
    input  logic                   walk_valid,
    input  logic                   walk_flush,
    input  logic [      SET_W-1:0] walk_set,
    input  logic [  NUM_HOSTS-1:0] walk_hosts,
    input  logic [BLOCK_IDX_W-1:0] walk_block,
    output logic                   lookup_walk_grant,
    output logic                   lookup_walk_more_valid,
    output logic [      SET_W-1:0] lookup_walk_more_set,
    output logic                   lookup_reset_busy,
    output logic                   lookup_flush_busy,
    output logic                   lookup_walk_block_busy,

    // Back-invalidate table
    input  logic                   table_free,
    input  logic [TABLE_IDX_W-1:0] table_free_index,
    output logic                   lookup_table_reserve,
    output logic                   lookup_table_release,
    output logic [TABLE_IDX_W-1:0] lookup_table_release_index,
    output logic                   lookup_table_start,
    output logic [TABLE_IDX_W-1:0] lookup_table_start_index,
    output logic [ DPA_LINE_W-1:0] lookup_table_start_line,
    output logic [  NUM_HOSTS-1:0] lookup_table_start_hosts,
    output logic                   lookup_table_start_owner_valid,
    output logic [     HOST_W-1:0] lookup_table_start_owner,
    output logic                   lookup_table_start_tracked,
    output logic [  TRK_IDX_W-1:0] lookup_table_start_entry,
    output logic [ DPA_LINE_W-1:0] lookup_table_check_line,
    output logic [     HOST_W-1:0] lookup_table_check_host,
    input  logic                   table_lookup_owner_match,

    // Completion of executed evictions
    input logic                 table_lookup_done_valid,
    input logic [TRK_IDX_W-1:0] table_lookup_done_entry,

    // Pipeline state for the bound checker
    output logic [EVICT_RESERVE-1:0][1:0] evict_state
);

  // A line holds only its block and block offset bits. One of them is left out of the tag when the
  // pipeline parity covers a bit above the set index.
  localparam int unsigned BLOCK_LINES_SHIFT = BLOCK_SHIFT - LINE_SHIFT;
  localparam int unsigned LINE_USED_W = BLOCK_IDX_W + BLOCK_LINES_SHIFT;
  localparam int unsigned PIPE_DROP = ((NUM_PIPES > 1) && (SET_W < BLOCK_LINES_SHIFT)) ? 1 : 0;
  localparam int unsigned WAY_TAG_W = LINE_USED_W - SET_W - PIPE_DROP;
  localparam int unsigned WAY_USED_W = WAY_TAG_W + NUM_HOSTS + 2;
  localparam int unsigned WAY_W = (WAY_USED_W > 32) ? WAY_USED_W : 32;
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

  typedef struct packed {
    logic                 mark;
    logic                 owned;
    logic [NUM_HOSTS-1:0] sharers;
    logic [WAY_TAG_W-1:0] tag;
  } way_t;

  function automatic logic [WAY_TAG_W-1:0] tag_of(input logic [DPA_LINE_W-1:0] line);
    return WAY_TAG_W'(line >> (SET_W + PIPE_DROP));
  endfunction

  // The bit left out of the tag lies inside the block offset
  function automatic logic [BLOCK_IDX_W-1:0] block_of(input logic [WAY_TAG_W-1:0] tag,
                                                      input logic [SET_W-1:0] set);
    logic [DPA_LINE_W-1:0] line;
    line = (DPA_LINE_W'(tag) << (SET_W + PIPE_DROP)) | DPA_LINE_W'(set);
    return BLOCK_IDX_W'(line >> BLOCK_LINES_SHIFT);
  endfunction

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
  logic slot_free;
  logic walk_turn_q;
  logic walk_first;
  logic lookup_wrback;
  logic lookup_accept;
  operation_t operation_s0;

  // Hold lookups for the walkers' turn only while a walker can take the slot, because a flush
  // operation may wait for a table entry that waits for a WrBack at this port.
  assign slot_free = !walk_init_active && !valid_s1 && !valid_s3;
  assign walk_first = walk_turn_q && walk_valid;
  assign sf_trk_wrback_ready = slot_free && !walk_first;
  assign sf_trk_read_ready = slot_free && !walk_first && table_free;
  assign lookup_wrback = (trk_sf_lookup.op == OP_WRBACK) || (trk_sf_lookup.op == OP_EVICT);
  assign lookup_accept = trk_sf_lookup_valid
      && (lookup_wrback ? sf_trk_wrback_ready : sf_trk_read_ready);
  assign lookup_walk_grant = walk_valid && slot_free && !lookup_accept;
  assign lookup_table_reserve = (lookup_accept && !lookup_wrback)
      || (lookup_walk_grant && walk_flush);

  // Give the walkers the next slot after a lookup passed them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_turn_q <= 1'b0;
    end else if (lookup_walk_grant) begin
      walk_turn_q <= 1'b0;
    end else if (walk_valid && lookup_accept) begin
      walk_turn_q <= 1'b1;
    end
  end

  always_comb begin
    operation_s0.lookup = lookup_accept ? trk_sf_lookup : '0;
    operation_s0.table_index = table_free_index;
    operation_s0.hosts = walk_hosts;
    if (lookup_accept) begin
      operation_s0.kind = KIND_LOOKUP;
      operation_s0.set  = trk_sf_lookup.dpa_line[SET_W-1:0];
    end else begin
      operation_s0.kind = walk_flush ? KIND_FLUSH : KIND_RESET;
      operation_s0.set  = walk_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= lookup_accept || lookup_walk_grant;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_accept || lookup_walk_grant) begin
      operation_s1 <= operation_s0;
    end
  end

  // S1: read the set
  logic ram_ce;
  logic ram_we;
  logic [SET_W-1:0] ram_addr;
  logic [ROW_W-1:0] ram_wdata;
  logic [ROW_W-1:0] ram_rdata;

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
      .ram_rdata(ram_rdata)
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
    row_s2 = (bypass_set_s2 && write_s4) ? row_s4 : ram_rdata;
    for (int unsigned way = 0; way < WAYS; way++) begin
      ways_s2[way] = way_t'(row_s2[way][WAY_USED_W-1:0]);
    end
  end

  // S2: compare tags and classify the ways
  // The flushed block is held by the walker until its last operation has left the pipeline.
  logic [WAY_TAG_W-1:0] request_tag;
  logic [WAYS-1:0] occupied;
  logic [WAYS-1:0] unmarked;
  logic [WAYS-1:0] hit;
  logic [WAYS-1:0] flush_candidate;

  assign request_tag = tag_of(operation_s2.lookup.dpa_line);

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      occupied[way] = (ways_s2[way].sharers != '0) || ways_s2[way].mark;
      unmarked[way] = !ways_s2[way].mark;
      hit[way] = occupied[way] && (ways_s2[way].tag == request_tag);
      flush_candidate[way] = (ways_s2[way].sharers != '0) && !ways_s2[way].mark &&
          (block_of(ways_s2[way].tag, operation_s2.set) == walk_block);
    end
  end

  // S2: find the first empty way
  // The way selects below use only the one-hot outputs of their find-first-set.
  /* verilator lint_off PINCONNECTEMPTY */
  logic [WAYS-1:0] free_onehot;

  slv_ffs #(
      .N(WAYS)
  ) u_free_ffs (
      .ffs_in    (~occupied),
      .ffs_valid (),
      .ffs_idx   (),
      .ffs_onehot(free_onehot)
  );

  // S2: pick the first unmarked way at or after the victim pointer
  logic [WAY_IDX_W-1:0] victim_pointer_q;
  logic [WAYS-1:0] victim_window;
  logic [2*WAYS-1:0] victim_double;

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      victim_window[way] = unmarked[way] && (WAY_IDX_W'(way) >= victim_pointer_q);
    end
  end

  slv_ffs #(
      .N(2 * WAYS)
  ) u_victim_ffs (
      .ffs_in    ({unmarked, victim_window}),
      .ffs_valid (),
      .ffs_idx   (),
      .ffs_onehot(victim_double)
  );

  // S2: find the first way of the flushed block
  logic [WAYS-1:0] flush_first;

  slv_ffs #(
      .N(WAYS)
  ) u_flush_ffs (
      .ffs_in    (flush_candidate),
      .ffs_valid (),
      .ffs_idx   (),
      .ffs_onehot(flush_first)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // S2: check the earlier owners and match the eviction record
  logic evict_match_found;
  logic [RECORD_IDX_W-1:0] evict_match_index;

  assign lookup_table_check_line = operation_s2.lookup.dpa_line;
  assign lookup_table_check_host = operation_s2.lookup.host;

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
      hit_s3 <= hit;
      free_s3 <= free_onehot;
      victim_s3 <= victim_double[WAYS-1:0] | victim_double[2*WAYS-1:WAYS];
      flush_first_s3 <= flush_first;
      flush_more_s3 <= (flush_candidate & ~flush_first) != '0;
      owner_match_s3 <= table_lookup_owner_match;
      record_found_s3 <= evict_match_found;
      record_index_s3 <= evict_match_index;
    end
  end

  // S3: decide the operation
  logic [WAYS-1:0][WAY_W-1:0] row_s3;
  logic evict_free;
  logic [TRK_IDX_W-1:0] evict_read_requester;
  logic [HOST_W-1:0] evict_read_host;
  logic evict_read_exclusive;
  logic [DPA_LINE_W-1:0] evict_read_line;
  logic [WAY_IDX_W-1:0] evict_read_way;
  logic [TABLE_IDX_W-1:0] evict_read_table_index;
  logic decide_write;
  logic [WAYS-1:0][WAY_W-1:0] decide_row_next;
  logic decide_result_valid;
  sf_result_t decide_result;
  logic decide_evict_open;
  logic [DPA_LINE_W-1:0] decide_evict_open_victim;
  logic [WAY_IDX_W-1:0] decide_evict_open_way;
  logic decide_evict_close;
  logic decide_walk_more;
  logic decide_victim_advance;
  logic [WAY_IDX_W-1:0] decide_victim_next;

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
      .decide_valid                  (valid_s3),
      .decide_reset                  (operation_s3.kind == KIND_RESET),
      .decide_flush                  (operation_s3.kind == KIND_FLUSH),
      .decide_lookup                 (operation_s3.lookup),
      .decide_set                    (operation_s3.set),
      .decide_hosts                  (operation_s3.hosts),
      .decide_table_index            (operation_s3.table_index),
      .decide_row                    (row_s3),
      .decide_hit                    (hit_s3),
      .decide_free                   (free_s3),
      .decide_victim                 (victim_s3),
      .decide_flush_first            (flush_first_s3),
      .decide_flush_more             (flush_more_s3),
      .decide_owner_match            (owner_match_s3),
      .decide_record_found           (record_found_s3),
      .evict_free                    (evict_free),
      .evict_read_requester          (evict_read_requester),
      .evict_read_host               (evict_read_host),
      .evict_read_exclusive          (evict_read_exclusive),
      .evict_read_line               (evict_read_line),
      .evict_read_way                (evict_read_way),
      .evict_read_table_index        (evict_read_table_index),
      .decide_write                  (decide_write),
      .decide_row_next               (decide_row_next),
      .decide_result_valid           (decide_result_valid),
      .decide_result                 (decide_result),
      .decide_table_release          (lookup_table_release),
      .decide_table_release_index    (lookup_table_release_index),
      .decide_table_start            (lookup_table_start),
      .decide_table_start_index      (lookup_table_start_index),
      .decide_table_start_line       (lookup_table_start_line),
      .decide_table_start_hosts      (lookup_table_start_hosts),
      .decide_table_start_owner_valid(lookup_table_start_owner_valid),
      .decide_table_start_owner      (lookup_table_start_owner),
      .decide_table_start_tracked    (lookup_table_start_tracked),
      .decide_table_start_entry      (lookup_table_start_entry),
      .decide_evict_open             (decide_evict_open),
      .decide_evict_open_victim      (decide_evict_open_victim),
      .decide_evict_open_way         (decide_evict_open_way),
      .decide_evict_close            (decide_evict_close),
      .decide_walk_more              (decide_walk_more),
      .decide_victim_advance         (decide_victim_advance),
      .decide_victim_next            (decide_victim_next)
  );

  // Keep the eviction records
  slv_sf_evict #(
      .EVICT_RESERVE(EVICT_RESERVE),
      .WAYS         (WAYS),
      .BIT_ENTRIES  (BIT_ENTRIES),
      .BLOCK_SHIFT  (BLOCK_SHIFT)
  ) u_evict (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .evict_free                   (evict_free),
      .lookup_evict_open            (decide_evict_open),
      .lookup_evict_open_requester  (operation_s3.lookup.entry),
      .lookup_evict_open_host       (operation_s3.lookup.host),
      .lookup_evict_open_exclusive  (operation_s3.lookup.op == OP_RDE),
      .lookup_evict_open_line       (operation_s3.lookup.dpa_line),
      .lookup_evict_open_victim     (decide_evict_open_victim),
      .lookup_evict_open_way        (decide_evict_open_way),
      .lookup_evict_open_table_index(operation_s3.table_index),
      .trk_sf_evict_valid           (trk_sf_evict_valid),
      .trk_sf_evict_entry           (trk_sf_evict_entry),
      .lookup_evict_match_entry     (operation_s2.lookup.entry),
      .evict_match_found            (evict_match_found),
      .evict_match_index            (evict_match_index),
      .lookup_evict_read_index      (record_index_s3),
      .evict_read_requester         (evict_read_requester),
      .evict_read_host              (evict_read_host),
      .evict_read_exclusive         (evict_read_exclusive),
      .evict_read_line              (evict_read_line),
      .evict_read_way               (evict_read_way),
      .evict_read_table_index       (evict_read_table_index),
      .lookup_evict_close           (decide_evict_close),
      .table_evict_done_valid       (table_lookup_done_valid),
      .table_evict_done_entry       (table_lookup_done_entry),
      .walk_evict_block             (walk_block),
      .evict_walk_block_busy        (lookup_walk_block_busy),
      .evict_state                  (evict_state)
  );

  // Move the victim pointer past each victim
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      victim_pointer_q <= '0;
    end else if (decide_victim_advance) begin
      victim_pointer_q <= decide_victim_next;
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
      write_s4 <= decide_write;
      result_valid_s4 <= decide_result_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      set_s4 <= operation_s3.set;
      row_s4 <= decide_row_next;
      result_s4 <= decide_result;
    end
  end

  assign sf_trk_result_valid = result_valid_s4;
  assign sf_trk_result = result_s4;

  // Report walker progress
  assign lookup_walk_more_valid = decide_walk_more;
  assign lookup_walk_more_set = operation_s3.set;

  assign lookup_reset_busy = (valid_s1 && (operation_s1.kind == KIND_RESET))
      || (valid_s2 && (operation_s2.kind == KIND_RESET))
      || (valid_s3 && (operation_s3.kind == KIND_RESET));
  assign lookup_flush_busy = (valid_s1 && (operation_s1.kind == KIND_FLUSH))
      || (valid_s2 && (operation_s2.kind == KIND_FLUSH))
      || (valid_s3 && (operation_s3.kind == KIND_FLUSH));

endmodule
