// Tracker entry table

module slv_trk_table
  import slv_pkg::*;
#(
    parameter  int unsigned ENTRIES = 128,
    parameter  int unsigned ORDER_W = 7,
    parameter  int unsigned LOWER_W = 3,
    localparam int unsigned LOCAL_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1,
    localparam int unsigned KEY_W   = LINE_HASH_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Allocation by a request
    input logic     [ENTRIES-1:0] alloc_set_a,
    /* verilator lint_off UNUSEDSIGNAL */
    // Lines and the decode result stay with the payload and the classifier.
    input trk_req_t               dec_trk_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [  KEY_W-1:0] request_key_a,
    input logic                   request_ok_a,
    input logic                   request_blocked_a,
    input logic                   fresh_issue_a,
    input logic                   lookup_fresh_take_a,
    input logic                   alloc_release_valid_a,
    input logic                   alloc_release_taken_a,

    // Allocation as an eviction
    input logic [ENTRIES-1:0] evict_alloc_set_v,
    input logic [ HOST_W-1:0] evict_alloc_host_v,
    input logic [  KEY_W-1:0] evict_alloc_key_v,

    // Predecessors and successors
    input logic [ENTRIES-1:0]              build_set_c,
    input logic                            build_link_c,
    input logic [ORDER_W-1:0]              build_count_c,
    input logic [ENTRIES-1:0]              succ_set_c,
    input logic [LOCAL_W-1:0]              succ_value_c,
    input logic [ENTRIES-1:0]              wrback_hold_c,
    input logic [ENTRIES-1:0][LOWER_W-1:0] entry_lower_sum_b,
    input logic [ENTRIES-1:0]              link_clear_b,
    input logic [ENTRIES-1:0]              evict_held,
    input logic [ENTRIES-1:0]              evict_wait,

    // Progress
    input logic [ENTRIES-1:0] issue_set_r,
    input logic [ENTRIES-1:0] lookup_set_r,
    input logic [ENTRIES-1:0] lookup_drop_l,
    input logic [ENTRIES-1:0] result_hit_e,
    input logic               result_proceed_e,
    input logic               result_wait_bi_e,
    input logic               result_evict_e,
    input logic               result_retry_e,
    input logic               result_refuse_e,
    input logic [ENTRIES-1:0] wake_hit_e,
    input logic [ENTRIES-1:0] bi_done_hit_e,
    input logic [ENTRIES-1:0] evict_retire_e,
    input logic               evict_retire_any_e,
    input logic               evict_idle,
    input logic [ENTRIES-1:0] read_done_e,
    input logic [ENTRIES-1:0] write_done_e,
    input logic [ENTRIES-1:0] write_error_e,
    input logic [ENTRIES-1:0] take_hit_e,
    input logic [ENTRIES-1:0] lane_set_e,
    input logic [ENTRIES-1:0] take_free_e,
    input logic [ENTRIES-1:0] wake_now_e,
    input logic [ENTRIES-1:0] error_clear_e,
    input logic [ENTRIES-1:0] release_clear_e,

    // Entry state
    output logic    [ENTRIES-1:0][        2:0] entry_state,
    output logic    [ENTRIES-1:0]              entry_valid,
    output logic    [ENTRIES-1:0]              entry_lookup,
    output logic    [ENTRIES-1:0]              entry_held,
    output logic    [ENTRIES-1:0]              entry_drs,
    output logic    [ENTRIES-1:0]              entry_retire,
    output logic    [ENTRIES-1:0]              entry_lowerable,
    output logic    [ENTRIES-1:0][ORDER_W-1:0] entry_count,
    output logic    [ENTRIES-1:0]              entry_link,
    output logic    [ENTRIES-1:0]              entry_succ_valid,
    output logic    [ENTRIES-1:0][LOCAL_W-1:0] entry_succ,
    output logic    [ENTRIES-1:0]              entry_blocked,
    output logic    [ENTRIES-1:0]              entry_woken,
    output logic    [ENTRIES-1:0]              entry_passed,
    output logic    [ENTRIES-1:0]              entry_release_pending,
    output status_e [ENTRIES-1:0]              entry_status,
    output logic    [ENTRIES-1:0]              entry_error_pending,

    // Entry fields and what follows from them
    output logic [ENTRIES-1:0][ HOST_W-1:0] entry_host,
    output logic [ENTRIES-1:0][MPORT_W-1:0] entry_mport,
    output logic [ENTRIES-1:0]              entry_generation,
    output logic [ENTRIES-1:0][  KEY_W-1:0] entry_key,
    output logic [ENTRIES-1:0]              entry_wrback,
    output logic [ENTRIES-1:0]              entry_coherent_read,
    output logic [ENTRIES-1:0]              entry_evict,
    output logic [ENTRIES-1:0]              entry_write,
    output logic [ENTRIES-1:0]              entry_owned,
    output logic [ENTRIES-1:0]              entry_cleared,
    output logic [ENTRIES-1:0]              entry_candidate,
    output logic [ENTRIES-1:0]              entry_wrback_candidate,
    output logic [ENTRIES-1:0]              entry_read_candidate,
    output logic [ENTRIES-1:0]              entry_ndr_ready
);

  typedef struct packed {
    logic                   coherent;
    logic [LINE_HASH_W-1:0] line_hash;
  } order_key_t;

  // Class bits that every entry evaluates
  typedef struct packed {
    logic wrback;
    logic coherent_read;
    logic evict;
    logic write;
  } entry_class_t;

  typedef struct packed {
    logic [HOST_W-1:0]  host;
    entry_class_t       class_bits;
    logic [MPORT_W-1:0] mport;
    logic               generation;
    order_key_t         key;
  } entry_info_t;

  entry_info_t [ENTRIES-1:0] entry_info_q;
  logic        [ENTRIES-1:0] entry_wait;
  logic        [ENTRIES-1:0] entry_ndr;
  logic        [ENTRIES-1:0] entry_retry;
  logic        [ENTRIES-1:0] entry_filtered;

  // Decode the fields of each entry
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      entry_host[entry] = entry_info_q[entry].host;
      entry_mport[entry] = entry_info_q[entry].mport;
      entry_generation[entry] = entry_info_q[entry].generation;
      entry_key[entry] = entry_info_q[entry].key;

      entry_wrback[entry] = entry_info_q[entry].class_bits.wrback;
      entry_coherent_read[entry] = entry_info_q[entry].class_bits.coherent_read;
      entry_evict[entry] = entry_info_q[entry].class_bits.evict;
      entry_write[entry] = entry_info_q[entry].class_bits.write;
      entry_filtered[entry] = entry_wrback[entry] || entry_coherent_read[entry] ||
          entry_evict[entry];
      entry_owned[entry] = entry_valid[entry] && !entry_evict[entry];

      // Issue private requests at the head of their line, filtered ones once the filter passed them
      entry_blocked[entry] = (entry_count[entry] != '0) || entry_link[entry] ||
          evict_held[entry] || evict_wait[entry];
      entry_candidate[entry] = entry_wait[entry] && !entry_blocked[entry] &&
          (!entry_filtered[entry] || (entry_passed[entry] && !entry_evict[entry]));
      entry_wrback_candidate[entry] = entry_wait[entry] && !entry_passed[entry] &&
          (entry_wrback[entry] || (entry_evict[entry] && !entry_blocked[entry]));
      entry_read_candidate[entry] = entry_wait[entry] && !entry_passed[entry] &&
          entry_coherent_read[entry] && !entry_blocked[entry] && !entry_retry[entry];

      // Answer once the slot release and error record are out
      entry_ndr_ready[entry] = entry_ndr[entry] && !entry_error_pending[entry] &&
          !entry_release_pending[entry];
    end
  end

  // Count an entry that skips the filter as passed once it issues. While it waits, an eviction
  // holds it like an entry that has not looked up, to avoid a circular wait.
  assign entry_cleared = entry_passed | (~entry_filtered & (~entry_wait | issue_set_r));

  // Update each entry
  entry_info_t alloc_info_a;
  entry_info_t evict_info_v;
  logic request_coherent_a;
  logic retry_release_e;

  assign request_coherent_a = request_key_a[KEY_W-1];

  always_comb begin
    alloc_info_a.host = dec_trk_req.host;
    alloc_info_a.class_bits.wrback = (dec_trk_req.op == OP_WRBACK) && request_coherent_a;
    alloc_info_a.class_bits.coherent_read = request_coherent_a &&
        ((dec_trk_req.op == OP_RDNC) || (dec_trk_req.op == OP_RDS) ||
         (dec_trk_req.op == OP_RDE));
    alloc_info_a.class_bits.evict = (dec_trk_req.op == OP_EVICT);
    alloc_info_a.class_bits.write = (dec_trk_req.op == OP_WRNC) || (dec_trk_req.op == OP_WRBACK);
    alloc_info_a.mport = dec_trk_req.mport;
    alloc_info_a.generation = dec_trk_req.generation;
    alloc_info_a.key = request_key_a;
    evict_info_v.host = evict_alloc_host_v;
    evict_info_v.class_bits = '{wrback: 1'b0, coherent_read: 1'b0, evict: 1'b1, write: 1'b0};
    evict_info_v.mport = '0;
    evict_info_v.generation = 1'b0;
    evict_info_v.key = evict_alloc_key_v;
  end

  // Look up again after an eviction retires, or at once when none is live, because the one
  // behind the outcome may have retired before the outcome arrived
  assign retry_release_e = evict_retire_any_e || evict_idle;

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    always_ff @(posedge clk) begin
      if (alloc_set_a[entry]) begin
        entry_info_q[entry] <= alloc_info_a;
      end else if (evict_alloc_set_v[entry]) begin
        entry_info_q[entry] <= evict_info_v;
      end
    end

    slv_trk_entry #(
        .ORDER_W(ORDER_W),
        .LOWER_W(LOWER_W),
        .LOCAL_W(LOCAL_W)
    ) u_entry (
        .clk                  (clk),
        .rst_n                (rst_n),
        .alloc_set            (alloc_set_a[entry]),
        .alloc_refused        (!request_ok_a),
        .alloc_issue          (fresh_issue_a),
        .alloc_lookup         (lookup_fresh_take_a),
        .alloc_status         (dec_trk_req.status),
        .alloc_blocked        (request_blocked_a),
        .alloc_release        (alloc_release_valid_a && !alloc_release_taken_a),
        .evict_alloc_set      (evict_alloc_set_v[entry]),
        .entry_coherent_read  (entry_coherent_read[entry]),
        .entry_wrback         (entry_wrback[entry]),
        .entry_evict          (entry_evict[entry]),
        .entry_write          (entry_write[entry]),
        .build_set            (build_set_c[entry]),
        .build_link           (build_link_c),
        .build_count          (build_count_c),
        .wrback_hold          (wrback_hold_c[entry]),
        .lower_sum            (entry_lower_sum_b[entry]),
        .link_clear           (link_clear_b[entry]),
        .succ_set             (succ_set_c[entry]),
        .succ_value           (succ_value_c),
        .issue_set            (issue_set_r[entry]),
        .lookup_set           (lookup_set_r[entry]),
        .lookup_drop          (lookup_drop_l[entry]),
        .result_hit           (result_hit_e[entry]),
        .result_proceed       (result_proceed_e),
        .result_wait_bi       (result_wait_bi_e),
        .result_evict         (result_evict_e),
        .result_retry         (result_retry_e),
        .result_refuse        (result_refuse_e),
        .wake_hit             (wake_hit_e[entry]),
        .bi_done_hit          (bi_done_hit_e[entry]),
        .evict_retire         (evict_retire_e[entry]),
        .retry_release        (retry_release_e),
        .read_done            (read_done_e[entry]),
        .write_done           (write_done_e[entry]),
        .write_error          (write_error_e[entry]),
        .take_hit             (take_hit_e[entry]),
        .lane_set             (lane_set_e[entry]),
        .take_free            (take_free_e[entry]),
        .wake_now             (wake_now_e[entry]),
        .error_clear          (error_clear_e[entry]),
        .release_clear        (release_clear_e[entry]),
        .entry_state          (entry_state[entry]),
        .entry_valid          (entry_valid[entry]),
        .entry_wait           (entry_wait[entry]),
        .entry_lookup         (entry_lookup[entry]),
        .entry_held           (entry_held[entry]),
        .entry_drs            (entry_drs[entry]),
        .entry_retire         (entry_retire[entry]),
        .entry_ndr            (entry_ndr[entry]),
        .entry_lowerable      (entry_lowerable[entry]),
        .entry_count          (entry_count[entry]),
        .entry_link           (entry_link[entry]),
        .entry_succ_valid     (entry_succ_valid[entry]),
        .entry_succ           (entry_succ[entry]),
        .entry_woken          (entry_woken[entry]),
        .entry_passed         (entry_passed[entry]),
        .entry_retry          (entry_retry[entry]),
        .entry_release_pending(entry_release_pending[entry]),
        .entry_status         (entry_status[entry]),
        .entry_error_pending  (entry_error_pending[entry])
    );
  end

endmodule
