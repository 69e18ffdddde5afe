// Snoop filter proof harness

module slv_sf_formal
  import slv_pkg::*;
#(
    parameter  int unsigned NUM_HOSTS     = 3,
    parameter  int unsigned SETS          = 4,
    parameter  int unsigned WAYS          = 2,
    parameter  int unsigned BIT_ENTRIES   = 2,
    parameter  int unsigned EVICT_RESERVE = 1,
    parameter  int unsigned TRK_ENTRIES   = 4,
    parameter  int unsigned BLOCK_SHIFT   = 16,
    parameter  int unsigned NUM_LINES     = WAYS + 1,
    localparam int unsigned LOCAL_W       = $clog2(TRK_ENTRIES),
    localparam int unsigned LINE_W        = (NUM_LINES > 1) ? $clog2(NUM_LINES) : 1,
    localparam int unsigned TABLE_W       = (BIT_ENTRIES > 1) ? $clog2(BIT_ENTRIES) : 1,
    localparam int unsigned OFFSET_W      = BLOCK_SHIFT - LINE_SHIFT
) (
    input logic clk,

    // Host requests
    input logic              alloc_valid,
    input logic [HOST_W-1:0] alloc_host,
    input logic [LINE_W-1:0] alloc_line,
    input op_e               alloc_op,

    // Tracker choices
    input logic                   evict_alloc_early,
    input logic                   lookup_valid_in,
    input logic [    LOCAL_W-1:0] lookup_entry,
    input logic [TRK_ENTRIES-1:0] retire,

    // Host ports
    input logic [NUM_HOSTS-1:0]              bisnp_take,
    input logic [NUM_HOSTS-1:0]              birsp_valid,
    input logic [NUM_HOSTS-1:0][TABLE_W-1:0] birsp_index
);

  localparam int unsigned PIPE = 0;
  localparam int unsigned SET_W = (SETS > 1) ? $clog2(SETS) : 1;
  localparam int unsigned ENTRY_LIMIT = TRK_ENTRIES - EVICT_RESERVE;
  localparam int unsigned COUNT_W_LOCAL = LOCAL_W + 1;

  // Decoder ranges: the tracked lines sit in DPA blocks DPA_BASE and DPA_BASE + 1
  localparam int unsigned DPA_BASE = 6;
  localparam int unsigned DECOY_DPA_BASE = 20;
  localparam int unsigned HPA_BASE = 8;
  localparam int unsigned HPA_STRIDE = 4;
  localparam int unsigned DECOY_HPA_BASE = 40;

  typedef enum logic [1:0] {
    KIND_READ   = 2'd0,
    KIND_WRBACK = 2'd1,
    KIND_EVICT  = 2'd2
  } kind_e;

  typedef enum logic [2:0] {
    PHASE_WAIT   = 3'd0,
    PHASE_LOOKED = 3'd1,
    PHASE_BI     = 3'd2,
    PHASE_WAKE   = 3'd3,
    PHASE_RETRY  = 3'd4,
    PHASE_GO     = 3'd5,
    PHASE_WRITE  = 3'd6
  } phase_e;

  function automatic logic [TRK_IDX_W-1:0] global_entry(input logic [LOCAL_W-1:0] local_entry);
    logic [TRK_IDX_W-1:0] entry;
    entry = TRK_IDX_W'(local_entry);
    entry[TRK_IDX_W-1] = PIPE[0];
    return entry;
  endfunction

  function automatic logic entry_in_half(input logic [TRK_IDX_W-1:0] entry);
    logic [TRK_IDX_W-1:0] rebuilt;
    rebuilt = TRK_IDX_W'(entry[LOCAL_W-1:0]);
    rebuilt[TRK_IDX_W-1] = PIPE[0];
    return rebuilt == entry;
  endfunction

  // Hold reset for the first cycle
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // Place the lines in set 0 of both blocks, with tags that differ in several bits
  logic [NUM_LINES-1:0][DPA_LINE_W-1:0] line_dpa;
  logic [NUM_HOSTS-1:0][NUM_LINES-1:0][HPA_LINE_W-1:0] line_hpa;

  always_comb begin
    for (int unsigned line = 0; line < NUM_LINES; line++) begin
      logic [OFFSET_W-1:0] offset;
      offset = OFFSET_W'((5 * line + 3) << SET_W);
      line_dpa[line] = (DPA_LINE_W'(DPA_BASE + line % 2) << OFFSET_W) | DPA_LINE_W'(offset);
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        line_hpa[host][line] = (HPA_LINE_W'(HPA_BASE + HPA_STRIDE * host + line % 2) << OFFSET_W)
            | HPA_LINE_W'(offset);
      end
    end
  end

  // Give each host a decoy range, its own range and two disabled ones
  range_t [NUM_HOSTS-1:0][RANGES_PER_HOST-1:0] csr_sf_range;

  always_comb begin
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      for (int unsigned range = 0; range < RANGES_PER_HOST; range++) begin
        csr_sf_range[host][range].enable = 1'b0;
        csr_sf_range[host][range].hpa_base = '0;
        csr_sf_range[host][range].hpa_limit = '1;
        csr_sf_range[host][range].dpa_base = BLOCK_IDX_W'(DPA_BASE);
        if (range == host % RANGES_PER_HOST) begin
          csr_sf_range[host][range].enable = 1'b1;
          csr_sf_range[host][range].hpa_base = HPA_BLOCK_W'(DECOY_HPA_BASE + host);
          csr_sf_range[host][range].hpa_limit = HPA_BLOCK_W'(DECOY_HPA_BASE + host);
          csr_sf_range[host][range].dpa_base = BLOCK_IDX_W'(DECOY_DPA_BASE);
        end
        if (range == (host + 1) % RANGES_PER_HOST) begin
          csr_sf_range[host][range].enable = 1'b1;
          csr_sf_range[host][range].hpa_base = HPA_BLOCK_W'(HPA_BASE + HPA_STRIDE * host);
          csr_sf_range[host][range].hpa_limit = HPA_BLOCK_W'(HPA_BASE + HPA_STRIDE * host + 1);
          csr_sf_range[host][range].dpa_base = BLOCK_IDX_W'(DPA_BASE);
        end
      end
    end
  end

  // Unit under proof
  logic                                  trk_sf_lookup_valid;
  sf_lookup_t                            trk_sf_lookup;
  logic                                  sf_trk_read_ready;
  logic                                  sf_trk_wrback_ready;
  logic                                  sf_trk_result_valid;
  sf_result_t                            sf_trk_result;
  logic                                  trk_sf_evict_valid;
  logic       [TRK_IDX_W-1:0]            trk_sf_evict_entry;
  logic                                  sf_trk_bi_done_valid;
  logic       [TRK_IDX_W-1:0]            sf_trk_bi_done_entry;
  logic       [NUM_HOSTS-1:0]            sf_hport_bisnp_valid;
  bisnp_msg_t [NUM_HOSTS-1:0]            sf_hport_bisnp;
  logic       [NUM_HOSTS-1:0]            hport_sf_bisnp_take;
  logic       [NUM_HOSTS-1:0]            hport_sf_birsp_valid;
  logic       [NUM_HOSTS-1:0][TAG_W-1:0] hport_sf_birsp_tag;
  logic       [NUM_HOSTS-1:0]            hport_sf_host_busy;
  logic       [NUM_HOSTS-1:0]            sf_hport_busy;
  logic                                  sf_dcm_flush_done;
  logic                                  sf_init_done;

  slv_sf #(
      .PIPE         (PIPE),
      .NUM_PIPES    (1),
      .NUM_HOSTS    (NUM_HOSTS),
      .SETS         (SETS),
      .WAYS         (WAYS),
      .BIT_ENTRIES  (BIT_ENTRIES),
      .EVICT_RESERVE(EVICT_RESERVE),
      .TRK_ENTRIES  (TRK_ENTRIES),
      .BLOCK_SHIFT  (BLOCK_SHIFT)
  ) u_sf (
      .clk                  (clk),
      .rst_n                (rst_n),
      .trk_sf_lookup_valid  (trk_sf_lookup_valid),
      .trk_sf_lookup        (trk_sf_lookup),
      .sf_trk_read_ready    (sf_trk_read_ready),
      .sf_trk_wrback_ready  (sf_trk_wrback_ready),
      .sf_trk_result_valid  (sf_trk_result_valid),
      .sf_trk_result        (sf_trk_result),
      .trk_sf_evict_valid   (trk_sf_evict_valid),
      .trk_sf_evict_entry   (trk_sf_evict_entry),
      .sf_trk_bi_done_valid (sf_trk_bi_done_valid),
      .sf_trk_bi_done_entry (sf_trk_bi_done_entry),
      .sf_hport_bisnp_valid (sf_hport_bisnp_valid),
      .sf_hport_bisnp       (sf_hport_bisnp),
      .hport_sf_bisnp_take  (hport_sf_bisnp_take),
      .hport_sf_birsp_valid (hport_sf_birsp_valid),
      .hport_sf_birsp_tag   (hport_sf_birsp_tag),
      .csr_sf_range         (csr_sf_range),
      .hport_sf_reset_active('0),
      .hport_sf_host_busy   (hport_sf_host_busy),
      .sf_hport_busy        (sf_hport_busy),
      .dcm_sf_flush_valid   (1'b0),
      .dcm_sf_flush_block   ('0),
      .sf_dcm_flush_done    (sf_dcm_flush_done),
      .sf_init_done         (sf_init_done)
  );

  // Let requests wait in the tracker during init, and look up only once the filter is cleared
  logic lookup_valid;

  assign lookup_valid = lookup_valid_in && sf_init_done;

  // Tracker entries as the harness plays them
  logic   [  TRK_ENTRIES-1:0]                              entry_valid_q;
  kind_e  [  TRK_ENTRIES-1:0]                              entry_kind_q;
  phase_e [  TRK_ENTRIES-1:0]                              entry_phase_q;
  logic   [  TRK_ENTRIES-1:0][     HOST_W-1:0]             entry_host_q;
  op_e    [  TRK_ENTRIES-1:0]                              entry_op_q;
  logic   [  TRK_ENTRIES-1:0][     LINE_W-1:0]             entry_line_q;
  logic   [  TRK_ENTRIES-1:0][TRK_ENTRIES-1:0]             entry_older_q;
  logic   [  TRK_ENTRIES-1:0]                              entry_passed_q;
  logic   [  TRK_ENTRIES-1:0][TRK_ENTRIES-1:0]             entry_held_q;
  logic   [  TRK_ENTRIES-1:0][TRK_ENTRIES-1:0]             evict_wait_q;
  logic   [  TRK_ENTRIES-1:0][    LOCAL_W-1:0]             evict_requester_q;

  // An SF_EVICT outcome whose eviction entry is still to be allocated
  logic                                                    pending_valid_q;
  logic                                                    pending_late_q;
  logic   [      LOCAL_W-1:0]                              pending_requester_q;
  logic   [       LINE_W-1:0]                              pending_line_q;

  // Hosts: what each may hold (from the outcomes) and what it owns and may write back
  logic   [    NUM_HOSTS-1:0][  NUM_LINES-1:0]             hold_q;
  logic   [    NUM_HOSTS-1:0][  NUM_LINES-1:0]             own_q;
  logic   [    NUM_HOSTS-1:0][  NUM_LINES-1:0]             modified_q;

  // BIInvs taken by each host port and not yet answered, by table index
  logic   [    NUM_HOSTS-1:0][BIT_ENTRIES-1:0]             snoop_pending_q;
  logic   [    NUM_HOSTS-1:0][BIT_ENTRIES-1:0]             snoop_aged_q;
  logic   [    NUM_HOSTS-1:0][BIT_ENTRIES-1:0][LINE_W-1:0] snoop_line_q;

  logic                                                    init_seen_q;

  // Summarise the entries per host and line
  logic   [    NUM_HOSTS-1:0][  NUM_LINES-1:0]             read_live;
  logic   [    NUM_HOSTS-1:0][  NUM_LINES-1:0]             read_recorded;
  logic   [    NUM_HOSTS-1:0][  NUM_LINES-1:0]             wrback_live;
  logic   [    NUM_HOSTS-1:0][  NUM_LINES-1:0]             snoop_live;
  logic   [    NUM_LINES-1:0]                              line_wrback_live;
  logic   [    NUM_LINES-1:0]                              line_bi_wait;
  logic   [  TRK_ENTRIES-1:0]                              evict_mask;
  logic   [  TRK_ENTRIES-1:0]                              wrback_waiting;
  logic   [COUNT_W_LOCAL-1:0]                              request_count;
  logic   [COUNT_W_LOCAL-1:0]                              evict_count;

  always_comb begin
    read_live = '0;
    read_recorded = '0;
    wrback_live = '0;
    line_wrback_live = '0;
    line_bi_wait = '0;
    evict_mask = '0;
    wrback_waiting = '0;
    request_count = '0;
    evict_count = '0;
    for (int unsigned entry = 0; entry < TRK_ENTRIES; entry++) begin
      if (entry_valid_q[entry]) begin
        case (entry_kind_q[entry])
          KIND_READ: begin
            read_live[entry_host_q[entry]][entry_line_q[entry]] = 1'b1;
            if (entry_phase_q[entry] inside {PHASE_LOOKED, PHASE_BI, PHASE_WAKE, PHASE_GO}) begin
              read_recorded[entry_host_q[entry]][entry_line_q[entry]] = 1'b1;
            end
            request_count += COUNT_W_LOCAL'(1);
          end
          KIND_WRBACK: begin
            wrback_live[entry_host_q[entry]][entry_line_q[entry]] = 1'b1;
            line_wrback_live[entry_line_q[entry]] = 1'b1;
            wrback_waiting[entry] = (entry_phase_q[entry] == PHASE_WAIT);
            request_count += COUNT_W_LOCAL'(1);
          end
          default: begin
            evict_mask[entry] = 1'b1;
            evict_count += COUNT_W_LOCAL'(1);
          end
        endcase
        if (entry_phase_q[entry] == PHASE_BI) begin
          line_bi_wait[entry_line_q[entry]] = 1'b1;
        end
      end
    end
    snoop_live = '0;
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      for (int unsigned index = 0; index < BIT_ENTRIES; index++) begin
        if (snoop_pending_q[host][index]) begin
          snoop_live[host][snoop_line_q[host][index]] = 1'b1;
        end
      end
    end
  end

  // Decide which entries may look up
  logic [TRK_ENTRIES-1:0] lookup_allowed;

  always_comb begin
    for (int unsigned entry = 0; entry < TRK_ENTRIES; entry++) begin
      logic older_read;
      logic waited;
      older_read = 1'b0;
      waited = 1'b0;
      for (int unsigned other = 0; other < TRK_ENTRIES; other++) begin
        older_read |= entry_valid_q[other] && entry_older_q[entry][other] &&
            (entry_kind_q[other] == KIND_READ) && (entry_line_q[other] == entry_line_q[entry]);
        waited |= entry_valid_q[other] && evict_wait_q[entry][other];
      end
      case (entry_kind_q[entry])
        KIND_READ:
        lookup_allowed[entry] = !older_read && !line_wrback_live[entry_line_q[entry]] &&
            ((entry_held_q[entry] & evict_mask) == '0);
        KIND_WRBACK: lookup_allowed[entry] = 1'b1;
        default: lookup_allowed[entry] = !waited && !line_wrback_live[entry_line_q[entry]];
      endcase
      lookup_allowed[entry] &= entry_valid_q[entry] && (entry_phase_q[entry] == PHASE_WAIT);
    end
  end

  // Present a lookup
  logic lookup_read;
  logic lookup_fire;

  assign lookup_read = (entry_kind_q[lookup_entry] == KIND_READ);
  assign trk_sf_lookup_valid = lookup_valid;

  // Show the chosen entry's fields even without valid, as a tracker mux would
  assign trk_sf_lookup.entry = global_entry(lookup_entry);
  assign trk_sf_lookup.host = entry_host_q[lookup_entry];
  assign trk_sf_lookup.op = entry_op_q[lookup_entry];
  assign trk_sf_lookup.dpa_line = line_dpa[entry_line_q[lookup_entry]];

  assign lookup_fire = lookup_valid && (lookup_read ? sf_trk_read_ready : sf_trk_wrback_ready);

  // Decode the outcome
  logic  [LOCAL_W-1:0] result_entry;
  kind_e               result_kind;
  logic                result_expected;
  logic                result_read;
  logic                result_wrback;
  logic                result_evict;
  logic                victim_found;
  logic  [ LINE_W-1:0] victim_line;
  logic                wake_expected;

  assign result_entry = sf_trk_result.entry[LOCAL_W-1:0];
  assign result_kind = entry_kind_q[result_entry];
  assign result_expected = entry_in_half(
      sf_trk_result.entry
  ) && entry_valid_q[result_entry] && (entry_phase_q[result_entry] == PHASE_LOOKED);
  assign result_read = sf_trk_result_valid && result_expected && (result_kind == KIND_READ);
  assign result_wrback = sf_trk_result_valid && result_expected && (result_kind == KIND_WRBACK);
  assign result_evict = sf_trk_result_valid && result_expected && (result_kind == KIND_EVICT);
  assign wake_expected = entry_in_half(
      sf_trk_result.wake_entry
  ) && (sf_trk_result.wake_entry[LOCAL_W-1:0] == evict_requester_q[result_entry]) &&
      entry_valid_q[evict_requester_q[result_entry]] &&
      (entry_phase_q[evict_requester_q[result_entry]] == PHASE_WAKE);

  always_comb begin
    victim_found = 1'b0;
    victim_line  = '0;
    for (int unsigned line = 0; line < NUM_LINES; line++) begin
      if ((sf_trk_result.victim_line == line_dpa[line]) &&
          (LINE_W'(line) != entry_line_q[result_entry])) begin
        victim_found = 1'b1;
        victim_line  = LINE_W'(line);
      end
    end
  end

  // Decode the back-invalidate completions
  logic [LOCAL_W-1:0] done_entry;
  logic               done_expected;
  logic               done_read;
  logic               done_evict;

  assign done_entry = sf_trk_bi_done_entry[LOCAL_W-1:0];
  assign done_expected = entry_in_half(
      sf_trk_bi_done_entry
  ) && entry_valid_q[done_entry] && (entry_phase_q[done_entry] == PHASE_BI);
  assign done_read = sf_trk_bi_done_valid && done_expected &&
      (entry_kind_q[done_entry] == KIND_READ);
  assign done_evict = sf_trk_bi_done_valid && done_expected &&
      (entry_kind_q[done_entry] == KIND_EVICT);

  // Allocate the eviction entry in the next cycle or the one after
  logic               evict_alloc;
  logic               free_found;
  logic [LOCAL_W-1:0] free_entry;

  always_comb begin
    free_found = 1'b0;
    free_entry = '0;
    for (int entry = TRK_ENTRIES - 1; entry >= 0; entry--) begin
      if (!entry_valid_q[entry]) begin
        free_found = 1'b1;
        free_entry = LOCAL_W'(entry);
      end
    end
  end

  assign evict_alloc = pending_valid_q && (evict_alloc_early || pending_late_q);

  // Allocate requests into the lowest free entry too
  logic [LOCAL_W-1:0] alloc_entry;

  assign alloc_entry = free_entry;
  assign trk_sf_evict_valid = evict_alloc;
  assign trk_sf_evict_entry = global_entry(free_entry);

  // Answer BIInvs with BIAck
  always_comb begin
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      hport_sf_birsp_valid[host] = birsp_valid[host];
      hport_sf_birsp_tag[host] = TAG_W'(birsp_index[host]);
      hport_sf_birsp_tag[host][BI_LOCAL_W] = PIPE[0];
    end
  end

  assign hport_sf_bisnp_take = bisnp_take;

  // Report a host busy while it has a request in the tracker
  // The harness has no grant stage, so no granted request waits outside the tracker.
  always_comb begin
    hport_sf_host_busy = '0;
    for (int unsigned entry = 0; entry < TRK_ENTRIES; entry++) begin
      if (entry_valid_q[entry] && (entry_kind_q[entry] != KIND_EVICT)) begin
        hport_sf_host_busy[entry_host_q[entry]] = 1'b1;
      end
    end
  end

  // Decode each BIInv taken by a host port
  logic [NUM_HOSTS-1:0]              snoop_tag_ok;
  logic [NUM_HOSTS-1:0]              snoop_line_found;
  logic [NUM_HOSTS-1:0][ LINE_W-1:0] snoop_line;
  logic [NUM_HOSTS-1:0][TABLE_W-1:0] snoop_index;

  always_comb begin
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      snoop_index[host] = sf_hport_bisnp[host].tag[TABLE_W-1:0];
      snoop_tag_ok[host] = (sf_hport_bisnp[host].tag[TAG_W-1:BI_IDX_W] == '0) &&
          (sf_hport_bisnp[host].tag[BI_LOCAL_W] == PIPE[0]) &&
          (32'(sf_hport_bisnp[host].tag[BI_LOCAL_W-1:0]) < BIT_ENTRIES);
      snoop_line_found[host] = 1'b0;
      snoop_line[host] = '0;
      for (int unsigned line = 0; line < NUM_LINES; line++) begin
        if (sf_hport_bisnp[host].addr == line_hpa[host][line]) begin
          snoop_line_found[host] = 1'b1;
          snoop_line[host] = LINE_W'(line);
        end
      end
    end
  end

  // Clear holders on BIAck and on an accepted WrBack, before this cycle's checks
  logic [NUM_HOSTS-1:0][NUM_LINES-1:0] acked;
  logic [NUM_HOSTS-1:0][NUM_LINES-1:0] written_back;
  logic [NUM_HOSTS-1:0][NUM_LINES-1:0] hold_now;
  logic [NUM_HOSTS-1:0][NUM_LINES-1:0] own_now;

  always_comb begin
    acked = '0;
    written_back = '0;
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      if (birsp_valid[host]) begin
        acked[host][snoop_line_q[host][birsp_index[host]]] = 1'b1;
      end
    end
    if (result_wrback && (sf_trk_result.outcome == SF_PROCEED)) begin
      written_back[entry_host_q[result_entry]][entry_line_q[result_entry]] = 1'b1;
    end
    hold_now = hold_q & ~acked & ~written_back;
    own_now  = own_q & ~acked & ~written_back;
  end

  // Find the grants of this cycle: a read proceeds, its BIAcks are in, or it is woken
  logic               grant_proceed;
  logic               grant_done;
  logic               grant_wake;
  logic [LOCAL_W-1:0] wake_entry;

  assign wake_entry = evict_requester_q[result_entry];
  assign grant_proceed = result_read && (sf_trk_result.outcome == SF_PROCEED);
  assign grant_done = done_read;
  assign grant_wake = result_evict && (sf_trk_result.outcome == SF_WAIT_BI) &&
      sf_trk_result.wake_valid && wake_expected;

  function automatic logic conflict(input logic [HOST_W-1:0] requester, input op_e op,
                                    input logic [LINE_W-1:0] line,
                                    input logic [NUM_HOSTS-1:0][NUM_LINES-1:0] hold,
                                    input logic [NUM_HOSTS-1:0][NUM_LINES-1:0] own);
    logic found;
    found = 1'b0;
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      if (HOST_W'(host) != requester) begin
        found |= hold[host][line] && ((op == OP_RDE) || own[host][line]);
      end
    end
    return found;
  endfunction

  logic conflict_proceed;
  logic conflict_done;
  logic conflict_wake;

  assign conflict_proceed = conflict(
      entry_host_q[result_entry],
      entry_op_q[result_entry],
      entry_line_q[result_entry],
      hold_now,
      own_now
  );
  assign conflict_done = conflict(
      entry_host_q[done_entry], entry_op_q[done_entry], entry_line_q[done_entry], hold_now, own_now
  );
  assign conflict_wake = conflict(
      entry_host_q[wake_entry], entry_op_q[wake_entry], entry_line_q[wake_entry], hold_now, own_now
  );

  // Retire reads once their data would be handed over, and WrBacks once written
  logic [TRK_ENTRIES-1:0] retire_allowed;
  logic [TRK_ENTRIES-1:0] freed;

  always_comb begin
    for (int unsigned entry = 0; entry < TRK_ENTRIES; entry++) begin
      retire_allowed[entry] = entry_valid_q[entry] &&
          (((entry_kind_q[entry] == KIND_READ) && (entry_phase_q[entry] == PHASE_GO) &&
            !line_wrback_live[entry_line_q[entry]]) ||
           ((entry_kind_q[entry] == KIND_WRBACK) && (entry_phase_q[entry] == PHASE_WRITE)));
    end
    freed = retire;
    if (done_evict) freed[done_entry] = 1'b1;
    if (result_wrback && (sf_trk_result.outcome != SF_PROCEED)) freed[result_entry] = 1'b1;
  end

  // Constrain the environment
  logic alloc_read;

  assign alloc_read = alloc_op inside {OP_RDNC, OP_RDS, OP_RDE};

  always_comb begin
    if (rst_n) begin
      // Allocate a request outside the eviction reserve, under the host rules
      if (alloc_valid) begin
        assume (!entry_valid_q[alloc_entry]);
        assume (request_count < COUNT_W_LOCAL'(ENTRY_LIMIT));
        assume (!evict_alloc);
        assume (32'(alloc_host) < NUM_HOSTS);
        assume (32'(alloc_line) < NUM_LINES);
        assume (alloc_read || (alloc_op == OP_WRBACK));
        assume (!read_live[alloc_host][alloc_line]);
        assume (!wrback_live[alloc_host][alloc_line]);
        if (alloc_read) begin
          assume (!snoop_live[alloc_host][alloc_line]);
        end else begin
          assume (modified_q[alloc_host][alloc_line]);
        end
      end

      // Look up one allowed entry, WrBacks ahead of reads
      if (lookup_valid) begin
        assume (lookup_allowed[lookup_entry]);
        assume (!lookup_read || (wrback_waiting == '0));
      end

      assume ((retire & ~retire_allowed) == '0);

      // Take only offered BIInvs, answer only aged BIInvs with no WrBack of the line open
      assume ((bisnp_take & ~sf_hport_bisnp_valid) == '0);
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        if (birsp_valid[host]) begin
          assume (32'(birsp_index[host]) < BIT_ENTRIES);
          assume (snoop_pending_q[host][birsp_index[host]]);
          assume (snoop_aged_q[host][birsp_index[host]]);
          assume (!wrback_live[host][snoop_line_q[host][birsp_index[host]]]);
        end
      end
    end else begin
      assume (!alloc_valid);
      assume (!lookup_valid);
      assume (retire == '0);
      assume (bisnp_take == '0);
      assume (birsp_valid == '0);
    end
  end

`ifdef SLV_SF_FORMAL_EAGER
  // Make the hosts and the tracker eager. Every trace is still one that the proof allows, and
  // the search is much shorter.
  logic [NUM_HOSTS-1:0]              answer_ready;
  logic [NUM_HOSTS-1:0][TABLE_W-1:0] answer_index;
  logic                              eager_found;
  logic [  LOCAL_W-1:0]              eager_entry;

  always_comb begin
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      answer_ready[host] = 1'b0;
      answer_index[host] = '0;
      for (int index = BIT_ENTRIES - 1; index >= 0; index--) begin
        if (snoop_pending_q[host][index] && snoop_aged_q[host][index] &&
            !wrback_live[host][snoop_line_q[host][index]]) begin
          answer_ready[host] = 1'b1;
          answer_index[host] = TABLE_W'(index);
        end
      end
    end
    eager_found = 1'b0;
    eager_entry = '0;
    for (int entry = TRK_ENTRIES - 1; entry >= 0; entry--) begin
      if (lookup_allowed[entry] &&
          ((entry_kind_q[entry] == KIND_READ) ? (sf_trk_read_ready && (wrback_waiting == '0)) :
                                                sf_trk_wrback_ready)) begin
        eager_found = 1'b1;
        eager_entry = LOCAL_W'(entry);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (bisnp_take == sf_hport_bisnp_valid);
      assume (birsp_valid == answer_ready);
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        assume (!answer_ready[host] || (birsp_index[host] == answer_index[host]));
      end
      assume (retire == retire_allowed);
      assume (evict_alloc_early);
      assume (lookup_valid_in == eager_found);
      assume (!eager_found || (lookup_entry == eager_entry));
    end
  end
`endif

`ifdef SLV_SF_FORMAL_NARROW
  // Send only RdS and RdE, with at most two requests live
  logic [LOCAL_W:0] live_count;

  always_comb begin
    live_count = '0;
    for (int unsigned entry = 0; entry < TRK_ENTRIES; entry++) begin
      live_count += (LOCAL_W + 1)'(entry_valid_q[entry]);
    end
    if (rst_n && alloc_valid) begin
      assume ((alloc_op == OP_RDS) || (alloc_op == OP_RDE));
      assume (live_count < (LOCAL_W + 1)'(2));
    end
  end
`endif

  // Update the entries and the hosts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_q   <= '0;
      pending_valid_q <= 1'b0;
      pending_late_q  <= 1'b0;
      hold_q          <= '0;
      own_q           <= '0;
      modified_q      <= '0;
      snoop_pending_q <= '0;
      snoop_aged_q    <= '0;
      init_seen_q     <= 1'b0;
    end else begin
      init_seen_q   <= init_seen_q || sf_init_done;

      // Free entries and forget them in every mask
      entry_valid_q <= entry_valid_q & ~freed;
      for (int unsigned entry = 0; entry < TRK_ENTRIES; entry++) begin
        entry_older_q[entry] <= entry_older_q[entry] & ~freed;
        entry_held_q[entry]  <= entry_held_q[entry] & ~freed;
        evict_wait_q[entry]  <= evict_wait_q[entry] & ~freed;
      end

      // Retry once an eviction retires
      if (done_evict) begin
        for (int unsigned entry = 0; entry < TRK_ENTRIES; entry++) begin
          if (entry_phase_q[entry] == PHASE_RETRY) entry_phase_q[entry] <= PHASE_WAIT;
        end
      end

      if (lookup_fire) entry_phase_q[lookup_entry] <= PHASE_LOOKED;

      // Act on the outcome
      if (result_read) begin
        case (sf_trk_result.outcome)
          SF_PROCEED: begin
            entry_phase_q[result_entry]  <= PHASE_GO;
            entry_passed_q[result_entry] <= 1'b1;
          end
          SF_WAIT_BI: begin
            entry_phase_q[result_entry]  <= PHASE_BI;
            entry_passed_q[result_entry] <= 1'b1;
          end
          SF_EVICT: entry_phase_q[result_entry] <= PHASE_WAKE;
          default:  entry_phase_q[result_entry] <= PHASE_RETRY;
        endcase
      end
      if (result_wrback) entry_phase_q[result_entry] <= PHASE_WRITE;
      if (result_evict) entry_phase_q[result_entry] <= PHASE_BI;
      if (grant_wake) begin
        entry_phase_q[wake_entry]  <= PHASE_GO;
        entry_passed_q[wake_entry] <= 1'b1;
      end
      if (done_read) entry_phase_q[done_entry] <= PHASE_GO;

      // Queue the eviction entry of an SF_EVICT
      if (result_read && (sf_trk_result.outcome == SF_EVICT)) begin
        pending_valid_q     <= 1'b1;
        pending_late_q      <= 1'b0;
        pending_requester_q <= result_entry;
        pending_line_q      <= victim_line;
      end else if (pending_valid_q) begin
        pending_valid_q <= !evict_alloc;
        pending_late_q  <= 1'b1;
      end

      // Allocate the eviction: wait for passed entries of the victim, hold the others
      if (evict_alloc) begin
        entry_valid_q[free_entry]     <= 1'b1;
        entry_kind_q[free_entry]      <= KIND_EVICT;
        entry_phase_q[free_entry]     <= PHASE_WAIT;
        entry_host_q[free_entry]      <= entry_host_q[pending_requester_q];
        entry_op_q[free_entry]        <= OP_EVICT;
        entry_line_q[free_entry]      <= pending_line_q;
        entry_passed_q[free_entry]    <= 1'b0;
        entry_older_q[free_entry]     <= '0;
        entry_held_q[free_entry]      <= '0;
        evict_requester_q[free_entry] <= pending_requester_q;
        for (int unsigned entry = 0; entry < TRK_ENTRIES; entry++) begin
          if (entry_valid_q[entry] && !freed[entry] && (entry_kind_q[entry] == KIND_READ) &&
              (entry_line_q[entry] == pending_line_q)) begin
            evict_wait_q[free_entry][entry] <= entry_passed_q[entry];
            entry_held_q[entry][free_entry] <= !entry_passed_q[entry];
          end else begin
            evict_wait_q[free_entry][entry] <= 1'b0;
            entry_held_q[entry][free_entry] <= 1'b0;
          end
        end
      end

      // Allocate a request behind the live entries, held by live evictions of its line
      if (alloc_valid) begin
        entry_valid_q[alloc_entry]  <= 1'b1;
        entry_kind_q[alloc_entry]   <= alloc_read ? KIND_READ : KIND_WRBACK;
        entry_phase_q[alloc_entry]  <= PHASE_WAIT;
        entry_host_q[alloc_entry]   <= alloc_host;
        entry_op_q[alloc_entry]     <= alloc_op;
        entry_line_q[alloc_entry]   <= alloc_line;
        entry_passed_q[alloc_entry] <= 1'b0;
        entry_older_q[alloc_entry]  <= entry_valid_q & ~freed;
        evict_wait_q[alloc_entry]   <= '0;
        for (int unsigned entry = 0; entry < TRK_ENTRIES; entry++) begin
          entry_held_q[alloc_entry][entry] <= alloc_read && evict_mask[entry] && !freed[entry] &&
              (entry_line_q[entry] == alloc_line);
          entry_held_q[entry][alloc_entry] <= 1'b0;
          evict_wait_q[entry][alloc_entry] <= 1'b0;
        end
      end

      // A host drops a line silently before it reads it again, and gives it up with WrBack
      modified_q <= modified_q & ~acked;
      if (alloc_valid) modified_q[alloc_host][alloc_line] <= 1'b0;

      // Track what the filter must account for
      hold_q <= hold_now;
      own_q  <= own_now;
      if (grant_proceed && (entry_op_q[result_entry] != OP_RDNC)) begin
        hold_q[entry_host_q[result_entry]][entry_line_q[result_entry]] <= 1'b1;
        own_q[entry_host_q[result_entry]][entry_line_q[result_entry]]      <= (entry_op_q[result_entry] == OP_RDE);
        modified_q[entry_host_q[result_entry]][entry_line_q[result_entry]] <= (entry_op_q[result_entry] == OP_RDE);
      end
      if (grant_done && (entry_op_q[done_entry] != OP_RDNC)) begin
        hold_q[entry_host_q[done_entry]][entry_line_q[done_entry]] <= 1'b1;
        own_q[entry_host_q[done_entry]][entry_line_q[done_entry]]      <= (entry_op_q[done_entry] == OP_RDE);
        modified_q[entry_host_q[done_entry]][entry_line_q[done_entry]] <= (entry_op_q[done_entry] == OP_RDE);
      end
      if (grant_wake) begin
        hold_q[entry_host_q[wake_entry]][entry_line_q[wake_entry]] <= 1'b1;
        own_q[entry_host_q[wake_entry]][entry_line_q[wake_entry]]      <= (entry_op_q[wake_entry] == OP_RDE);
        modified_q[entry_host_q[wake_entry]][entry_line_q[wake_entry]] <= (entry_op_q[wake_entry] == OP_RDE);
      end

      // Record BIInvs and BIAcks
      snoop_aged_q <= snoop_pending_q;
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        if (birsp_valid[host]) begin
          snoop_pending_q[host][birsp_index[host]] <= 1'b0;
          snoop_aged_q[host][birsp_index[host]]    <= 1'b0;
        end
        if (bisnp_take[host]) begin
          snoop_pending_q[host][snoop_index[host]] <= 1'b1;
          snoop_aged_q[host][snoop_index[host]]    <= 1'b0;
          snoop_line_q[host][snoop_index[host]]    <= snoop_line[host];
        end
      end
    end
  end

  // Count the live evictions that a retry or a new eviction can wait for
  logic [COUNT_W_LOCAL-1:0] evict_live;

  assign evict_live = evict_count + COUNT_W_LOCAL'(pending_valid_q) - COUNT_W_LOCAL'(done_evict);

  // Outcomes match the lookups
  always_comb begin
    if (rst_n) begin
      if (sf_trk_result_valid) begin
        assert (result_expected);
        if (result_kind == KIND_READ) begin
          assert (sf_trk_result.outcome inside {SF_PROCEED, SF_WAIT_BI, SF_EVICT, SF_RETRY});
          assert (!sf_trk_result.wake_valid);
        end
        if (result_kind == KIND_WRBACK) begin
          assert (sf_trk_result.outcome == SF_PROCEED);
          assert (!sf_trk_result.wake_valid);
        end
        if (result_kind == KIND_EVICT) begin
          assert (sf_trk_result.outcome == SF_WAIT_BI);
          assert (sf_trk_result.wake_valid && wake_expected);
        end
      end
      if (result_read && (sf_trk_result.outcome == SF_RETRY)) begin
        assert (evict_live != '0);
      end
      if (result_read && (sf_trk_result.outcome == SF_EVICT)) begin
        assert (entry_op_q[result_entry] inside {OP_RDS, OP_RDE});
        assert (victim_found);
        assert (evict_live < COUNT_W_LOCAL'(EVICT_RESERVE));
        assert (!pending_valid_q);
      end
      if (sf_trk_bi_done_valid) begin
        assert (done_expected);
      end
      if (evict_alloc) begin
        assert (free_found);
      end
    end
  end

  // Inclusion: a read is granted only after every conflicting holder has answered its BIInv
  always_comb begin
    if (rst_n) begin
      if (grant_proceed) assert (!conflict_proceed);
      if (grant_done) assert (!conflict_done);
      if (grant_wake) assert (!conflict_wake);
    end
  end

  // Ownership: once every bi_done of a line is in, an owner is its only holder
  always_comb begin
    if (rst_n) begin
      for (int unsigned line = 0; line < NUM_LINES; line++) begin
        if (!line_bi_wait[line]) begin
          for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
            for (int unsigned other = 0; other < NUM_HOSTS; other++) begin
              if (host != other) begin
                assert (!(own_q[host][line] && hold_q[other][line]));
              end
            end
          end
        end
      end
    end
  end

  // BIInvs: well formed, one per host and line, never to a read's own requester
  always_comb begin
    if (rst_n) begin
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        if (bisnp_take[host]) begin
          assert (sf_hport_bisnp[host].opcode == BISNP_BIINV);
          assert (snoop_tag_ok[host]);
          assert (snoop_line_found[host]);
          assert (!snoop_pending_q[host][snoop_index[host]]);
          assert (!snoop_live[host][snoop_line[host]]);
          assert (!read_recorded[host][snoop_line[host]]);
        end
      end
    end
  end

  // Walkers stay idle and init stays done
  always_comb begin
    if (rst_n) begin
      assert (sf_hport_busy == '0);
      assert (!init_seen_q || sf_init_done);
    end
  end

  // Reach the interesting cases
  logic [NUM_HOSTS-1:0] snoop_holder;
  logic [NUM_HOSTS-1:0] crossing;
  logic [NUM_HOSTS-1:0] victim_holders;

  always_comb begin
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      snoop_holder[host] = bisnp_take[host] && snoop_line_found[host] &&
          hold_q[host][snoop_line[host]];
      crossing[host] = result_wrback && written_back[host][entry_line_q[result_entry]] &&
          snoop_live[host][entry_line_q[result_entry]];
      victim_holders[host] = result_evict && hold_q[host][entry_line_q[result_entry]];
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (sf_init_done && !init_seen_q);
      cover (result_read && (sf_trk_result.outcome == SF_WAIT_BI));
      cover (snoop_holder != '0);
      cover (grant_proceed && (entry_op_q[result_entry] == OP_RDS) &&
             own_q[entry_host_q[result_entry]][entry_line_q[result_entry]]);
      cover (grant_done && (entry_op_q[done_entry] == OP_RDE));
`ifndef SLV_SF_FORMAL_NARROW
      // Leave out the cases that need a WrBack, an eviction or a third request
      cover (result_read && (sf_trk_result.outcome == SF_EVICT));
      cover (result_read && (sf_trk_result.outcome == SF_RETRY));
      cover (result_wrback && (sf_trk_result.outcome == SF_PROCEED));
      cover (grant_wake && (victim_holders != '0));
      cover (crossing != '0);
`endif
    end
  end

endmodule
