// Snoop filter half

module slv_sf
  import slv_pkg::*;
#(
    parameter int unsigned PIPE = 0,
    parameter int unsigned NUM_PIPES = 2,
    parameter int unsigned NUM_HOSTS = 8,
    parameter int unsigned SETS = 1024,
    parameter int unsigned WAYS = 8,
    parameter int unsigned BIT_ENTRIES = 16,
    parameter int unsigned EVICT_RESERVE = 2,
    parameter int unsigned TRK_ENTRIES = 128,
    parameter int unsigned BLOCK_SHIFT = 28
) (
    input logic clk,
    input logic rst_n,

    // Lookups from the tracker
    input  logic       trk_sf_lookup_valid,
    input  sf_lookup_t trk_sf_lookup,
    output logic       sf_trk_read_ready,
    output logic       sf_trk_wrback_ready,

    // Outcomes to the tracker
    output logic       sf_trk_result_valid,
    output sf_result_t sf_trk_result,

    // Eviction entries and back-invalidate completion
    input  logic                 trk_sf_evict_valid,
    input  logic [TRK_IDX_W-1:0] trk_sf_evict_entry,
    output logic                 sf_trk_bi_done_valid,
    output logic [TRK_IDX_W-1:0] sf_trk_bi_done_entry,

    // Back-invalidates to the host ports
    output logic       [NUM_HOSTS-1:0]            sf_hport_bisnp_valid,
    output bisnp_msg_t [NUM_HOSTS-1:0]            sf_hport_bisnp,
    input  logic       [NUM_HOSTS-1:0]            hport_sf_bisnp_take,
    input  logic       [NUM_HOSTS-1:0]            hport_sf_birsp_valid,
    input  logic       [NUM_HOSTS-1:0][TAG_W-1:0] hport_sf_birsp_tag,

    // Decoder ranges for the translation back to host addresses
    input range_t [NUM_HOSTS-1:0][RANGES_PER_HOST-1:0] csr_sf_range,

    // Port reset walk
    input  logic [NUM_HOSTS-1:0] hport_sf_reset_active,
    input  logic [NUM_HOSTS-1:0] hport_sf_host_busy,
    output logic [NUM_HOSTS-1:0] sf_hport_busy,

    // Block flush
    input  logic                   dcm_sf_flush_valid,
    input  logic [BLOCK_IDX_W-1:0] dcm_sf_flush_block,
    output logic                   sf_dcm_flush_done,

    // Clear after reset
    output logic sf_init_done
);

  localparam int unsigned SET_W = (SETS > 1) ? $clog2(SETS) : 1;
  localparam int unsigned TABLE_IDX_W = (BIT_ENTRIES > 1) ? $clog2(BIT_ENTRIES) : 1;

  // The bound checker reads the way widths
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned WAY_USED_W = slv_sf_pkg::way_used_width(
      NUM_PIPES, NUM_HOSTS, SETS, BLOCK_SHIFT
  );
  localparam int unsigned WAY_W = slv_sf_pkg::way_width(NUM_PIPES, NUM_HOSTS, SETS, BLOCK_SHIFT);
  /* verilator lint_on UNUSEDPARAM */

  // Refuse sizes the tags or the indices cannot hold
  if ((SETS & (SETS - 1)) != 0) begin : g_sets_not_power
    $error("slv_sf: SETS %0d is not a power of two", SETS);
  end
  if ((BIT_ENTRIES > (1 << BI_LOCAL_W)) || (BIT_ENTRIES <= EVICT_RESERVE)) begin : g_bad_table
    $error(
        "slv_sf: BIT_ENTRIES %0d outside %0d to %0d",
        BIT_ENTRIES,
        EVICT_RESERVE + 1,
        1 << BI_LOCAL_W
    );
  end
  if (WAYS <= EVICT_RESERVE) begin : g_few_ways
    $error("slv_sf: WAYS %0d must exceed EVICT_RESERVE %0d", WAYS, EVICT_RESERVE);
  end
  if (TRK_ENTRIES > (1 << (TRK_IDX_W - 1))) begin : g_bad_tracker
    $error("slv_sf: TRK_ENTRIES %0d exceeds a tracker half", TRK_ENTRIES);
  end

  // Walker signals
  logic walk_init_active;
  logic [SET_W-1:0] walk_init_set;
  logic walk_valid_s0;
  logic walk_flush_s0;
  logic [SET_W-1:0] walk_set_s0;
  logic [NUM_HOSTS-1:0] walk_hosts_s0;
  logic [BLOCK_IDX_W-1:0] walk_block;
  logic lookup_walk_grant_s0;
  logic lookup_walk_more_valid_s3;
  logic [SET_W-1:0] lookup_walk_more_set_s3;
  logic lookup_reset_busy;
  logic lookup_flush_busy;
  logic lookup_walk_block_busy;
  logic table_walk_block_busy;

  // Table signals
  logic table_free_s0;
  logic [TABLE_IDX_W-1:0] table_free_index_s0;
  logic lookup_table_reserve_s0;
  logic lookup_table_release_s3;
  logic [TABLE_IDX_W-1:0] lookup_table_release_index_s3;
  logic lookup_table_start_s3;
  logic [TABLE_IDX_W-1:0] lookup_table_start_index_s3;
  logic [DPA_LINE_W-1:0] lookup_table_start_line_s3;
  logic [NUM_HOSTS-1:0] lookup_table_start_hosts_s3;
  logic lookup_table_start_owner_valid_s3;
  logic [HOST_W-1:0] lookup_table_start_owner_s3;
  logic lookup_table_start_tracked_s3;
  logic [TRK_IDX_W-1:0] lookup_table_start_entry_s3;
  logic [DPA_LINE_W-1:0] lookup_table_check_line_s2;
  logic [HOST_W-1:0] lookup_table_check_host_s2;
  logic table_lookup_owner_match_s2;

  // The bound checker reads the table and record states
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BIT_ENTRIES-1:0][1:0] table_state;
  logic [EVICT_RESERVE-1:0][1:0] evict_state;
  /* verilator lint_on UNUSEDSIGNAL */

  slv_sf_walk #(
      .NUM_HOSTS(NUM_HOSTS),
      .SETS     (SETS)
  ) u_walk (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .walk_init_active         (walk_init_active),
      .walk_init_set            (walk_init_set),
      .sf_init_done             (sf_init_done),
      .hport_sf_reset_active    (hport_sf_reset_active),
      .hport_sf_host_busy       (hport_sf_host_busy),
      .sf_hport_busy            (sf_hport_busy),
      .dcm_sf_flush_valid       (dcm_sf_flush_valid),
      .dcm_sf_flush_block       (dcm_sf_flush_block),
      .sf_dcm_flush_done        (sf_dcm_flush_done),
      .table_free_s0            (table_free_s0),
      .walk_valid_s0            (walk_valid_s0),
      .walk_flush_s0            (walk_flush_s0),
      .walk_set_s0              (walk_set_s0),
      .walk_hosts_s0            (walk_hosts_s0),
      .walk_block               (walk_block),
      .lookup_walk_grant_s0     (lookup_walk_grant_s0),
      .lookup_walk_more_valid_s3(lookup_walk_more_valid_s3),
      .lookup_walk_more_set_s3  (lookup_walk_more_set_s3),
      .lookup_reset_busy        (lookup_reset_busy),
      .lookup_flush_busy        (lookup_flush_busy),
      .lookup_walk_block_busy   (lookup_walk_block_busy),
      .table_walk_block_busy    (table_walk_block_busy)
  );

  slv_sf_lookup #(
      .PIPE         (PIPE),
      .NUM_PIPES    (NUM_PIPES),
      .NUM_HOSTS    (NUM_HOSTS),
      .SETS         (SETS),
      .WAYS         (WAYS),
      .BIT_ENTRIES  (BIT_ENTRIES),
      .EVICT_RESERVE(EVICT_RESERVE),
      .BLOCK_SHIFT  (BLOCK_SHIFT)
  ) u_lookup (
      .clk                              (clk),
      .rst_n                            (rst_n),
      .trk_sf_lookup_valid              (trk_sf_lookup_valid),
      .trk_sf_lookup                    (trk_sf_lookup),
      .sf_trk_read_ready                (sf_trk_read_ready),
      .sf_trk_wrback_ready              (sf_trk_wrback_ready),
      .sf_trk_result_valid              (sf_trk_result_valid),
      .sf_trk_result                    (sf_trk_result),
      .trk_sf_evict_valid               (trk_sf_evict_valid),
      .trk_sf_evict_entry               (trk_sf_evict_entry),
      .walk_init_active                 (walk_init_active),
      .walk_init_set                    (walk_init_set),
      .walk_valid_s0                    (walk_valid_s0),
      .walk_flush_s0                    (walk_flush_s0),
      .walk_set_s0                      (walk_set_s0),
      .walk_hosts_s0                    (walk_hosts_s0),
      .walk_block                       (walk_block),
      .lookup_walk_grant_s0             (lookup_walk_grant_s0),
      .lookup_walk_more_valid_s3        (lookup_walk_more_valid_s3),
      .lookup_walk_more_set_s3          (lookup_walk_more_set_s3),
      .lookup_reset_busy                (lookup_reset_busy),
      .lookup_flush_busy                (lookup_flush_busy),
      .lookup_walk_block_busy           (lookup_walk_block_busy),
      .table_free_s0                    (table_free_s0),
      .table_free_index_s0              (table_free_index_s0),
      .lookup_table_reserve_s0          (lookup_table_reserve_s0),
      .lookup_table_release_s3          (lookup_table_release_s3),
      .lookup_table_release_index_s3    (lookup_table_release_index_s3),
      .lookup_table_start_s3            (lookup_table_start_s3),
      .lookup_table_start_index_s3      (lookup_table_start_index_s3),
      .lookup_table_start_line_s3       (lookup_table_start_line_s3),
      .lookup_table_start_hosts_s3      (lookup_table_start_hosts_s3),
      .lookup_table_start_owner_valid_s3(lookup_table_start_owner_valid_s3),
      .lookup_table_start_owner_s3      (lookup_table_start_owner_s3),
      .lookup_table_start_tracked_s3    (lookup_table_start_tracked_s3),
      .lookup_table_start_entry_s3      (lookup_table_start_entry_s3),
      .lookup_table_check_line_s2       (lookup_table_check_line_s2),
      .lookup_table_check_host_s2       (lookup_table_check_host_s2),
      .table_lookup_owner_match_s2      (table_lookup_owner_match_s2),
      .table_lookup_done_valid          (sf_trk_bi_done_valid),
      .table_lookup_done_entry          (sf_trk_bi_done_entry),
      .evict_state                      (evict_state)
  );

  slv_sf_table #(
      .PIPE       (PIPE),
      .NUM_PIPES  (NUM_PIPES),
      .NUM_HOSTS  (NUM_HOSTS),
      .BIT_ENTRIES(BIT_ENTRIES),
      .BLOCK_SHIFT(BLOCK_SHIFT)
  ) u_table (
      .clk                              (clk),
      .rst_n                            (rst_n),
      .table_free_s0                    (table_free_s0),
      .table_free_index_s0              (table_free_index_s0),
      .lookup_table_reserve_s0          (lookup_table_reserve_s0),
      .lookup_table_release_s3          (lookup_table_release_s3),
      .lookup_table_release_index_s3    (lookup_table_release_index_s3),
      .lookup_table_start_s3            (lookup_table_start_s3),
      .lookup_table_start_index_s3      (lookup_table_start_index_s3),
      .lookup_table_start_line_s3       (lookup_table_start_line_s3),
      .lookup_table_start_hosts_s3      (lookup_table_start_hosts_s3),
      .lookup_table_start_owner_valid_s3(lookup_table_start_owner_valid_s3),
      .lookup_table_start_owner_s3      (lookup_table_start_owner_s3),
      .lookup_table_start_tracked_s3    (lookup_table_start_tracked_s3),
      .lookup_table_start_entry_s3      (lookup_table_start_entry_s3),
      .lookup_table_check_line_s2       (lookup_table_check_line_s2),
      .lookup_table_check_host_s2       (lookup_table_check_host_s2),
      .table_lookup_owner_match_s2      (table_lookup_owner_match_s2),
      .walk_table_block                 (walk_block),
      .table_walk_block_busy            (table_walk_block_busy),
      .sf_hport_bisnp_valid             (sf_hport_bisnp_valid),
      .sf_hport_bisnp                   (sf_hport_bisnp),
      .hport_sf_bisnp_take              (hport_sf_bisnp_take),
      .hport_sf_birsp_valid             (hport_sf_birsp_valid),
      .hport_sf_birsp_tag               (hport_sf_birsp_tag),
      .csr_sf_range                     (csr_sf_range),
      .sf_trk_bi_done_valid             (sf_trk_bi_done_valid),
      .sf_trk_bi_done_entry             (sf_trk_bi_done_entry),
      .table_state                      (table_state)
  );

endmodule
