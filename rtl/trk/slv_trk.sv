// Tracker half of one pipeline

module slv_trk
  import slv_pkg::*;
#(
    parameter int unsigned PIPE          = 0,
    parameter int unsigned ENTRIES       = 128,
    parameter int unsigned NUM_HOSTS     = 8,
    parameter int unsigned NUM_MPORTS    = 4,
    parameter int unsigned RWD_RESERVE   = 8,
    parameter int unsigned EVICT_RESERVE = 2
) (
    input logic clk,
    input logic rst_n,

    input logic     dec_trk_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The block index is not needed after decode.
    input trk_req_t dec_trk_req,
    /* verilator lint_on UNUSEDSIGNAL */

    // Slot release
    output logic                  trk_dbuf_release_valid,
    output logic [SLOT_IDX_W-1:0] trk_dbuf_release_slot,

    // Memory port issue
    output logic     [NUM_MPORTS-1:0] trk_mport_valid,
    output mem_req_t                  trk_mport_req,
    input  logic     [NUM_MPORTS-1:0] mport_trk_ready,

    // Memory completions, filtered by pipeline
    input logic      [NUM_MPORTS-1:0] mport_trk_rd_done_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Read errors travel as slot poison, and the entry bits above the local index carry only the pipeline.
    input mem_done_t [NUM_MPORTS-1:0] mport_trk_rd_done,
    input logic      [NUM_MPORTS-1:0] mport_trk_wr_done_valid,
    input mem_done_t [NUM_MPORTS-1:0] mport_trk_wr_done,
    /* verilator lint_on UNUSEDSIGNAL */

    // Completions to the host ports
    output logic       [NUM_HOSTS-1:0] trk_hport_ndr_valid,
    output ndr_ready_t [NUM_HOSTS-1:0] trk_hport_ndr,
    input  logic       [NUM_HOSTS-1:0] hport_trk_ndr_take,

    // Accounting and status
    output logic [NUM_HOSTS-1:0][3:0] trk_qos_entry_free_count,
    output logic [  COUNT_W-1:0]      trk_qos_occupancy,
    output logic [          1:0]      trk_dcm_gen_busy,
    output logic [NUM_HOSTS-1:0]      trk_hport_busy,

    output logic          trk_ras_error_valid,
    output error_record_t trk_ras_error,

    // Snoop filter lookups
    output logic       trk_sf_lookup_valid,
    output sf_lookup_t trk_sf_lookup,
    input  logic       sf_trk_read_ready,
    input  logic       sf_trk_wrback_ready,

    // Snoop filter outcomes
    input logic       sf_trk_result_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The entry bits above the local index carry only the pipeline.
    input sf_result_t sf_trk_result,
    /* verilator lint_on UNUSEDSIGNAL */

    // Eviction entries and back-invalidate completion
    output logic                 trk_sf_evict_valid,
    output logic [TRK_IDX_W-1:0] trk_sf_evict_entry,
    input  logic                 sf_trk_bi_done_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The entry bits above the local index carry only the pipeline.
    input  logic [TRK_IDX_W-1:0] sf_trk_bi_done_entry,
    /* verilator lint_on UNUSEDSIGNAL */

    // DRS lines handed to the host ports
    input logic [NUM_HOSTS-1:0]                 hport_trk_drs_take,
    input logic [NUM_HOSTS-1:0][SLOT_IDX_W-1:0] hport_trk_drs_slot
);

  localparam int unsigned LOCAL_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;
  localparam int unsigned ORDER_W = LOCAL_W;
  localparam int unsigned LANES = 2;
  localparam int unsigned GROUP_W = $clog2(ENTRIES / LANES);
  localparam int unsigned LOWER_W = $clog2(LANES + 1);

  typedef struct packed {
    logic                   coherent;
    logic [LINE_HASH_W-1:0] line_hash;
  } order_key_t;

  // Check the build
  if ((ENTRIES < 4) || (ENTRIES > (1 << (TRK_IDX_W - 1))) || ((ENTRIES & (ENTRIES - 1)) != 0))
  begin : g_bad_entries
    $error("slv_trk: ENTRIES must be a power of two from 4 to %0d", 1 << (TRK_IDX_W - 1));
  end
  if ((EVICT_RESERVE < 1) || (ENTRIES <= RWD_RESERVE + EVICT_RESERVE)) begin : g_bad_reserve
    $error("slv_trk: EVICT_RESERVE must be at least 1 and the reserves must leave room");
  end
  if ((NUM_HOSTS > MAX_HOSTS) || (NUM_MPORTS > MAX_MPORTS)) begin : g_bad_ports
    $error("slv_trk: more host or memory ports than the package allows");
  end

  // Entry table
  /* verilator lint_off UNUSEDSIGNAL */
  // The bound checker reads the raw state, blocker counts and filter decisions.
  logic       [     ENTRIES-1:0][        2:0] entry_state;
  logic       [     ENTRIES-1:0][ORDER_W-1:0] entry_count;
  logic       [     ENTRIES-1:0]              entry_passed;
  logic       [     ENTRIES-1:0]              entry_blocked;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [     ENTRIES-1:0]              entry_woken;
  logic       [     ENTRIES-1:0]              entry_link;
  logic       [     ENTRIES-1:0]              entry_succ_valid;
  logic       [     ENTRIES-1:0][LOCAL_W-1:0] entry_succ;
  logic       [     ENTRIES-1:0]              entry_release_pending;
  status_e    [     ENTRIES-1:0]              entry_status;
  logic       [     ENTRIES-1:0]              entry_error_pending;
  logic       [     ENTRIES-1:0]              entry_valid;
  logic       [     ENTRIES-1:0]              entry_lookup;
  logic       [     ENTRIES-1:0]              entry_held;
  logic       [     ENTRIES-1:0]              entry_drs;
  logic       [     ENTRIES-1:0]              entry_retire;
  logic       [     ENTRIES-1:0]              entry_lowerable;
  logic       [     ENTRIES-1:0]              entry_wrback;
  logic       [     ENTRIES-1:0]              entry_coherent_read;
  logic       [     ENTRIES-1:0]              entry_evict;
  logic       [     ENTRIES-1:0]              entry_write;
  logic       [     ENTRIES-1:0]              entry_candidate;
  logic       [     ENTRIES-1:0]              entry_wrback_candidate;
  logic       [     ENTRIES-1:0]              entry_read_candidate;
  logic       [     ENTRIES-1:0]              entry_ndr_ready;
  logic       [     ENTRIES-1:0]              entry_owned;
  logic       [     ENTRIES-1:0]              entry_cleared;
  logic       [     ENTRIES-1:0]              issue_set_r;
  logic       [     ENTRIES-1:0][ HOST_W-1:0] entry_host;
  logic       [     ENTRIES-1:0][MPORT_W-1:0] entry_mport;
  logic       [     ENTRIES-1:0]              entry_generation;
  order_key_t [     ENTRIES-1:0]              entry_key;

  // Match DRS takes with the coherent reads waiting on them
  logic       [     ENTRIES-1:0]              alloc_set_a;
  logic       [     ENTRIES-1:0]              take_hit_e;

  // Decode completions and filter events
  logic [ENTRIES-1:0] read_done_e;
  logic [ENTRIES-1:0] write_done_e;
  logic [ENTRIES-1:0] write_error_e;
  logic result_proceed_e;
  logic result_wait_bi_e;
  logic result_evict_e;
  logic result_retry_e;
  logic result_refuse_e;
  logic [ENTRIES-1:0] result_hit_e;
  logic [ENTRIES-1:0] wake_hit_e;
  logic [ENTRIES-1:0] bi_done_hit_e;
  logic [ENTRIES-1:0] evict_retire_e;
  logic evict_retire_any_e;
  logic [ENTRIES-1:0] lane_set_e;
  logic [ENTRIES-1:0] wake_now_e;
  logic [LANES-1:0] lane_wake_e;
  logic [LANES-1:0][GROUP_W-1:0] lane_wake_member_e;
  logic [LANES-1:0] free_valid_e;
  logic [LANES-1:0][HOST_W-1:0] free_host_e;
  /* verilator lint_off UNUSEDSIGNAL */
  // The checkers and testbench name retirements by this strobe.
  logic [ENTRIES-1:0] retire_set_e;
  /* verilator lint_on UNUSEDSIGNAL */

  slv_trk_event #(
      .PIPE      (PIPE),
      .ENTRIES   (ENTRIES),
      .NUM_MPORTS(NUM_MPORTS),
      .LANES     (LANES)
  ) u_event (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .mport_trk_rd_done_valid(mport_trk_rd_done_valid),
      .mport_trk_rd_done      (mport_trk_rd_done),
      .mport_trk_wr_done_valid(mport_trk_wr_done_valid),
      .mport_trk_wr_done      (mport_trk_wr_done),
      .sf_trk_result_valid    (sf_trk_result_valid),
      .sf_trk_result          (sf_trk_result),
      .sf_trk_bi_done_valid   (sf_trk_bi_done_valid),
      .sf_trk_bi_done_entry   (sf_trk_bi_done_entry),
      .entry_coherent_read    (entry_coherent_read),
      .entry_evict            (entry_evict),
      .entry_held             (entry_held),
      .entry_lookup           (entry_lookup),
      .entry_retire           (entry_retire),
      .entry_write            (entry_write),
      .entry_host             (entry_host),
      .read_done_e            (read_done_e),
      .write_done_e           (write_done_e),
      .write_error_e          (write_error_e),
      .result_proceed_e       (result_proceed_e),
      .result_wait_bi_e       (result_wait_bi_e),
      .result_evict_e         (result_evict_e),
      .result_retry_e         (result_retry_e),
      .result_refuse_e        (result_refuse_e),
      .result_hit_e           (result_hit_e),
      .wake_hit_e             (wake_hit_e),
      .bi_done_hit_e          (bi_done_hit_e),
      .evict_retire_e         (evict_retire_e),
      .evict_retire_any_e     (evict_retire_any_e),
      .lane_set_e             (lane_set_e),
      .wake_now_e             (wake_now_e),
      .lane_wake_e            (lane_wake_e),
      .lane_wake_member_e     (lane_wake_member_e),
      .free_valid_e           (free_valid_e),
      .free_host_e            (free_host_e)
  );

  assign retire_set_e = lane_set_e & entry_retire;

  // Allocate the request
  logic alloc_fire_a;
  /* verilator lint_off UNUSEDSIGNAL */
  // The grant charge guarantees a free entry, and the bound checker asserts it.
  logic alloc_found_a;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LOCAL_W-1:0] alloc_index_a;
  order_key_t request_key_a;
  logic request_ok_a;
  logic request_wrback_a;
  logic request_evict_hit_a;
  logic request_record_hit_a;
  logic request_blocked_a;
  logic fresh_valid_a;
  logic fresh_issue_a;
  mem_req_t fresh_req_a;
  logic lookup_fresh_valid_a;
  logic lookup_fresh_take_a;
  sf_lookup_t lookup_fresh_a;
  logic alloc_release_valid_a;
  logic alloc_release_taken_a;

  slv_trk_alloc #(
      .PIPE   (PIPE),
      .ENTRIES(ENTRIES)
  ) u_alloc (
      .dec_trk_valid        (dec_trk_valid),
      .dec_trk_req          (dec_trk_req),
      .entry_valid          (entry_valid),
      .alloc_fire_a         (alloc_fire_a),
      .alloc_found_a        (alloc_found_a),
      .alloc_index_a        (alloc_index_a),
      .alloc_set_a          (alloc_set_a),
      .request_key_a        (request_key_a),
      .request_ok_a         (request_ok_a),
      .request_wrback_a     (request_wrback_a),
      .request_blocked_a    (request_blocked_a),
      .fresh_valid_a        (fresh_valid_a),
      .fresh_req_a          (fresh_req_a),
      .lookup_fresh_valid_a (lookup_fresh_valid_a),
      .lookup_fresh_a       (lookup_fresh_a),
      .alloc_release_valid_a(alloc_release_valid_a)
  );

  // Match DRS takes with the coherent reads waiting on their slots
  slv_trk_take #(
      .ENTRIES  (ENTRIES),
      .NUM_HOSTS(NUM_HOSTS)
  ) u_take (
      .clk               (clk),
      .rst_n             (rst_n),
      .entry_drs         (entry_drs),
      .alloc_valid       (alloc_fire_a),
      .alloc_index       (alloc_index_a),
      .alloc_slot        (dec_trk_req.slot),
      .alloc_coherent    (dec_trk_req.coherent),
      .alloc_op          (dec_trk_req.op),
      .hport_trk_drs_take(hport_trk_drs_take),
      .hport_trk_drs_slot(hport_trk_drs_slot),
      .take_hit          (take_hit_e)
  );

  // Keep each entry's lines in the payload RAM
  logic error_ram_want_p;
  logic error_ram_grant_p;
  logic [LOCAL_W-1:0] error_ram_raddr_p;
  logic issue_ram_want_p;
  logic issue_ram_grant_p;
  logic [LOCAL_W-1:0] issue_ram_raddr_p;
  logic lookup_ram_want_p;
  logic lookup_ram_grant_p;
  logic [LOCAL_W-1:0] lookup_ram_raddr_p;
  logic [DPA_LINE_W-1:0] ram_dpa_line_r;
  logic [MEM_LINE_W-1:0] ram_mem_line_r;
  logic [SLOT_IDX_W-1:0] ram_slot_r;
  logic [MPORT_W-1:0] ram_mport_r;
  logic [HOST_W-1:0] ram_host_r;
  op_e ram_op_r;

  slv_trk_payload #(
      .ENTRIES(ENTRIES)
  ) u_payload (
      .clk               (clk),
      .rst_n             (rst_n),
      .ram_wen_a         (alloc_fire_a && request_ok_a),
      .ram_waddr_a       (alloc_index_a),
      .ram_dpa_line_a    (dec_trk_req.dpa_line),
      .ram_mem_line_a    (dec_trk_req.mem_line),
      .ram_slot_a        (dec_trk_req.slot),
      .ram_mport_a       (dec_trk_req.mport),
      .ram_host_a        (dec_trk_req.host),
      .ram_op_a          (dec_trk_req.op),
      .error_ram_want_p  (error_ram_want_p),
      .error_ram_grant_p (error_ram_grant_p),
      .error_ram_raddr_p (error_ram_raddr_p),
      .issue_ram_want_p  (issue_ram_want_p),
      .issue_ram_grant_p (issue_ram_grant_p),
      .issue_ram_raddr_p (issue_ram_raddr_p),
      .lookup_ram_want_p (lookup_ram_want_p),
      .lookup_ram_grant_p(lookup_ram_grant_p),
      .lookup_ram_raddr_p(lookup_ram_raddr_p),
      .ram_dpa_line_r    (ram_dpa_line_r),
      .ram_mem_line_r    (ram_mem_line_r),
      .ram_slot_r        (ram_slot_r),
      .ram_mport_r       (ram_mport_r),
      .ram_host_r        (ram_host_r),
      .ram_op_r          (ram_op_r)
  );

  // Order requests of one line
  logic [ENTRIES-1:0] build_set_c;
  logic build_link_c;
  logic [ORDER_W-1:0] build_count_c;
  logic [ENTRIES-1:0] succ_set_c;
  logic [LOCAL_W-1:0] succ_value_c;
  logic [ENTRIES-1:0] wrback_hold_c;
  logic [ENTRIES-1:0] wrback_pick_hold_c;
  logic [ENTRIES-1:0] link_clear_b;
  logic [ENTRIES-1:0][LOWER_W-1:0] entry_lower_sum_b;

  slv_trk_order #(
      .ENTRIES(ENTRIES),
      .LANES  (LANES)
  ) u_order (
      .clk               (clk),
      .rst_n             (rst_n),
      .entry_valid       (entry_valid),
      .entry_woken       (entry_woken),
      .entry_wake_now    (wake_now_e),
      .entry_lowerable   (entry_lowerable),
      .entry_wrback      (entry_wrback),
      .entry_evict       (entry_evict),
      .entry_link        (entry_link),
      .entry_succ_valid  (entry_succ_valid),
      .entry_succ        (entry_succ),
      .entry_key         (entry_key),
      .alloc_fire        (alloc_fire_a),
      .alloc_index       (alloc_index_a),
      .request_ok        (request_ok_a),
      .request_wrback    (request_wrback_a),
      .request_key       (request_key_a),
      .request_evict_hit (request_evict_hit_a),
      .request_record_hit(request_record_hit_a),
      .request_blocked   (request_blocked_a),
      .build_set         (build_set_c),
      .build_link        (build_link_c),
      .build_count       (build_count_c),
      .succ_set          (succ_set_c),
      .succ_value        (succ_value_c),
      .wrback_hold       (wrback_hold_c),
      .wrback_pick_hold  (wrback_pick_hold_c),
      .lane_wake         (lane_wake_e),
      .lane_wake_member  (lane_wake_member_e),
      .link_clear        (link_clear_b),
      .entry_lower_sum   (entry_lower_sum_b)
  );

  // Allocate eviction entries and count what they wait for
  logic evict_alloc_valid_v;
  /* verilator lint_off UNUSEDSIGNAL */
  // The reserve held back at the grant stage guarantees a free entry and a free record, and the
  // bound checker asserts both and reads the index.
  logic evict_alloc_found_v;
  logic record_found;
  logic [LOCAL_W-1:0] evict_alloc_index_v;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ENTRIES-1:0] evict_alloc_set_v;
  order_key_t evict_alloc_key_v;
  logic [HOST_W-1:0] evict_alloc_host_v;
  logic [ENTRIES-1:0] evict_held;
  logic [ENTRIES-1:0] evict_wait;
  logic [EVICT_RESERVE-1:0] record_valid;
  logic [EVICT_RESERVE-1:0][LOCAL_W-1:0] record_entry;
  logic [EVICT_RESERVE-1:0][DPA_LINE_W-1:0] record_line;
  logic evict_idle;

  slv_trk_evict #(
      .PIPE         (PIPE),
      .ENTRIES      (ENTRIES),
      .EVICT_RESERVE(EVICT_RESERVE)
  ) u_evict (
      .clk                (clk),
      .rst_n              (rst_n),
      .sf_trk_result_valid(sf_trk_result_valid),
      .sf_trk_result      (sf_trk_result),
      .entry_valid        (entry_valid),
      .entry_woken        (entry_woken),
      .entry_wake_now     (wake_now_e),
      .entry_passed       (entry_cleared),
      .entry_wrback       (entry_wrback),
      .entry_evict        (entry_evict),
      .entry_lowerable    (entry_lowerable),
      .entry_key          (entry_key),
      .entry_host         (entry_host),
      .entry_alloc_set    (alloc_set_a),
      .alloc_fire         (alloc_fire_a),
      .request_ok         (request_ok_a),
      .request_wrback     (request_wrback_a),
      .request_key        (request_key_a),
      .request_evict_hit  (request_evict_hit_a),
      .request_record_hit (request_record_hit_a),
      .evict_alloc_valid  (evict_alloc_valid_v),
      .evict_alloc_found  (evict_alloc_found_v),
      .evict_alloc_index  (evict_alloc_index_v),
      .evict_alloc_set    (evict_alloc_set_v),
      .evict_alloc_key    (evict_alloc_key_v),
      .evict_alloc_host   (evict_alloc_host_v),
      .evict_held         (evict_held),
      .evict_wait         (evict_wait),
      .evict_retire       (evict_retire_e),
      .record_valid       (record_valid),
      .record_entry       (record_entry),
      .record_line        (record_line),
      .record_found       (record_found),
      .evict_idle         (evict_idle),
      .trk_sf_evict_valid (trk_sf_evict_valid),
      .trk_sf_evict_entry (trk_sf_evict_entry)
  );

  // Issue and response stages
  logic [  ENTRIES-1:0] take_free_e;
  logic [NUM_HOSTS-1:0] take_valid_e;
  logic [  ENTRIES-1:0] error_clear_e;
  logic [  ENTRIES-1:0] release_clear_e;

  slv_trk_issue #(
      .PIPE      (PIPE),
      .ENTRIES   (ENTRIES),
      .NUM_MPORTS(NUM_MPORTS)
  ) u_issue (
      .clk            (clk),
      .rst_n          (rst_n),
      .entry_candidate(entry_candidate),
      .entry_hold     (wrback_pick_hold_c),
      .entry_mport    (entry_mport),
      .issue_ram_want (issue_ram_want_p),
      .issue_ram_grant(issue_ram_grant_p),
      .issue_ram_raddr(issue_ram_raddr_p),
      .ram_mem_line   (ram_mem_line_r),
      .ram_slot       (ram_slot_r),
      .ram_mport      (ram_mport_r),
      .ram_op         (ram_op_r),
      .fresh_valid    (fresh_valid_a),
      .fresh_mport    (dec_trk_req.mport),
      .fresh_req      (fresh_req_a),
      .fresh_issue    (fresh_issue_a),
      .issue_set      (issue_set_r),
      .trk_mport_valid(trk_mport_valid),
      .trk_mport_req  (trk_mport_req),
      .mport_trk_ready(mport_trk_ready)
  );

  slv_trk_resp #(
      .ENTRIES  (ENTRIES),
      .NUM_HOSTS(NUM_HOSTS)
  ) u_resp (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .alloc_fire            (alloc_fire_a),
      .alloc_index           (alloc_index_a),
      .alloc_host            (dec_trk_req.host),
      .alloc_tag             (dec_trk_req.tag),
      .alloc_mport           (dec_trk_req.mport),
      .alloc_slot            (dec_trk_req.slot),
      .entry_ndr_ready       (entry_ndr_ready),
      .entry_error_pending   (entry_error_pending),
      .entry_release_pending (entry_release_pending),
      .entry_host            (entry_host),
      .entry_status          (entry_status),
      .error_ram_want        (error_ram_want_p),
      .error_ram_grant       (error_ram_grant_p),
      .error_ram_raddr       (error_ram_raddr_p),
      .ram_mem_line          (ram_mem_line_r),
      .error_clear           (error_clear_e),
      .alloc_release_valid   (alloc_release_valid_a),
      .alloc_release_taken   (alloc_release_taken_a),
      .release_clear         (release_clear_e),
      .take_free             (take_free_e),
      .take_valid            (take_valid_e),
      .trk_hport_ndr_valid   (trk_hport_ndr_valid),
      .trk_hport_ndr         (trk_hport_ndr),
      .hport_trk_ndr_take    (hport_trk_ndr_take),
      .trk_dbuf_release_valid(trk_dbuf_release_valid),
      .trk_dbuf_release_slot (trk_dbuf_release_slot),
      .trk_ras_error_valid   (trk_ras_error_valid),
      .trk_ras_error         (trk_ras_error)
  );

  // Look up coherent entries at the filter
  logic [ENTRIES-1:0] lookup_set_r;
  logic [ENTRIES-1:0] lookup_drop_l;

  slv_trk_lookup #(
      .PIPE         (PIPE),
      .ENTRIES      (ENTRIES),
      .EVICT_RESERVE(EVICT_RESERVE)
  ) u_lookup (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .entry_wrback_candidate(entry_wrback_candidate),
      .entry_read_candidate  (entry_read_candidate),
      .entry_evict           (entry_evict),
      .entry_host            (entry_host),
      .evict_held            (evict_held),
      .lookup_set            (lookup_set_r),
      .lookup_drop           (lookup_drop_l),
      .record_valid          (record_valid),
      .record_entry          (record_entry),
      .record_line           (record_line),
      .lookup_ram_want       (lookup_ram_want_p),
      .lookup_ram_grant      (lookup_ram_grant_p),
      .lookup_ram_raddr      (lookup_ram_raddr_p),
      .ram_dpa_line          (ram_dpa_line_r),
      .ram_host              (ram_host_r),
      .ram_op                (ram_op_r),
      .fresh_valid           (lookup_fresh_valid_a),
      .fresh_wrback          (request_wrback_a),
      .fresh_lookup          (lookup_fresh_a),
      .fresh_take            (lookup_fresh_take_a),
      .trk_sf_lookup_valid   (trk_sf_lookup_valid),
      .trk_sf_lookup         (trk_sf_lookup),
      .sf_trk_read_ready     (sf_trk_read_ready),
      .sf_trk_wrback_ready   (sf_trk_wrback_ready)
  );

  // Keep the entry table
  slv_trk_table #(
      .ENTRIES(ENTRIES),
      .ORDER_W(ORDER_W),
      .LOWER_W(LOWER_W)
  ) u_table (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .alloc_set_a           (alloc_set_a),
      .dec_trk_req           (dec_trk_req),
      .request_key_a         (request_key_a),
      .request_ok_a          (request_ok_a),
      .request_blocked_a     (request_blocked_a),
      .fresh_issue_a         (fresh_issue_a),
      .lookup_fresh_take_a   (lookup_fresh_take_a),
      .alloc_release_valid_a (alloc_release_valid_a),
      .alloc_release_taken_a (alloc_release_taken_a),
      .evict_alloc_set_v     (evict_alloc_set_v),
      .evict_alloc_host_v    (evict_alloc_host_v),
      .evict_alloc_key_v     (evict_alloc_key_v),
      .build_set_c           (build_set_c),
      .build_link_c          (build_link_c),
      .build_count_c         (build_count_c),
      .succ_set_c            (succ_set_c),
      .succ_value_c          (succ_value_c),
      .wrback_hold_c         (wrback_hold_c),
      .entry_lower_sum_b     (entry_lower_sum_b),
      .link_clear_b          (link_clear_b),
      .evict_held            (evict_held),
      .evict_wait            (evict_wait),
      .issue_set_r           (issue_set_r),
      .lookup_set_r          (lookup_set_r),
      .lookup_drop_l         (lookup_drop_l),
      .result_hit_e          (result_hit_e),
      .result_proceed_e      (result_proceed_e),
      .result_wait_bi_e      (result_wait_bi_e),
      .result_evict_e        (result_evict_e),
      .result_retry_e        (result_retry_e),
      .result_refuse_e       (result_refuse_e),
      .wake_hit_e            (wake_hit_e),
      .bi_done_hit_e         (bi_done_hit_e),
      .evict_retire_e        (evict_retire_e),
      .evict_retire_any_e    (evict_retire_any_e),
      .evict_idle            (evict_idle),
      .read_done_e           (read_done_e),
      .write_done_e          (write_done_e),
      .write_error_e         (write_error_e),
      .take_hit_e            (take_hit_e),
      .lane_set_e            (lane_set_e),
      .take_free_e           (take_free_e),
      .wake_now_e            (wake_now_e),
      .error_clear_e         (error_clear_e),
      .release_clear_e       (release_clear_e),
      .entry_state           (entry_state),
      .entry_valid           (entry_valid),
      .entry_lookup          (entry_lookup),
      .entry_held            (entry_held),
      .entry_drs             (entry_drs),
      .entry_retire          (entry_retire),
      .entry_lowerable       (entry_lowerable),
      .entry_count           (entry_count),
      .entry_link            (entry_link),
      .entry_succ_valid      (entry_succ_valid),
      .entry_succ            (entry_succ),
      .entry_blocked         (entry_blocked),
      .entry_woken           (entry_woken),
      .entry_passed          (entry_passed),
      .entry_release_pending (entry_release_pending),
      .entry_status          (entry_status),
      .entry_error_pending   (entry_error_pending),
      .entry_host            (entry_host),
      .entry_mport           (entry_mport),
      .entry_generation      (entry_generation),
      .entry_key             (entry_key),
      .entry_wrback          (entry_wrback),
      .entry_coherent_read   (entry_coherent_read),
      .entry_evict           (entry_evict),
      .entry_write           (entry_write),
      .entry_owned           (entry_owned),
      .entry_cleared         (entry_cleared),
      .entry_candidate       (entry_candidate),
      .entry_wrback_candidate(entry_wrback_candidate),
      .entry_read_candidate  (entry_read_candidate),
      .entry_ndr_ready       (entry_ndr_ready)
  );

  // Report frees, occupancy and busy flags
  slv_trk_account #(
      .ENTRIES  (ENTRIES),
      .NUM_HOSTS(NUM_HOSTS),
      .FREES    (LANES)
  ) u_account (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .entry_owned             (entry_owned),
      .entry_generation        (entry_generation),
      .alloc_fire              (alloc_fire_a),
      .alloc_host              (dec_trk_req.host),
      .alloc_generation        (dec_trk_req.generation),
      .evict_alloc_valid       (evict_alloc_valid_v),
      .ndr_free                (take_valid_e),
      .free_valid              (free_valid_e),
      .free_host               (free_host_e),
      .evict_free              (evict_retire_any_e),
      .trk_qos_entry_free_count(trk_qos_entry_free_count),
      .trk_qos_occupancy       (trk_qos_occupancy),
      .trk_dcm_gen_busy        (trk_dcm_gen_busy),
      .trk_hport_busy          (trk_hport_busy)
  );

endmodule
