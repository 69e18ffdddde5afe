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

    // Slot allocation
    /* verilator lint_off UNUSEDSIGNAL */
    // The grant charge guarantees a slot for every request, and the bound checker asserts it.
    input  logic                         dbuf_trk_slot_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [SLOT_IDX_W-1:0] dbuf_trk_slot,
    output logic                         trk_dbuf_alloc_valid,
    output slot_alloc_t                  trk_dbuf_alloc,
    output logic                         trk_dbuf_release_valid,
    output logic        [SLOT_IDX_W-1:0] trk_dbuf_release_slot,

    // Write data moves, seen by every host port
    output logic      trk_hport_move_valid,
    output rwd_move_t trk_hport_move,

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
  localparam int unsigned MPORT_LANES = 2 * NUM_MPORTS;
  localparam int unsigned RETIRE_LANES = 2;
  localparam int unsigned LANES = MPORT_LANES + RETIRE_LANES;
  localparam int unsigned LOWER_W = $clog2(LANES + 2);
  localparam int unsigned FREES = NUM_MPORTS + RETIRE_LANES;

  typedef struct packed {
    logic                   coherent;
    logic [LINE_HASH_W-1:0] line_hash;
  } order_key_t;

  typedef struct packed {
    logic [HOST_W-1:0]     host;
    logic [TAG_W-1:0]      tag;
    op_e                   op;
    logic [MPORT_W-1:0]    mport;
    logic [SLOT_IDX_W-1:0] slot;
    logic [RWD_BUF_W-1:0]  rwd_buf;
    logic                  generation;
    order_key_t            key;
  } entry_info_t;

  typedef struct packed {
    logic [DPA_LINE_W-1:0] dpa_line;
    logic [MEM_LINE_W-1:0] mem_line;
  } payload_t;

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
  // The bound checker reads the raw state.
  logic        [ENTRIES-1:0][           2:0] entry_state;
  /* verilator lint_on UNUSEDSIGNAL */
  entry_info_t [ENTRIES-1:0]                 entry_info_q;
  logic        [ENTRIES-1:0][   ORDER_W-1:0] entry_count;
  logic        [ENTRIES-1:0]                 entry_woken;
  logic        [ENTRIES-1:0]                 entry_passed;
  logic        [ENTRIES-1:0]                 entry_retry;
  logic        [ENTRIES-1:0]                 entry_skip;
  logic        [ENTRIES-1:0]                 entry_move_pending;
  logic        [ENTRIES-1:0]                 entry_release_pending;
  status_e     [ENTRIES-1:0]                 entry_status;
  logic        [ENTRIES-1:0]                 entry_error_pending;
  logic        [ENTRIES-1:0]                 entry_valid;
  logic        [ENTRIES-1:0]                 entry_wait;
  logic        [ENTRIES-1:0]                 entry_lookup;
  logic        [ENTRIES-1:0]                 entry_held;
  logic        [ENTRIES-1:0]                 entry_drs;
  logic        [ENTRIES-1:0]                 entry_retire;
  logic        [ENTRIES-1:0]                 entry_ndr;
  logic        [ENTRIES-1:0]                 entry_lowerable;

  logic        [ENTRIES-1:0]                 entry_wrback;
  logic        [ENTRIES-1:0]                 entry_coherent_read;
  logic        [ENTRIES-1:0]                 entry_evict;
  logic        [ENTRIES-1:0]                 entry_filtered;
  logic        [ENTRIES-1:0]                 entry_write;
  logic        [ENTRIES-1:0]                 entry_candidate;
  logic        [ENTRIES-1:0]                 entry_wrback_candidate;
  logic        [ENTRIES-1:0]                 entry_read_candidate;
  logic        [ENTRIES-1:0]                 entry_ndr_ready;
  logic        [ENTRIES-1:0]                 entry_owned;
  logic        [ENTRIES-1:0]                 entry_cleared;
  logic        [ENTRIES-1:0]                 issue_set;
  logic        [ENTRIES-1:0][    HOST_W-1:0] entry_host;
  logic        [ENTRIES-1:0][     TAG_W-1:0] entry_tag;
  op_e         [ENTRIES-1:0]                 entry_op;
  logic        [ENTRIES-1:0][   MPORT_W-1:0] entry_mport;
  logic        [ENTRIES-1:0][SLOT_IDX_W-1:0] entry_slot;
  logic        [ENTRIES-1:0]                 entry_generation;
  order_key_t  [ENTRIES-1:0]                 entry_key;
  rwd_move_t   [ENTRIES-1:0]                 entry_move;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      entry_op[entry] = entry_info_q[entry].op;
      entry_host[entry] = entry_info_q[entry].host;
      entry_tag[entry] = entry_info_q[entry].tag;
      entry_mport[entry] = entry_info_q[entry].mport;
      entry_slot[entry] = entry_info_q[entry].slot;
      entry_generation[entry] = entry_info_q[entry].generation;
      entry_key[entry] = entry_info_q[entry].key;

      entry_wrback[entry] = (entry_op[entry] == OP_WRBACK) && entry_key[entry].coherent;
      entry_coherent_read[entry] = entry_key[entry].coherent && ((entry_op[entry] == OP_RDNC) ||
          (entry_op[entry] == OP_RDS) || (entry_op[entry] == OP_RDE));
      entry_evict[entry] = (entry_op[entry] == OP_EVICT);
      entry_filtered[entry] = entry_wrback[entry] || entry_coherent_read[entry] ||
          entry_evict[entry];
      entry_write[entry] = (entry_op[entry] == OP_WRNC) || (entry_op[entry] == OP_WRBACK);
      entry_owned[entry] = entry_valid[entry] && !entry_evict[entry];

      // Issue private requests at the head of their line, filtered ones once the filter passed them
      entry_candidate[entry] = entry_wait[entry] && (entry_count[entry] == '0) &&
          (!entry_filtered[entry] || (entry_passed[entry] && !entry_evict[entry]));
      entry_wrback_candidate[entry] = entry_wait[entry] && !entry_passed[entry] &&
          (entry_wrback[entry] || (entry_evict[entry] && (entry_count[entry] == '0)));
      entry_read_candidate[entry] = entry_wait[entry] && !entry_passed[entry] &&
          entry_coherent_read[entry] && (entry_count[entry] == '0) && !entry_retry[entry];

      // Answer once the slot release, data move and error record are out
      entry_ndr_ready[entry] = entry_ndr[entry] && !entry_error_pending[entry] &&
          !entry_move_pending[entry] && !entry_release_pending[entry];

      entry_move[entry].host = entry_host[entry];
      entry_move[entry].rwd_buf = entry_info_q[entry].rwd_buf;
      entry_move[entry].slot = entry_slot[entry];
      entry_move[entry].discard = (entry_status[entry] != STATUS_OK);
    end
  end

  // Decode completion lanes, reads first
  logic [MPORT_LANES-1:0] lane_valid;
  logic [MPORT_LANES-1:0][LOCAL_W-1:0] lane_entry;
  logic [MPORT_LANES-1:0] lane_error;

  always_comb begin
    for (int unsigned port = 0; port < NUM_MPORTS; port++) begin
      lane_valid[port] = mport_trk_rd_done_valid[port] &&
          (mport_trk_rd_done[port].entry[TRK_IDX_W-1] == PIPE[0]);
      lane_entry[port] = mport_trk_rd_done[port].entry[LOCAL_W-1:0];
      lane_error[port] = 1'b0;
      lane_valid[NUM_MPORTS+port] = mport_trk_wr_done_valid[port] &&
          (mport_trk_wr_done[port].entry[TRK_IDX_W-1] == PIPE[0]);
      lane_entry[NUM_MPORTS+port] = mport_trk_wr_done[port].entry[LOCAL_W-1:0];
      lane_error[NUM_MPORTS+port] = mport_trk_wr_done[port].error;
    end
  end

  logic [ENTRIES-1:0] read_done;
  logic [ENTRIES-1:0] write_done;
  logic [ENTRIES-1:0] write_error;

  always_comb begin
    read_done   = '0;
    write_done  = '0;
    write_error = '0;
    for (int unsigned lane = 0; lane < MPORT_LANES; lane++) begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (lane_valid[lane] && (lane_entry[lane] == LOCAL_W'(entry))) begin
          if (lane < NUM_MPORTS) begin
            read_done[entry] = 1'b1;
          end else begin
            write_done[entry]  = 1'b1;
            write_error[entry] = lane_error[lane];
          end
        end
      end
    end
  end

  // Decode filter events
  logic result_proceed;
  logic result_wait_bi;
  logic result_evict;
  logic result_retry;
  logic result_refuse;
  logic [ENTRIES-1:0] result_hit;
  logic [ENTRIES-1:0] wake_hit;
  logic [ENTRIES-1:0] bi_done_hit;
  logic [ENTRIES-1:0] evict_retire;
  logic evict_retire_any;

  assign result_proceed = (sf_trk_result.outcome == SF_PROCEED);
  assign result_wait_bi = (sf_trk_result.outcome == SF_WAIT_BI);
  assign result_evict   = (sf_trk_result.outcome == SF_EVICT);
  assign result_retry   = (sf_trk_result.outcome == SF_RETRY);
  assign result_refuse  = (sf_trk_result.outcome == SF_REFUSE);

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      result_hit[entry] = sf_trk_result_valid &&
          (sf_trk_result.entry[LOCAL_W-1:0] == LOCAL_W'(entry));
      wake_hit[entry] = sf_trk_result_valid && sf_trk_result.wake_valid &&
          (sf_trk_result.wake_entry[LOCAL_W-1:0] == LOCAL_W'(entry));
      bi_done_hit[entry] = sf_trk_bi_done_valid &&
          (sf_trk_bi_done_entry[LOCAL_W-1:0] == LOCAL_W'(entry));
    end
  end

  // Retire an eviction at its back-invalidate completion, even one that arrives with its outcome
  assign evict_retire = bi_done_hit & entry_evict &
      (entry_held | (entry_lookup & result_hit & {ENTRIES{result_wait_bi}}));
  assign evict_retire_any = (evict_retire != '0);

  // Retire coherent reads at their DRS take, and refused WrBacks
  logic [ENTRIES-1:0] take_hit;
  logic [RETIRE_LANES-1:0] retire_valid;
  logic [RETIRE_LANES-1:0][LOCAL_W-1:0] retire_index;
  logic [ENTRIES-1:0] retire_set;

  slv_trk_retire #(
      .ENTRIES  (ENTRIES),
      .NUM_HOSTS(NUM_HOSTS),
      .LANES    (RETIRE_LANES)
  ) u_retire (
      .clk               (clk),
      .rst_n             (rst_n),
      .entry_drs         (entry_drs),
      .entry_retire      (entry_retire),
      .entry_slot        (entry_slot),
      .hport_trk_drs_take(hport_trk_drs_take),
      .hport_trk_drs_slot(hport_trk_drs_slot),
      .take_hit          (take_hit),
      .retire_valid      (retire_valid),
      .retire_index      (retire_index),
      .retire_set        (retire_set)
  );

  // Wake each entry once: private reads at their data, writes at their response, coherent reads
  // at their DRS take, refused WrBacks at their outcome and evictions at their completion
  logic [ENTRIES-1:0] wake_now;

  assign wake_now = (read_done & ~entry_coherent_read) | write_done | retire_set | evict_retire;

  // Collect the wakes that lower blocker counts
  logic [LANES-1:0] lane_wake;
  logic [LANES-1:0][LOCAL_W-1:0] lane_wake_entry;

  always_comb begin
    for (int unsigned lane = 0; lane < MPORT_LANES; lane++) begin
      lane_wake_entry[lane] = lane_entry[lane];
      lane_wake[lane] = lane_valid[lane] &&
          !((lane < NUM_MPORTS) && entry_coherent_read[lane_entry[lane]]);
    end
    for (int unsigned lane = 0; lane < RETIRE_LANES; lane++) begin
      lane_wake_entry[MPORT_LANES+lane] = retire_index[lane];
      lane_wake[MPORT_LANES+lane] = retire_valid[lane];
    end
  end

  // Pick the lowest free entry
  logic alloc_fire;
  /* verilator lint_off UNUSEDSIGNAL */
  // The grant charge guarantees a free entry, and the bound checker asserts it.
  logic alloc_found;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LOCAL_W-1:0] alloc_index;
  logic [ENTRIES-1:0] alloc_onehot;
  logic [ENTRIES-1:0] alloc_set;

  slv_ffs #(
      .N(ENTRIES)
  ) u_free_ffs (
      .ffs_in    (~entry_valid),
      .ffs_valid (alloc_found),
      .ffs_idx   (alloc_index),
      .ffs_onehot(alloc_onehot)
  );

  assign alloc_fire = dec_trk_valid;
  assign alloc_set  = alloc_onehot & {ENTRIES{alloc_fire}};

  // Classify the request
  order_key_t request_key;
  logic request_ok;
  logic request_wrback;
  logic request_write;
  logic request_coherent_read;
  logic request_filtered;
  logic request_evict_hit;
  logic request_blocked;

  assign request_key.coherent = dec_trk_req.coherent;
  assign request_key.line_hash = dec_trk_req.line_hash;
  assign request_ok = (dec_trk_req.status == STATUS_OK);
  // Only a coherent WrBack skips the line order; on a private block it is an ordinary write
  assign request_wrback = (dec_trk_req.op == OP_WRBACK) && dec_trk_req.coherent;
  assign request_write = (dec_trk_req.op == OP_WRNC) || (dec_trk_req.op == OP_WRBACK);
  assign request_coherent_read = dec_trk_req.coherent && ((dec_trk_req.op == OP_RDNC) ||
      (dec_trk_req.op == OP_RDS) || (dec_trk_req.op == OP_RDE));
  assign request_filtered = request_ok && (request_coherent_read || request_wrback);

  // Offer the slot record
  assign trk_dbuf_alloc_valid = alloc_fire;
  assign trk_dbuf_alloc.slot = dbuf_trk_slot;
  assign trk_dbuf_alloc.host = dec_trk_req.host;
  assign trk_dbuf_alloc.tag = dec_trk_req.tag;
  assign trk_dbuf_alloc.read = request_ok && !request_write;

  // Build the bypass requests, to memory for private requests and to the filter otherwise
  logic fresh_valid;
  logic fresh_issue;
  mem_req_t fresh_req;
  logic lookup_fresh_valid;
  logic lookup_fresh_take;
  sf_lookup_t lookup_fresh;

  assign fresh_valid = alloc_fire && request_ok && !request_blocked && !request_filtered;
  assign fresh_req.write = request_write;
  assign fresh_req.entry = global_entry(alloc_index);
  assign fresh_req.slot = dbuf_trk_slot;
  assign fresh_req.mem_line = dec_trk_req.mem_line;

  assign lookup_fresh_valid = alloc_fire && request_filtered && !request_blocked;
  assign lookup_fresh.entry = global_entry(alloc_index);
  assign lookup_fresh.host = dec_trk_req.host;
  assign lookup_fresh.op = dec_trk_req.op;
  assign lookup_fresh.dpa_line = dec_trk_req.dpa_line;

  // Write the payload
  payload_t ram_wdata;
  payload_t ram_rdata;
  logic ram_ren;
  logic [LOCAL_W-1:0] ram_raddr;

  assign ram_wdata.dpa_line = dec_trk_req.dpa_line;
  assign ram_wdata.mem_line = dec_trk_req.mem_line;

  slv_ram_1r1w #(
      .WORDS(ENTRIES),
      .WIDTH($bits(payload_t))
  ) u_payload_ram (
      .clk      (clk),
      .ram_ren  (ram_ren),
      .ram_raddr(ram_raddr),
      .ram_rdata(ram_rdata),
      .ram_wen  (alloc_fire && request_ok),
      .ram_waddr(alloc_index),
      .ram_wdata(ram_wdata)
  );

  // Order requests of one line
  logic [ENTRIES-1:0] build_set;
  logic [ORDER_W-1:0] build_count;
  logic [ENTRIES-1:0] wrback_hold;
  logic [ENTRIES-1:0] evict_lower;
  logic [ENTRIES-1:0][LOWER_W-1:0] entry_lower_sum;

  slv_trk_order #(
      .ENTRIES(ENTRIES),
      .LANES  (LANES)
  ) u_order (
      .clk              (clk),
      .rst_n            (rst_n),
      .entry_valid      (entry_valid),
      .entry_woken      (entry_woken),
      .entry_wake_now   (wake_now),
      .entry_lowerable  (entry_lowerable),
      .entry_evict      (entry_evict),
      .entry_skip       (entry_skip),
      .entry_key        (entry_key),
      .alloc_fire       (alloc_fire),
      .alloc_index      (alloc_index),
      .request_ok       (request_ok),
      .request_wrback   (request_wrback),
      .request_key      (request_key),
      .request_evict_hit(request_evict_hit),
      .request_blocked  (request_blocked),
      .build_set        (build_set),
      .build_count      (build_count),
      .wrback_hold      (wrback_hold),
      .lane_wake        (lane_wake),
      .lane_wake_entry  (lane_wake_entry),
      .evict_wake       (evict_retire_any),
      .evict_wake_entry (sf_trk_bi_done_entry[LOCAL_W-1:0]),
      .evict_lower      (evict_lower),
      .entry_lower_sum  (entry_lower_sum)
  );

  // Allocate eviction entries and count what they wait for
  logic evict_alloc_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // The reserve held back at the grant stage guarantees a free entry and a free record, and the
  // bound checker asserts both and reads the index.
  logic evict_alloc_found;
  logic record_found;
  logic [LOCAL_W-1:0] evict_alloc_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ENTRIES-1:0] evict_alloc_set;
  order_key_t evict_alloc_key;
  logic [HOST_W-1:0] evict_alloc_host;
  logic evict_alloc_blocked;
  logic [ENTRIES-1:0] evict_skip_set;
  logic [ENTRIES-1:0] evict_build_set;
  logic [ORDER_W-1:0] evict_build_count;
  logic [ENTRIES-1:0] evict_raise;
  logic [EVICT_RESERVE-1:0] record_valid;
  logic [EVICT_RESERVE-1:0][LOCAL_W-1:0] record_entry;
  logic [EVICT_RESERVE-1:0][DPA_LINE_W-1:0] record_line;
  logic evict_idle;

  // Count an entry that skips the filter as passed once it issues. While it waits, an eviction
  // holds it like an entry that has not looked up, to avoid a circular wait.
  assign entry_cleared = entry_passed | (~entry_filtered & (~entry_wait | issue_set));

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
      .entry_wake_now     (wake_now),
      .entry_passed       (entry_cleared),
      .entry_wrback       (entry_wrback),
      .entry_evict        (entry_evict),
      .entry_lowerable    (entry_lowerable),
      .entry_key          (entry_key),
      .entry_host         (entry_host),
      .alloc_fire         (alloc_fire),
      .request_ok         (request_ok),
      .request_wrback     (request_wrback),
      .request_key        (request_key),
      .request_evict_hit  (request_evict_hit),
      .evict_alloc_valid  (evict_alloc_valid),
      .evict_alloc_found  (evict_alloc_found),
      .evict_alloc_index  (evict_alloc_index),
      .evict_alloc_set    (evict_alloc_set),
      .evict_alloc_key    (evict_alloc_key),
      .evict_alloc_host   (evict_alloc_host),
      .evict_alloc_blocked(evict_alloc_blocked),
      .evict_skip_set     (evict_skip_set),
      .evict_build_set    (evict_build_set),
      .evict_build_count  (evict_build_count),
      .evict_raise        (evict_raise),
      .evict_retire       (evict_retire),
      .record_valid       (record_valid),
      .record_entry       (record_entry),
      .record_line        (record_line),
      .record_found       (record_found),
      .evict_idle         (evict_idle),
      .trk_sf_evict_valid (trk_sf_evict_valid),
      .trk_sf_evict_entry (trk_sf_evict_entry)
  );

  // Share the payload read port in turn between error records, issue and lookups
  localparam int unsigned RAM_ERROR = 0;
  localparam int unsigned RAM_ISSUE = 1;
  localparam int unsigned RAM_LOOKUP = 2;

  logic [2:0] ram_want;
  logic [2:0] ram_grant;
  /* verilator lint_off UNUSEDSIGNAL */
  // The grant vector selects the user instead.
  logic [1:0] ram_grant_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LOCAL_W-1:0] error_ram_raddr;
  logic [LOCAL_W-1:0] issue_ram_raddr;
  logic [LOCAL_W-1:0] lookup_ram_raddr;

  slv_rr_arb #(
      .N(3)
  ) u_ram_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .arb_req        (ram_want),
      .arb_advance    (1'b1),
      .arb_grant      (ram_grant),
      .arb_grant_idx  (ram_grant_index),
      .arb_grant_valid(ram_ren)
  );

  always_comb begin
    if (ram_grant[RAM_ERROR]) begin
      ram_raddr = error_ram_raddr;
    end else if (ram_grant[RAM_ISSUE]) begin
      ram_raddr = issue_ram_raddr;
    end else begin
      ram_raddr = lookup_ram_raddr;
    end
  end

  // Issue and response stages
  logic [  ENTRIES-1:0] take_free;
  logic [NUM_HOSTS-1:0] take_valid;
  logic [  ENTRIES-1:0] error_clear;

  slv_trk_issue #(
      .PIPE      (PIPE),
      .ENTRIES   (ENTRIES),
      .NUM_MPORTS(NUM_MPORTS)
  ) u_issue (
      .clk            (clk),
      .rst_n          (rst_n),
      .entry_candidate(entry_candidate),
      .entry_hold     (wrback_hold | evict_raise),
      .entry_write    (entry_write),
      .entry_mport    (entry_mport),
      .entry_slot     (entry_slot),
      .issue_ram_want (ram_want[RAM_ISSUE]),
      .issue_ram_grant(ram_grant[RAM_ISSUE]),
      .issue_ram_raddr(issue_ram_raddr),
      .ram_mem_line   (ram_rdata.mem_line),
      .fresh_valid    (fresh_valid),
      .fresh_mport    (dec_trk_req.mport),
      .fresh_req      (fresh_req),
      .fresh_issue    (fresh_issue),
      .issue_set      (issue_set),
      .trk_mport_valid(trk_mport_valid),
      .trk_mport_req  (trk_mport_req),
      .mport_trk_ready(mport_trk_ready)
  );

  slv_trk_resp #(
      .ENTRIES  (ENTRIES),
      .NUM_HOSTS(NUM_HOSTS)
  ) u_resp (
      .clk                (clk),
      .rst_n              (rst_n),
      .entry_ndr_ready    (entry_ndr_ready),
      .entry_error_pending(entry_error_pending),
      .entry_host         (entry_host),
      .entry_tag          (entry_tag),
      .entry_status       (entry_status),
      .entry_mport        (entry_mport),
      .error_ram_want     (ram_want[RAM_ERROR]),
      .error_ram_grant    (ram_grant[RAM_ERROR]),
      .error_ram_raddr    (error_ram_raddr),
      .ram_mem_line       (ram_rdata.mem_line),
      .error_clear        (error_clear),
      .take_free          (take_free),
      .take_valid         (take_valid),
      .trk_hport_ndr_valid(trk_hport_ndr_valid),
      .trk_hport_ndr      (trk_hport_ndr),
      .hport_trk_ndr_take (hport_trk_ndr_take),
      .trk_ras_error_valid(trk_ras_error_valid),
      .trk_ras_error      (trk_ras_error)
  );

  // Look up coherent entries at the filter
  logic [ENTRIES-1:0] lookup_set;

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
      .entry_op              (entry_op),
      .lookup_set            (lookup_set),
      .record_valid          (record_valid),
      .record_entry          (record_entry),
      .record_line           (record_line),
      .lookup_ram_want       (ram_want[RAM_LOOKUP]),
      .lookup_ram_grant      (ram_grant[RAM_LOOKUP]),
      .lookup_ram_raddr      (lookup_ram_raddr),
      .ram_dpa_line          (ram_rdata.dpa_line),
      .fresh_valid           (lookup_fresh_valid),
      .fresh_wrback          (request_wrback),
      .fresh_lookup          (lookup_fresh),
      .fresh_take            (lookup_fresh_take),
      .trk_sf_lookup_valid   (trk_sf_lookup_valid),
      .trk_sf_lookup         (trk_sf_lookup),
      .sf_trk_read_ready     (sf_trk_read_ready),
      .sf_trk_wrback_ready   (sf_trk_wrback_ready)
  );

  // Send write data moves and slot releases
  logic alloc_move_valid;
  rwd_move_t alloc_move;
  logic alloc_move_taken;
  logic alloc_release_valid;
  logic alloc_release_taken;
  logic [ENTRIES-1:0] move_clear;
  logic [ENTRIES-1:0] release_clear;

  // A coherent WrBack moves its data only once the filter has accepted or refused it
  assign alloc_move_valid = alloc_fire && dec_trk_req.rwd && !request_filtered;
  assign alloc_move.host = dec_trk_req.host;
  assign alloc_move.rwd_buf = dec_trk_req.rwd_buf;
  assign alloc_move.slot = dbuf_trk_slot;
  assign alloc_move.discard = !request_ok;
  assign alloc_release_valid = alloc_fire && !request_ok;

  slv_trk_move #(
      .ENTRIES(ENTRIES)
  ) u_move (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .entry_move_pending    (entry_move_pending),
      .entry_move            (entry_move),
      .entry_release_pending (entry_release_pending),
      .entry_slot            (entry_slot),
      .alloc_move_valid      (alloc_move_valid),
      .alloc_move            (alloc_move),
      .alloc_move_taken      (alloc_move_taken),
      .alloc_release_valid   (alloc_release_valid),
      .alloc_release_slot    (dbuf_trk_slot),
      .alloc_release_taken   (alloc_release_taken),
      .move_clear            (move_clear),
      .release_clear         (release_clear),
      .trk_hport_move_valid  (trk_hport_move_valid),
      .trk_hport_move        (trk_hport_move),
      .trk_dbuf_release_valid(trk_dbuf_release_valid),
      .trk_dbuf_release_slot (trk_dbuf_release_slot)
  );

  // Update each entry
  entry_info_t alloc_info;
  entry_info_t evict_info;
  logic retry_release;

  always_comb begin
    alloc_info.host = dec_trk_req.host;
    alloc_info.tag = dec_trk_req.tag;
    alloc_info.op = dec_trk_req.op;
    alloc_info.mport = dec_trk_req.mport;
    alloc_info.slot = dbuf_trk_slot;
    alloc_info.rwd_buf = dec_trk_req.rwd_buf;
    alloc_info.generation = dec_trk_req.generation;
    alloc_info.key = request_key;
    evict_info.host = evict_alloc_host;
    evict_info.tag = '0;
    evict_info.op = OP_EVICT;
    evict_info.mport = '0;
    evict_info.slot = '0;
    evict_info.rwd_buf = '0;
    evict_info.generation = 1'b0;
    evict_info.key = evict_alloc_key;
  end

  // Look up again after an eviction retires, or at once when none is live, because the one
  // behind the outcome may have retired before the outcome arrived
  assign retry_release = evict_retire_any || evict_idle;

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    always_ff @(posedge clk) begin
      if (alloc_set[entry]) begin
        entry_info_q[entry] <= alloc_info;
      end else if (evict_alloc_set[entry]) begin
        entry_info_q[entry] <= evict_info;
      end
    end

    slv_trk_entry #(
        .ORDER_W(ORDER_W),
        .LOWER_W(LOWER_W)
    ) u_entry (
        .clk                  (clk),
        .rst_n                (rst_n),
        .alloc_set            (alloc_set[entry]),
        .alloc_refused        (!request_ok),
        .alloc_issue          (fresh_issue),
        .alloc_lookup         (lookup_fresh_take),
        .alloc_status         (dec_trk_req.status),
        .alloc_blocked        (request_blocked),
        .alloc_move           (alloc_move_valid && !alloc_move_taken),
        .alloc_release        (alloc_release_valid && !alloc_release_taken),
        .evict_alloc_set      (evict_alloc_set[entry]),
        .evict_alloc_blocked  (evict_alloc_blocked),
        .entry_coherent_read  (entry_coherent_read[entry]),
        .entry_wrback         (entry_wrback[entry]),
        .entry_evict          (entry_evict[entry]),
        .entry_write          (entry_write[entry]),
        .build_set            (build_set[entry]),
        .build_count          (build_count),
        .evict_build_set      (evict_build_set[entry]),
        .evict_build_count    (evict_build_count),
        .wrback_hold          (wrback_hold[entry]),
        .evict_raise          (evict_raise[entry]),
        .lower_sum            (entry_lower_sum[entry]),
        .evict_lower          (evict_lower[entry]),
        .skip_set             (evict_skip_set[entry]),
        .issue_set            (issue_set[entry]),
        .lookup_set           (lookup_set[entry]),
        .result_hit           (result_hit[entry]),
        .result_proceed       (result_proceed),
        .result_wait_bi       (result_wait_bi),
        .result_evict         (result_evict),
        .result_retry         (result_retry),
        .result_refuse        (result_refuse),
        .wake_hit             (wake_hit[entry]),
        .bi_done_hit          (bi_done_hit[entry]),
        .evict_retire         (evict_retire[entry]),
        .retry_release        (retry_release),
        .read_done            (read_done[entry]),
        .write_done           (write_done[entry]),
        .write_error          (write_error[entry]),
        .take_hit             (take_hit[entry]),
        .retire_set           (retire_set[entry]),
        .take_free            (take_free[entry]),
        .wake_now             (wake_now[entry]),
        .error_clear          (error_clear[entry]),
        .move_clear           (move_clear[entry]),
        .release_clear        (release_clear[entry]),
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
        .entry_woken          (entry_woken[entry]),
        .entry_passed         (entry_passed[entry]),
        .entry_retry          (entry_retry[entry]),
        .entry_skip           (entry_skip[entry]),
        .entry_move_pending   (entry_move_pending[entry]),
        .entry_release_pending(entry_release_pending[entry]),
        .entry_status         (entry_status[entry]),
        .entry_error_pending  (entry_error_pending[entry])
    );
  end

  // Report frees, occupancy and busy flags
  logic [FREES-1:0] free_valid;
  logic [FREES-1:0][HOST_W-1:0] free_host;

  always_comb begin
    for (int unsigned port = 0; port < NUM_MPORTS; port++) begin
      free_valid[port] = lane_valid[port] && !entry_coherent_read[lane_entry[port]];
      free_host[port]  = entry_host[lane_entry[port]];
    end
    for (int unsigned lane = 0; lane < RETIRE_LANES; lane++) begin
      free_valid[NUM_MPORTS+lane] = retire_valid[lane] && !entry_write[retire_index[lane]];
      free_host[NUM_MPORTS+lane]  = entry_host[retire_index[lane]];
    end
  end

  slv_trk_account #(
      .ENTRIES  (ENTRIES),
      .NUM_HOSTS(NUM_HOSTS),
      .FREES    (FREES)
  ) u_account (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .entry_owned             (entry_owned),
      .entry_host              (entry_host),
      .entry_generation        (entry_generation),
      .alloc_fire              (alloc_fire),
      .alloc_host              (dec_trk_req.host),
      .alloc_generation        (dec_trk_req.generation),
      .evict_alloc_valid       (evict_alloc_valid),
      .ndr_free                (take_valid),
      .free_valid              (free_valid),
      .free_host               (free_host),
      .evict_free              (evict_retire_any),
      .trk_qos_entry_free_count(trk_qos_entry_free_count),
      .trk_qos_occupancy       (trk_qos_occupancy),
      .trk_dcm_gen_busy        (trk_dcm_gen_busy),
      .trk_hport_busy          (trk_hport_busy)
  );

  function automatic logic [TRK_IDX_W-1:0] global_entry(input logic [LOCAL_W-1:0] local_index);
    logic [TRK_IDX_W-1:0] index;
    index = '0;
    index[LOCAL_W-1:0] = local_index;
    index[TRK_IDX_W-1] = PIPE[0];
    return index;
  endfunction

endmodule
