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
    // The DPA line and block index serve the snoop filter, which takes coherent requests later.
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
    output error_record_t trk_ras_error
);

  localparam int unsigned LOCAL_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;
  localparam int unsigned ORDER_W = LOCAL_W;
  localparam int unsigned MATCH_SUM_W = $clog2(ENTRIES + 1);
  localparam int unsigned LANES = 2 * NUM_MPORTS;
  localparam int unsigned LANE_SUM_W = $clog2(LANES + 1);
  localparam int unsigned FREE_SUM_W = $clog2(LANES + NUM_HOSTS + 1);
  localparam int unsigned PAYLOAD_W = 64;

  typedef enum logic [1:0] {
    ENTRY_FREE   = 2'd0,
    ENTRY_WAIT   = 2'd1,
    ENTRY_ISSUED = 2'd2,
    ENTRY_NDR    = 2'd3
  } entry_state_e;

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
    logic                  generation;
    order_key_t            key;
  } entry_info_t;

  typedef struct packed {
    logic [PAYLOAD_W-MEM_LINE_W-1:0] spare;
    logic [MEM_LINE_W-1:0]           mem_line;
  } payload_t;

  // Check the build
  if ((ENTRIES < 2) || (ENTRIES > (1 << (TRK_IDX_W - 1))) || ((ENTRIES & (ENTRIES - 1)) != 0))
  begin : g_bad_entries
    $error("slv_trk: ENTRIES must be a power of two from 2 to %0d", 1 << (TRK_IDX_W - 1));
  end
  if (ENTRIES <= RWD_RESERVE + EVICT_RESERVE) begin : g_bad_reserve
    $error("slv_trk: the reserves fill the tracker half");
  end
  if ((NUM_HOSTS > MAX_HOSTS) || (NUM_MPORTS > MAX_MPORTS)) begin : g_bad_ports
    $error("slv_trk: more host or memory ports than the package allows");
  end

  // Entry table
  entry_state_e [ENTRIES-1:0]                 entry_state_q;
  entry_info_t  [ENTRIES-1:0]                 entry_info_q;
  logic         [ENTRIES-1:0][   ORDER_W-1:0] entry_count_q;
  logic         [ENTRIES-1:0]                 entry_woken_q;
  status_e      [ENTRIES-1:0]                 entry_status_q;
  logic         [ENTRIES-1:0]                 entry_error_pending_q;

  logic         [ENTRIES-1:0]                 entry_valid;
  logic         [ENTRIES-1:0]                 entry_wait;
  logic         [ENTRIES-1:0]                 entry_wrback;
  logic         [ENTRIES-1:0]                 entry_write;
  logic         [ENTRIES-1:0]                 entry_candidate;
  logic         [ENTRIES-1:0]                 entry_ndr_ready;
  logic         [ENTRIES-1:0][    HOST_W-1:0] entry_host;
  logic         [ENTRIES-1:0][     TAG_W-1:0] entry_tag;
  logic         [ENTRIES-1:0][   MPORT_W-1:0] entry_mport;
  logic         [ENTRIES-1:0][SLOT_IDX_W-1:0] entry_slot;
  order_key_t   [ENTRIES-1:0]                 entry_key;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      entry_valid[entry] = (entry_state_q[entry] != ENTRY_FREE);
      entry_wait[entry] = (entry_state_q[entry] == ENTRY_WAIT);
      entry_wrback[entry] = (entry_info_q[entry].op == OP_WRBACK) && entry_info_q[entry].key.coherent;
      entry_write[entry] = (entry_info_q[entry].op == OP_WRNC) ||
          (entry_info_q[entry].op == OP_WRBACK);
      entry_candidate[entry] = entry_wait[entry] && (entry_count_q[entry] == '0);
      entry_ndr_ready[entry] = (entry_state_q[entry] == ENTRY_NDR) && !entry_error_pending_q[entry];
      entry_host[entry] = entry_info_q[entry].host;
      entry_tag[entry] = entry_info_q[entry].tag;
      entry_mport[entry] = entry_info_q[entry].mport;
      entry_slot[entry] = entry_info_q[entry].slot;
      entry_key[entry] = entry_info_q[entry].key;
    end
  end

  // Decode completion lanes, reads first
  logic [LANES-1:0] lane_valid;
  logic [LANES-1:0][LOCAL_W-1:0] lane_entry;
  logic [LANES-1:0] lane_error;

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

  logic [ENTRIES-1:0] wake_now;
  logic [ENTRIES-1:0] read_done;
  logic [ENTRIES-1:0] write_done;
  logic [ENTRIES-1:0] write_error;

  always_comb begin
    read_done   = '0;
    write_done  = '0;
    write_error = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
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
    wake_now = read_done | write_done;
  end

  // Lower the counts one cycle after a completion to keep the key mux and the compare in
  // separate stages. Allocation already leaves the completing entry out through wake_now.
  logic [LANES-1:0] broadcast_valid_q;
  order_key_t [LANES-1:0] broadcast_key_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      broadcast_valid_q <= '0;
    end else begin
      broadcast_valid_q <= lane_valid;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_broadcast
    always_ff @(posedge clk) begin
      if (lane_valid[lane]) begin
        broadcast_key_q[lane] <= entry_key[lane_entry[lane]];
      end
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
  logic request_blocked;
  logic [ENTRIES-1:0] alloc_match;

  assign request_key.coherent = dec_trk_req.coherent;
  assign request_key.line_hash = dec_trk_req.line_hash;
  assign request_ok = (dec_trk_req.status == STATUS_OK);
  // Only a coherent WrBack skips the line order; on a private block it is an ordinary write
  assign request_wrback = (dec_trk_req.op == OP_WRBACK) && dec_trk_req.coherent;
  assign request_write = (dec_trk_req.op == OP_WRNC) || (dec_trk_req.op == OP_WRBACK);

  // Match older live entries of the same line hash and class
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      alloc_match[entry] = entry_valid[entry] && !entry_woken_q[entry] && !wake_now[entry] &&
          (entry_key[entry] == request_key);
    end
  end

  assign request_blocked = request_ok && !request_wrback && (|alloc_match);

  // Offer the slot record
  assign trk_dbuf_alloc_valid = alloc_fire;
  assign trk_dbuf_alloc.slot = dbuf_trk_slot;
  assign trk_dbuf_alloc.host = dec_trk_req.host;
  assign trk_dbuf_alloc.tag = dec_trk_req.tag;
  assign trk_dbuf_alloc.read = request_ok && !request_write;

  // Build the bypass request
  logic fresh_valid;
  logic fresh_issue;
  mem_req_t fresh_req;

  assign fresh_valid = alloc_fire && request_ok && !request_blocked;
  assign fresh_req.write = request_write;
  assign fresh_req.entry = global_entry(alloc_index);
  assign fresh_req.slot = dbuf_trk_slot;
  assign fresh_req.mem_line = dec_trk_req.mem_line;

  // Write the payload
  payload_t ram_wdata;
  /* verilator lint_off UNUSEDSIGNAL */
  // The spare payload bits fill the regfile macro width.
  payload_t ram_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ram_ren;
  logic [LOCAL_W-1:0] ram_raddr;

  assign ram_wdata.spare = '0;
  assign ram_wdata.mem_line = dec_trk_req.mem_line;

  slv_ram_1r1w #(
      .WORDS(ENTRIES),
      .WIDTH(PAYLOAD_W)
  ) u_payload_ram (
      .clk      (clk),
      .ram_ren  (ram_ren),
      .ram_raddr(ram_raddr),
      .ram_rdata(ram_rdata),
      .ram_wen  (alloc_fire && request_ok),
      .ram_waddr(alloc_index),
      .ram_wdata(ram_wdata)
  );

  // Build stage registers
  logic alloc_valid_q;
  logic alloc_blocked_q;
  logic alloc_wrback_q;
  logic [LOCAL_W-1:0] alloc_index_q;
  logic [ENTRIES-1:0] alloc_match_q;
  logic release_valid_q;
  logic [SLOT_IDX_W-1:0] release_slot_q;
  logic move_valid_q;
  rwd_move_t move_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_valid_q   <= 1'b0;
      release_valid_q <= 1'b0;
      move_valid_q    <= 1'b0;
    end else begin
      alloc_valid_q   <= alloc_fire && request_ok;
      release_valid_q <= alloc_fire && !request_ok;
      move_valid_q    <= alloc_fire && dec_trk_req.rwd;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_fire) begin
      alloc_blocked_q <= request_blocked;
      alloc_wrback_q <= request_wrback;
      alloc_index_q <= alloc_index;
      alloc_match_q <= alloc_match;
      release_slot_q <= dbuf_trk_slot;
      move_q.host <= dec_trk_req.host;
      move_q.rwd_buf <= dec_trk_req.rwd_buf;
      move_q.slot <= dbuf_trk_slot;
      move_q.discard <= !request_ok;
    end
  end

  // Release a refused request's slot the cycle after its allocation, so that the data buffer
  // never sees an allocation and a release of one slot together
  assign trk_dbuf_release_valid = release_valid_q;
  assign trk_dbuf_release_slot = release_slot_q;
  assign trk_hport_move_valid = move_valid_q;
  assign trk_hport_move = move_q;

  // Count the blockers of the previous allocation
  logic [MATCH_SUM_W-1:0] build_sum;
  logic [ORDER_W-1:0] build_count;
  logic [ENTRIES-1:0] build_set;
  logic [ENTRIES-1:0] wrback_hold;

  always_comb begin
    build_sum = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      build_sum = build_sum + MATCH_SUM_W'(alloc_match_q[entry]);
    end
  end

  // The sum of older entries never reaches ENTRIES, so the top bit is always clear.
  assign build_count = alloc_blocked_q ? ORDER_W'(build_sum) : '0;

  // Write every new entry's count, blocked or not, because the broadcasts registered in its
  // allocate cycle are already left out of its match and must not lower it again.
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      build_set[entry] = alloc_valid_q && (alloc_index_q == LOCAL_W'(entry));
    end
  end

  // Make unissued entries of a WrBack's line wait for it
  assign wrback_hold = alloc_match_q & entry_wait & ~entry_wrback &
      {ENTRIES{alloc_valid_q && alloc_wrback_q}};

  // Count matching broadcasts per entry
  logic [ENTRIES-1:0][LANE_SUM_W-1:0] entry_wake_sum;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      entry_wake_sum[entry] = '0;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        entry_wake_sum[entry] = entry_wake_sum[entry] + LANE_SUM_W'(broadcast_valid_q[lane] &&
            (broadcast_key_q[lane] == entry_key[entry]));
      end
    end
  end

  // Issue and response stages
  logic [ENTRIES-1:0] issue_set;
  logic [ENTRIES-1:0] take_free;
  logic [NUM_HOSTS-1:0] take_valid;
  logic [ENTRIES-1:0] error_clear;
  logic error_ram_ren;
  logic [LOCAL_W-1:0] error_ram_raddr;
  logic issue_ram_ren;
  logic [LOCAL_W-1:0] issue_ram_raddr;

  slv_trk_issue #(
      .PIPE      (PIPE),
      .ENTRIES   (ENTRIES),
      .NUM_MPORTS(NUM_MPORTS)
  ) u_issue (
      .clk            (clk),
      .rst_n          (rst_n),
      .entry_candidate(entry_candidate),
      .entry_hold     (wrback_hold),
      .entry_write    (entry_write),
      .entry_mport    (entry_mport),
      .entry_slot     (entry_slot),
      .ram_busy       (error_ram_ren),
      .issue_ram_ren  (issue_ram_ren),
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
      .entry_error_pending(entry_error_pending_q),
      .entry_host         (entry_host),
      .entry_tag          (entry_tag),
      .entry_status       (entry_status_q),
      .entry_mport        (entry_mport),
      .error_ram_ren      (error_ram_ren),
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

  // Share the payload read port, error records first
  assign ram_ren   = error_ram_ren || issue_ram_ren;
  assign ram_raddr = error_ram_ren ? error_ram_raddr : issue_ram_raddr;

  // Update each entry
  entry_state_e alloc_state;
  entry_info_t  alloc_info;

  always_comb begin
    if (!request_ok) begin
      alloc_state = ENTRY_NDR;
    end else if (fresh_issue) begin
      alloc_state = ENTRY_ISSUED;
    end else begin
      alloc_state = ENTRY_WAIT;
    end
    alloc_info.host = dec_trk_req.host;
    alloc_info.tag = dec_trk_req.tag;
    alloc_info.op = dec_trk_req.op;
    alloc_info.mport = dec_trk_req.mport;
    alloc_info.slot = dbuf_trk_slot;
    alloc_info.generation = dec_trk_req.generation;
    alloc_info.key = request_key;
  end

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    entry_state_e state_next;
    logic state_enable;
    logic [ORDER_W-1:0] count_next;
    logic count_enable;
    logic count_lowered;
    logic woken_enable;
    logic status_enable;
    logic error_enable;

    // Advance the state
    always_comb begin
      state_next = entry_state_q[entry];
      if (alloc_set[entry]) begin
        state_next = alloc_state;
      end else if (issue_set[entry]) begin
        state_next = ENTRY_ISSUED;
      end else if (read_done[entry] || take_free[entry]) begin
        state_next = ENTRY_FREE;
      end else if (write_done[entry]) begin
        state_next = ENTRY_NDR;
      end
    end

    assign state_enable = alloc_set[entry] || issue_set[entry] || read_done[entry] ||
        write_done[entry] || take_free[entry];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_state_q[entry] <= ENTRY_FREE;
      end else if (state_enable) begin
        entry_state_q[entry] <= state_next;
      end
    end

    always_ff @(posedge clk) begin
      if (alloc_set[entry]) begin
        entry_info_q[entry] <= alloc_info;
      end
    end

    // Track the blocker count
    assign count_lowered = entry_wait[entry] && !entry_wrback[entry];

    always_comb begin
      if (alloc_set[entry]) begin
        count_next = ORDER_W'(request_blocked);
      end else if (build_set[entry]) begin
        count_next = build_count;
      end else begin
        count_next = entry_count_q[entry] + ORDER_W'(wrback_hold[entry]) -
            (count_lowered ? ORDER_W'(entry_wake_sum[entry]) : ORDER_W'(0));
      end
    end

    assign count_enable = alloc_set[entry] || build_set[entry] || wrback_hold[entry] ||
        (count_lowered && (entry_wake_sum[entry] != '0));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_count_q[entry] <= '0;
      end else if (count_enable) begin
        entry_count_q[entry] <= count_next;
      end
    end

    // Set woken on the broadcast; a refused request is woken at allocation
    assign woken_enable = alloc_set[entry] || wake_now[entry];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_woken_q[entry] <= 1'b0;
      end else if (woken_enable) begin
        entry_woken_q[entry] <= alloc_set[entry] ? !request_ok : 1'b1;
      end
    end

    // Record the response status
    assign status_enable = alloc_set[entry] || write_done[entry];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_status_q[entry] <= STATUS_OK;
      end else if (status_enable) begin
        if (alloc_set[entry]) begin
          entry_status_q[entry] <= dec_trk_req.status;
        end else begin
          entry_status_q[entry] <= write_error[entry] ? STATUS_WRITE_ERR : STATUS_OK;
        end
      end
    end

    assign error_enable = alloc_set[entry] || write_done[entry] || error_clear[entry];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_error_pending_q[entry] <= 1'b0;
      end else if (error_enable) begin
        entry_error_pending_q[entry] <= write_done[entry] && write_error[entry];
      end
    end
  end

  // Count frees per host
  logic [NUM_HOSTS-1:0][3:0] free_count;
  logic [FREE_SUM_W-1:0] free_total;
  logic [LANES-1:0][HOST_W-1:0] lane_host;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_host[lane] = entry_host[lane_entry[lane]];
    end
    free_total = '0;
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      free_count[host] = 4'(take_valid[host]);
      free_total = free_total + FREE_SUM_W'(take_valid[host]);
    end
    for (int unsigned port = 0; port < NUM_MPORTS; port++) begin
      free_total = free_total + FREE_SUM_W'(lane_valid[port]);
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        if (lane_valid[port] && (lane_host[port] == HOST_W'(host))) begin
          free_count[host] = free_count[host] + 4'd1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_qos_entry_free_count <= '0;
    end else begin
      trk_qos_entry_free_count <= free_count;
    end
  end

  // Track occupancy
  logic [COUNT_W-1:0] occupancy_q;
  logic occupancy_enable;

  assign occupancy_enable = alloc_fire || (free_total != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy_q <= '0;
    end else if (occupancy_enable) begin
      occupancy_q <= occupancy_q + COUNT_W'(alloc_fire) - COUNT_W'(free_total);
    end
  end

  assign trk_qos_occupancy = occupancy_q;

  // Report busy hosts and generations, counting the entry being allocated
  logic [NUM_HOSTS-1:0] host_busy;
  logic [NUM_HOSTS-1:0] host_busy_q;
  logic [1:0] generation_busy;
  logic [1:0] generation_busy_q;

  always_comb begin
    host_busy = '0;
    generation_busy = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        if (entry_valid[entry] && (entry_info_q[entry].host == HOST_W'(host))) begin
          host_busy[host] = 1'b1;
        end
      end
      if (entry_valid[entry]) begin
        generation_busy[entry_info_q[entry].generation] = 1'b1;
      end
    end
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      if (alloc_fire && (dec_trk_req.host == HOST_W'(host))) begin
        host_busy[host] = 1'b1;
      end
    end
    if (alloc_fire) begin
      generation_busy[dec_trk_req.generation] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_busy_q <= '0;
      generation_busy_q <= '0;
    end else begin
      host_busy_q <= host_busy;
      generation_busy_q <= generation_busy;
    end
  end

  assign trk_hport_busy   = host_busy_q;
  assign trk_dcm_gen_busy = generation_busy_q;

  function automatic logic [TRK_IDX_W-1:0] global_entry(input logic [LOCAL_W-1:0] local_index);
    logic [TRK_IDX_W-1:0] index;
    index = '0;
    index[LOCAL_W-1:0] = local_index;
    index[TRK_IDX_W-1] = PIPE[0];
    return index;
  endfunction

endmodule
