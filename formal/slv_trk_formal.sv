// Tracker proof harness

module slv_trk_formal
  import slv_pkg::*;
#(
    parameter int unsigned ENTRIES       = 4,
    parameter int unsigned NUM_HOSTS     = 2,
    parameter int unsigned NUM_MPORTS    = 1,
    parameter int unsigned EVICT_RESERVE = 1
) (
    input logic clk,

    input logic     dec_trk_valid,
    input trk_req_t dec_trk_req,

    input logic [NUM_MPORTS-1:0] mport_trk_ready,

    input logic      [NUM_MPORTS-1:0] mport_trk_rd_done_valid,
    input mem_done_t [NUM_MPORTS-1:0] mport_trk_rd_done,
    input logic      [NUM_MPORTS-1:0] mport_trk_wr_done_valid,
    input mem_done_t [NUM_MPORTS-1:0] mport_trk_wr_done,

    input logic [NUM_HOSTS-1:0] hport_trk_ndr_take,

    input logic sf_trk_read_ready,
    input logic sf_trk_wrback_ready,

    // Choices of the filter stand-in
    input logic                  filter_answer,
    input logic [           2:0] filter_outcome,
    input logic [DPA_LINE_W-1:0] filter_victim_line,
    input logic                  filter_bi_done_valid,
    input logic [ TRK_IDX_W-1:0] filter_bi_done_entry,

    input logic [NUM_HOSTS-1:0]                 hport_trk_drs_take,
    input logic [NUM_HOSTS-1:0][SLOT_IDX_W-1:0] hport_trk_drs_slot
);

  localparam int unsigned LOCAL_W = $clog2(ENTRIES);
  localparam int unsigned COUNT_SUM_W = $clog2(ENTRIES + 2 * NUM_MPORTS + NUM_HOSTS + 1) + 1;
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned ORDER_W = $clog2(EVICT_RESERVE) + 1;
  localparam int unsigned LANES = 2;

  typedef enum logic [1:0] {
    RECORD_FREE     = 2'd0,
    RECORD_PENDING  = 2'd1,
    RECORD_ARMED    = 2'd2,
    RECORD_EXECUTED = 2'd3
  } record_state_e;

  // Hold reset for the first cycle
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // Unit under proof
  logic                                trk_dbuf_release_valid;
  logic          [SLOT_IDX_W-1:0]      trk_dbuf_release_slot;
  logic          [NUM_MPORTS-1:0]      trk_mport_valid;
  mem_req_t                            trk_mport_req;
  logic          [ NUM_HOSTS-1:0]      trk_hport_ndr_valid;
  ndr_ready_t    [ NUM_HOSTS-1:0]      trk_hport_ndr;
  logic          [ NUM_HOSTS-1:0][3:0] trk_qos_entry_free_count;
  logic          [   COUNT_W-1:0]      trk_qos_occupancy;
  logic          [           1:0]      trk_dcm_gen_busy;
  logic          [ NUM_HOSTS-1:0]      trk_hport_busy;
  logic                                trk_ras_error_valid;
  error_record_t                       trk_ras_error;
  logic                                trk_sf_lookup_valid;
  sf_lookup_t                          trk_sf_lookup;
  logic                                sf_trk_result_valid;
  sf_result_t                          sf_trk_result;
  logic                                trk_sf_evict_valid;
  logic          [ TRK_IDX_W-1:0]      trk_sf_evict_entry;
  logic                                sf_trk_bi_done_valid;
  logic          [ TRK_IDX_W-1:0]      sf_trk_bi_done_entry;

  slv_trk #(
      .PIPE         (0),
      .ENTRIES      (ENTRIES),
      .NUM_HOSTS    (NUM_HOSTS),
      .NUM_MPORTS   (NUM_MPORTS),
      .RWD_RESERVE  (1),
      .EVICT_RESERVE(EVICT_RESERVE)
  ) u_trk (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .dec_trk_valid           (dec_trk_valid),
      .dec_trk_req             (dec_trk_req),
      .trk_dbuf_release_valid  (trk_dbuf_release_valid),
      .trk_dbuf_release_slot   (trk_dbuf_release_slot),
      .trk_mport_valid         (trk_mport_valid),
      .trk_mport_req           (trk_mport_req),
      .mport_trk_ready         (mport_trk_ready),
      .mport_trk_rd_done_valid (mport_trk_rd_done_valid),
      .mport_trk_rd_done       (mport_trk_rd_done),
      .mport_trk_wr_done_valid (mport_trk_wr_done_valid),
      .mport_trk_wr_done       (mport_trk_wr_done),
      .trk_hport_ndr_valid     (trk_hport_ndr_valid),
      .trk_hport_ndr           (trk_hport_ndr),
      .hport_trk_ndr_take      (hport_trk_ndr_take),
      .trk_qos_entry_free_count(trk_qos_entry_free_count),
      .trk_qos_occupancy       (trk_qos_occupancy),
      .trk_dcm_gen_busy        (trk_dcm_gen_busy),
      .trk_hport_busy          (trk_hport_busy),
      .trk_ras_error_valid     (trk_ras_error_valid),
      .trk_ras_error           (trk_ras_error),
      .trk_sf_lookup_valid     (trk_sf_lookup_valid),
      .trk_sf_lookup           (trk_sf_lookup),
      .sf_trk_read_ready       (sf_trk_read_ready),
      .sf_trk_wrback_ready     (sf_trk_wrback_ready),
      .sf_trk_result_valid     (sf_trk_result_valid),
      .sf_trk_result           (sf_trk_result),
      .trk_sf_evict_valid      (trk_sf_evict_valid),
      .trk_sf_evict_entry      (trk_sf_evict_entry),
      .sf_trk_bi_done_valid    (sf_trk_bi_done_valid),
      .sf_trk_bi_done_entry    (sf_trk_bi_done_entry),
      .hport_trk_drs_take      (hport_trk_drs_take),
      .hport_trk_drs_slot      (hport_trk_drs_slot)
  );

  // Filter stand-in
  // Lookups are answered in order, at most two in flight and at least one cycle after their
  // transfer. The real filter answers after exactly four cycles and starts one lookup every two
  // cycles, so its timing is one of the cases explored here.
  logic                                   lookup_read;
  logic                                   lookup_fire;
  logic [    LOCAL_W-1:0]                 lookup_entry;
  logic [    QUEUE_W-1:0]                 queue_count_q;
  logic [QUEUE_DEPTH-1:0][   LOCAL_W-1:0] queue_entry_q;
  logic [QUEUE_DEPTH-1:0][           2:0] queue_op_q;
  logic [QUEUE_DEPTH-1:0][DPA_LINE_W-1:0] queue_line_q;
  logic [    QUEUE_W-1:0]                 queue_count_next;
  logic [QUEUE_DEPTH-1:0][   LOCAL_W-1:0] queue_entry_next;
  logic [QUEUE_DEPTH-1:0][           2:0] queue_op_next;
  logic [QUEUE_DEPTH-1:0][DPA_LINE_W-1:0] queue_line_next;
  logic [    ENTRIES-1:0]                 queued;
  logic                                   answer;
  logic [    LOCAL_W-1:0]                 answer_entry;
  logic [            2:0]                 answer_op;
  logic                                   answer_evict;
  logic                                   answer_wait_bi;
  logic                                   answer_proceed;
  logic                                   answer_refuse;
  logic                                   answer_open;

  assign lookup_read = (trk_sf_lookup.op == OP_RDNC) || (trk_sf_lookup.op == OP_RDS) ||
      (trk_sf_lookup.op == OP_RDE);
  assign lookup_fire = trk_sf_lookup_valid &&
      (lookup_read ? sf_trk_read_ready : sf_trk_wrback_ready);
  assign lookup_entry = trk_sf_lookup.entry[LOCAL_W-1:0];

  assign answer = filter_answer && (queue_count_q != '0);
  assign answer_entry = queue_entry_q[0];
  assign answer_op = queue_op_q[0];
  assign answer_evict = (answer_op == OP_EVICT);
  assign answer_wait_bi = answer && (filter_outcome == SF_WAIT_BI);
  assign answer_proceed = answer && (filter_outcome == SF_PROCEED);
  assign answer_refuse = answer && (filter_outcome == SF_REFUSE);
  assign answer_open = answer && (filter_outcome == SF_EVICT);

  always_comb begin
    queue_count_next = queue_count_q;
    queue_entry_next = queue_entry_q;
    queue_op_next = queue_op_q;
    queue_line_next = queue_line_q;
    if (answer) begin
      for (int unsigned slot = 0; slot + 1 < QUEUE_DEPTH; slot++) begin
        queue_entry_next[slot] = queue_entry_q[slot+1];
        queue_op_next[slot] = queue_op_q[slot+1];
        queue_line_next[slot] = queue_line_q[slot+1];
      end
      queue_count_next = queue_count_next - 1'b1;
    end
    if (lookup_fire) begin
      for (int unsigned slot = 0; slot < QUEUE_DEPTH; slot++) begin
        if (QUEUE_W'(slot) == queue_count_next) begin
          queue_entry_next[slot] = lookup_entry;
          queue_op_next[slot] = trk_sf_lookup.op;
          queue_line_next[slot] = trk_sf_lookup.dpa_line;
        end
      end
      queue_count_next = queue_count_next + 1'b1;
    end
  end

  always_comb begin
    queued = '0;
    for (int unsigned slot = 0; slot < QUEUE_DEPTH; slot++) begin
      if (QUEUE_W'(slot) < queue_count_q) begin
        queued[queue_entry_q[slot]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_count_q <= '0;
    end else begin
      queue_count_q <= queue_count_next;
    end
    queue_entry_q <= queue_entry_next;
    queue_op_q <= queue_op_next;
    queue_line_q <= queue_line_next;
  end

  // Eviction records, as the filter keeps them
  record_state_e [EVICT_RESERVE-1:0]                 record_state_q;
  record_state_e [EVICT_RESERVE-1:0]                 record_state_last_q;
  logic          [EVICT_RESERVE-1:0][   LOCAL_W-1:0] record_requester_q;
  logic          [EVICT_RESERVE-1:0][   LOCAL_W-1:0] record_evict_q;
  logic          [EVICT_RESERVE-1:0][DPA_LINE_W-1:0] record_line_q;
  logic          [EVICT_RESERVE-1:0][   ORDER_W-1:0] record_order_q;
  logic          [      ORDER_W-1:0]                 open_order_q;
  logic          [      ORDER_W-1:0]                 arm_order_q;
  logic          [      ENTRIES-1:0]                 bi_wait_q;
  logic          [      ENTRIES-1:0]                 wake_wait_q;

  logic                                              open_found;
  logic          [EVICT_RESERVE-1:0]                 open_here;
  logic                                              arm_found;
  logic          [EVICT_RESERVE-1:0]                 arm_here;
  logic                                              execute_found;
  logic          [EVICT_RESERVE-1:0]                 execute_here;
  logic                                              lookup_record_found;
  logic          [      LOCAL_W-1:0]                 wake_entry;
  logic          [   DPA_LINE_W-1:0]                 lookup_record_line;
  logic                                              record_busy;
  logic                                              record_marked;
  logic                                              victim_clash;
  logic                                              answer_line_marked;
  logic          [      LOCAL_W-1:0]                 bi_done_entry;
  logic          [      ENTRIES-1:0]                 bi_done_hit;

  assign bi_done_entry = filter_bi_done_entry[LOCAL_W-1:0];

  always_comb begin
    open_found = 1'b0;
    open_here = '0;
    arm_found = 1'b0;
    arm_here = '0;
    execute_found = 1'b0;
    execute_here = '0;
    lookup_record_found = 1'b0;
    lookup_record_line = '0;
    wake_entry = '0;
    record_busy = 1'b0;
    record_marked = 1'b0;
    victim_clash = 1'b0;
    answer_line_marked = 1'b0;
    for (int unsigned record = 0; record < EVICT_RESERVE; record++) begin
      // Open the lowest record free now and in the last cycle, as the filter's S3 saw it
      if (!open_found && (record_state_q[record] == RECORD_FREE) &&
          (record_state_last_q[record] == RECORD_FREE)) begin
        open_found = 1'b1;
        open_here[record] = answer_open;
      end
      if ((record_state_q[record] == RECORD_PENDING) && (record_order_q[record] == arm_order_q)) begin
        arm_found = 1'b1;
        arm_here[record] = trk_sf_evict_valid;
      end
      if ((record_state_q[record] == RECORD_ARMED) && (record_evict_q[record] == answer_entry)) begin
        execute_found = 1'b1;
        execute_here[record] = answer && answer_evict;
        wake_entry = record_requester_q[record];
      end
      if ((record_state_q[record] == RECORD_ARMED) && (record_evict_q[record] == lookup_entry)) begin
        lookup_record_found = 1'b1;
        lookup_record_line  = record_line_q[record];
      end
      record_busy |= (record_state_q[record] != RECORD_FREE) ||
          (record_state_last_q[record] != RECORD_FREE);
      record_marked |= ((record_state_q[record] == RECORD_PENDING) ||
                        (record_state_q[record] == RECORD_ARMED)) ||
          ((record_state_last_q[record] == RECORD_PENDING) ||
           (record_state_last_q[record] == RECORD_ARMED));
      victim_clash |= (record_state_q[record] != RECORD_FREE) &&
          (record_line_q[record] == filter_victim_line);
      answer_line_marked |= ((record_state_q[record] == RECORD_PENDING) ||
                             (record_state_q[record] == RECORD_ARMED)) &&
          ((record_state_last_q[record] == RECORD_PENDING) ||
           (record_state_last_q[record] == RECORD_ARMED)) &&
          (record_line_q[record] == queue_line_q[0]);
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      bi_done_hit[entry] = filter_bi_done_valid && (bi_done_entry == LOCAL_W'(entry));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned record = 0; record < EVICT_RESERVE; record++) begin
        record_state_q[record] <= RECORD_FREE;
        record_state_last_q[record] <= RECORD_FREE;
      end
      open_order_q <= '0;
      arm_order_q <= '0;
      bi_wait_q <= '0;
      wake_wait_q <= '0;
    end else begin
      record_state_last_q <= record_state_q;
      if (answer_open) begin
        open_order_q <= open_order_q + 1'b1;
      end
      if (trk_sf_evict_valid) begin
        arm_order_q <= arm_order_q + 1'b1;
      end
      for (int unsigned record = 0; record < EVICT_RESERVE; record++) begin
        if (open_here[record]) begin
          record_state_q[record] <= RECORD_PENDING;
        end else if (arm_here[record]) begin
          record_state_q[record] <= RECORD_ARMED;
        end else if (execute_here[record]) begin
          record_state_q[record] <= bi_done_hit[record_evict_q[record]] ? RECORD_FREE :
              RECORD_EXECUTED;
        end else if ((record_state_q[record] == RECORD_EXECUTED) &&
                     bi_done_hit[record_evict_q[record]]) begin
          record_state_q[record] <= RECORD_FREE;
        end
      end
      bi_wait_q <= bi_wait_q & ~bi_done_hit;
      if (answer_wait_bi && !bi_done_hit[answer_entry]) begin
        bi_wait_q[answer_entry] <= 1'b1;
      end
      if (answer_open) begin
        wake_wait_q[answer_entry] <= 1'b1;
      end
      if (answer && answer_evict) begin
        wake_wait_q[wake_entry] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned record = 0; record < EVICT_RESERVE; record++) begin
      if (open_here[record]) begin
        record_requester_q[record] <= answer_entry;
        record_line_q[record] <= filter_victim_line;
        record_order_q[record] <= open_order_q;
      end
      if (arm_here[record]) begin
        record_evict_q[record] <= trk_sf_evict_entry[LOCAL_W-1:0];
      end
    end
  end

  // Drive the outcome and the completions
  always_comb begin
    sf_trk_result = '0;
    sf_trk_result.entry[LOCAL_W-1:0] = answer_entry;
    sf_trk_result.outcome = sf_outcome_e'(filter_outcome);
    sf_trk_result.victim_line = filter_victim_line;
    sf_trk_result.wake_valid = answer_evict;
    sf_trk_result.wake_entry[LOCAL_W-1:0] = wake_entry;
  end

  assign sf_trk_result_valid  = answer;
  assign sf_trk_bi_done_valid = filter_bi_done_valid;
  assign sf_trk_bi_done_entry = filter_bi_done_entry;

  // Shadow of every entry, kept from the ports
  logic [    ENTRIES-1:0]                shadow_valid_q;
  logic [    ENTRIES-1:0]                shadow_ok_q;
  logic [    ENTRIES-1:0]                shadow_write_q;
  logic [    ENTRIES-1:0]                shadow_wrback_q;
  logic [    ENTRIES-1:0]                shadow_evict_q;
  logic [    ENTRIES-1:0]                shadow_handed_q;
  logic [    ENTRIES-1:0]                shadow_woken_q;
  logic [    ENTRIES-1:0]                shadow_done_q;
  logic [    ENTRIES-1:0]                shadow_lane_wait_q;
  logic [    ENTRIES-1:0]                shadow_coherent_read_q;
  logic [    ENTRIES-1:0]                shadow_taken_q;
  logic [    ENTRIES-1:0]                shadow_cleared_q;
  logic [    ENTRIES-1:0]                shadow_bi_cleared_q;
  logic [    ENTRIES-1:0]                shadow_refused_q;
  logic [    ENTRIES-1:0][   HOST_W-1:0] shadow_host_q;
  logic [    ENTRIES-1:0][    TAG_W-1:0] shadow_tag_q;
  logic [    ENTRIES-1:0][          2:0] shadow_op_q;
  logic [    ENTRIES-1:0][LINE_HASH_W:0] shadow_key_q;
  logic [    ENTRIES-1:0][  ENTRIES-1:0] shadow_older_q;
  logic [COUNT_SUM_W-1:0]                charged_q;
  logic                                  evict_due_q;
  logic [ DPA_LINE_W-1:0]                evict_line_q;
  logic                                  evict_report_due_q;
  logic [    LOCAL_W-1:0]                evict_report_entry_q;

  // Decode the port events
  logic                                  alloc_fire;
  logic [    LOCAL_W-1:0]                alloc_entry;
  logic                                  request_ok;
  logic                                  request_write;
  logic                                  request_wrback;
  logic                                  request_filtered;
  logic [  LINE_HASH_W:0]                request_key;
  logic                                  issue_fire;
  logic [    LOCAL_W-1:0]                issue_entry;
  logic [    ENTRIES-1:0]                read_done;
  logic [    ENTRIES-1:0]                write_done;
  logic [    ENTRIES-1:0]                done_twice;
  logic [    ENTRIES-1:0]                ndr_taken;
  logic [    ENTRIES-1:0]                retired;
  logic [    ENTRIES-1:0]                private_read_done;
  logic [    ENTRIES-1:0]                lane_won;
  logic [    ENTRIES-1:0]                evict_set;
  logic [    LOCAL_W-1:0]                evict_entry;
  logic [    ENTRIES-1:0]                evict_retired;
  logic [    ENTRIES-1:0]                freed;
  logic [    ENTRIES-1:0]                answer_hit;
  logic [    ENTRIES-1:0]                wake_hit;
  logic                                  request_coherent_read;
  logic                                  drs_take_any;

  assign alloc_fire = dec_trk_valid;
  assign alloc_entry = u_trk.alloc_index_a;
  assign request_ok = (dec_trk_req.status == STATUS_OK);
  assign request_wrback = (dec_trk_req.op == OP_WRBACK);
  assign request_write = (dec_trk_req.op == OP_WRNC) || request_wrback;
  assign request_key = {dec_trk_req.coherent, dec_trk_req.line_hash};
  assign request_coherent_read = dec_trk_req.coherent && request_ok &&
      ((dec_trk_req.op == OP_RDNC) || (dec_trk_req.op == OP_RDS) || (dec_trk_req.op == OP_RDE));
  assign request_filtered = request_coherent_read ||
      (dec_trk_req.coherent && request_ok && request_wrback);

  // Name the eviction entry by the allocation strobe, checked below against the SF_EVICT outcome
  // and the report to the filter
  assign evict_set = u_trk.evict_alloc_set_v;

  always_comb begin
    evict_entry = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (evict_set[entry]) begin
        evict_entry = LOCAL_W'(entry);
      end
    end
  end

  // Retire a coherent read after a DRS take, named by the retire strobe
  assign retired = u_trk.retire_set_e;
  assign evict_retired = shadow_valid_q & shadow_evict_q & bi_done_hit;
  assign private_read_done = read_done & ~shadow_coherent_read_q;

  // Free a private read when it wins its lane, named by the lane strobe and checked below
  assign lane_won = u_trk.lane_set_e;
  assign freed = (lane_won & shadow_lane_wait_q & ~shadow_write_q) | ndr_taken |
      (retired & shadow_coherent_read_q) | evict_retired;
  assign drs_take_any = (hport_trk_drs_take != '0);
  assign issue_fire = (trk_mport_valid & mport_trk_ready) != '0;
  assign issue_entry = trk_mport_req.entry[LOCAL_W-1:0];

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      answer_hit[entry] = answer && (answer_entry == LOCAL_W'(entry));
      wake_hit[entry]   = answer && answer_evict && (wake_entry == LOCAL_W'(entry));
    end
  end

  always_comb begin
    read_done  = '0;
    write_done = '0;
    done_twice = '0;
    for (int unsigned port = 0; port < NUM_MPORTS; port++) begin
      if (mport_trk_rd_done_valid[port]) begin
        done_twice[mport_trk_rd_done[port].entry[LOCAL_W-1:0]] |=
            read_done[mport_trk_rd_done[port].entry[LOCAL_W-1:0]];
        read_done[mport_trk_rd_done[port].entry[LOCAL_W-1:0]] = 1'b1;
      end
    end
    for (int unsigned port = 0; port < NUM_MPORTS; port++) begin
      if (mport_trk_wr_done_valid[port]) begin
        done_twice[mport_trk_wr_done[port].entry[LOCAL_W-1:0]] |=
            read_done[mport_trk_wr_done[port].entry[LOCAL_W-1:0]] ||
            write_done[mport_trk_wr_done[port].entry[LOCAL_W-1:0]];
        write_done[mport_trk_wr_done[port].entry[LOCAL_W-1:0]] = 1'b1;
      end
    end
  end

  // Map each NDR take to its entry by host and tag
  always_comb begin
    ndr_taken = '0;
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (hport_trk_ndr_take[host] && shadow_valid_q[entry] && !shadow_evict_q[entry] &&
            (shadow_host_q[entry] == HOST_W'(host)) &&
            (shadow_tag_q[entry] == trk_hport_ndr[host].tag)) begin
          ndr_taken[entry] = 1'b1;
        end
      end
    end
  end

  // Count the entries and the frees being reported
  logic [COUNT_SUM_W-1:0] valid_count;
  logic [COUNT_SUM_W-1:0] evict_count;
  logic [COUNT_SUM_W-1:0] reported_frees;

  always_comb begin
    valid_count = '0;
    evict_count = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      valid_count += COUNT_SUM_W'(shadow_valid_q[entry]);
      evict_count += COUNT_SUM_W'(shadow_valid_q[entry] && shadow_evict_q[entry]);
    end
    reported_frees = '0;
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      reported_frees += COUNT_SUM_W'(trk_qos_entry_free_count[host]);
    end
  end

  // Update the shadow
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid_q <= '0;
      shadow_handed_q <= '0;
      shadow_woken_q <= '0;
      shadow_done_q <= '0;
      shadow_lane_wait_q <= '0;
      shadow_older_q <= '0;
      shadow_evict_q <= '0;
      charged_q <= '0;
      evict_due_q <= 1'b0;
      evict_report_due_q <= 1'b0;
    end else begin
      charged_q <= charged_q + COUNT_SUM_W'(alloc_fire) - reported_frees;
      evict_due_q <= answer_open;
      evict_line_q <= filter_victim_line;
      evict_report_due_q <= (evict_set != '0);
      evict_report_entry_q <= evict_entry;
      shadow_woken_q <= shadow_woken_q | private_read_done | write_done | retired | evict_retired;
      shadow_done_q <= shadow_done_q | read_done | write_done;
      shadow_lane_wait_q <= (shadow_lane_wait_q | private_read_done | write_done) & ~lane_won;
      shadow_valid_q <= shadow_valid_q & ~freed;
      shadow_cleared_q <= shadow_cleared_q | (answer_hit & {ENTRIES{answer_proceed}}) |
          (bi_done_hit & ~shadow_evict_q) | wake_hit;
      shadow_bi_cleared_q <= shadow_bi_cleared_q | (bi_done_hit & ~shadow_evict_q);
      shadow_refused_q <= shadow_refused_q | (answer_hit & {ENTRIES{answer_refuse}});
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        shadow_older_q[entry] <= shadow_older_q[entry] & ~freed;
        // A take may carry any slot here, so it may hand over any finished read, even one
        // finishing in the take's cycle, because the tracker matches a take a cycle later
        if (drs_take_any && (shadow_done_q[entry] || read_done[entry])) begin
          shadow_taken_q[entry] <= 1'b1;
        end
      end
      if (issue_fire) begin
        shadow_handed_q[issue_entry] <= 1'b1;
      end

      // Open an eviction entry, older than a request allocated with it
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (evict_set[entry]) begin
          shadow_valid_q[entry] <= 1'b1;
          shadow_ok_q[entry] <= 1'b1;
          shadow_write_q[entry] <= 1'b0;
          shadow_wrback_q[entry] <= 1'b0;
          shadow_evict_q[entry] <= 1'b1;
          shadow_handed_q[entry] <= 1'b0;
          shadow_woken_q[entry] <= 1'b0;
          shadow_done_q[entry] <= 1'b0;
          shadow_coherent_read_q[entry] <= 1'b0;
          shadow_taken_q[entry] <= 1'b0;
          shadow_cleared_q[entry] <= 1'b0;
          shadow_bi_cleared_q[entry] <= 1'b0;
          shadow_refused_q[entry] <= 1'b0;
          shadow_op_q[entry] <= OP_EVICT;
          shadow_key_q[entry] <= {1'b1, hash_of_line(evict_line_q)};
          shadow_older_q[entry] <= shadow_valid_q & ~freed;
        end
      end

      if (alloc_fire) begin
        shadow_valid_q[alloc_entry] <= 1'b1;
        shadow_ok_q[alloc_entry] <= request_ok;
        shadow_write_q[alloc_entry] <= request_write;
        shadow_wrback_q[alloc_entry] <= request_wrback;
        shadow_evict_q[alloc_entry] <= 1'b0;
        shadow_handed_q[alloc_entry] <= 1'b0;
        shadow_woken_q[alloc_entry] <= !request_ok;
        shadow_done_q[alloc_entry] <= 1'b0;
        shadow_coherent_read_q[alloc_entry] <= request_coherent_read;
        shadow_taken_q[alloc_entry] <= 1'b0;
        shadow_cleared_q[alloc_entry] <= !request_filtered;
        shadow_bi_cleared_q[alloc_entry] <= 1'b0;
        shadow_refused_q[alloc_entry] <= 1'b0;
        shadow_host_q[alloc_entry] <= dec_trk_req.host;
        shadow_tag_q[alloc_entry] <= dec_trk_req.tag;
        shadow_op_q[alloc_entry] <= dec_trk_req.op;
        shadow_key_q[alloc_entry] <= request_key;
        shadow_older_q[alloc_entry] <= (shadow_valid_q & ~freed) | evict_set;
      end
    end
  end

  // Keep the entries held by each eviction
  // An SF_EVICT holds every coherent read of its victim's hash that has not passed the filter,
  // other than its requester, and every one allocated while the eviction lives. The hold starts
  // two cycles after the outcome, because the tracker registers the outcome and then the hold,
  // and ends in the cycle after the eviction's sf_trk_bi_done.
  logic [EVICT_RESERVE-1:0]              hold_due_q;
  logic [EVICT_RESERVE-1:0][ENTRIES-1:0] record_hold_q;
  logic [EVICT_RESERVE-1:0]              record_release;
  logic [EVICT_RESERVE-1:0][ENTRIES-1:0] record_match;
  logic [EVICT_RESERVE-1:0][ENTRIES-1:0] record_alloc;
  logic [      ENTRIES-1:0]              alloc_hit;
  logic [      ENTRIES-1:0]              read_passed;
  logic [      ENTRIES-1:0]              held;

  assign read_passed = shadow_cleared_q | bi_wait_q;

  always_comb begin
    held = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      alloc_hit[entry] = alloc_fire && (alloc_entry == LOCAL_W'(entry));
    end
    for (int unsigned record = 0; record < EVICT_RESERVE; record++) begin
      record_release[record] = ((record_state_q[record] == RECORD_EXECUTED) ||
                                execute_here[record]) && bi_done_hit[record_evict_q[record]];
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        record_match[record][entry] = shadow_valid_q[entry] && shadow_coherent_read_q[entry] &&
            !read_passed[entry] && (record_requester_q[record] != LOCAL_W'(entry)) &&
            (shadow_key_q[entry] == {1'b1, hash_of_line(record_line_q[record])});
        record_alloc[record][entry] = alloc_hit[entry] && request_coherent_read &&
            (request_key == {1'b1, hash_of_line(record_line_q[record])}) &&
            (record_state_q[record] != RECORD_FREE) && !record_release[record];
      end
      held |= record_hold_q[record];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_due_q <= '0;
      record_hold_q <= '0;
    end else begin
      hold_due_q <= open_here;
      for (int unsigned record = 0; record < EVICT_RESERVE; record++) begin
        if (record_release[record]) begin
          record_hold_q[record] <= '0;
        end else begin
          record_hold_q[record] <= (record_hold_q[record] & ~alloc_hit) | record_alloc[record] |
              (record_match[record] & {ENTRIES{hold_due_q[record]}});
        end
      end
    end
  end

  // Mark a held read in the read lookup register, and one that left it untransferred
  logic [ENTRIES-1:0] read_register;
  logic [ENTRIES-1:0] register_held_q;
  logic [ENTRIES-1:0] register_left_q;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      read_register[entry] = u_trk.u_lookup.read_valid_l &&
          (u_trk.u_lookup.read_lookup_l.entry[LOCAL_W-1:0] == LOCAL_W'(entry));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      register_held_q <= '0;
      register_left_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (alloc_hit[entry] || (lookup_fire && (lookup_entry == LOCAL_W'(entry)))) begin
          register_held_q[entry] <= 1'b0;
          register_left_q[entry] <= 1'b0;
        end else begin
          if (held[entry] && read_register[entry]) begin
            register_held_q[entry] <= 1'b1;
          end
          if (register_held_q[entry] && !read_register[entry]) begin
            register_left_q[entry] <= 1'b1;
          end
        end
      end
    end
  end

  // Constrain the environment
  logic tag_in_use;

  always_comb begin
    tag_in_use = 1'b0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      tag_in_use |= shadow_valid_q[entry] && !shadow_evict_q[entry] &&
          (shadow_host_q[entry] == dec_trk_req.host) && (shadow_tag_q[entry] == dec_trk_req.tag);
    end
  end

  always_comb begin
    if (!rst_n) begin
      assume (!dec_trk_valid);
      assume (mport_trk_rd_done_valid == '0);
      assume (mport_trk_wr_done_valid == '0);
      assume (hport_trk_ndr_take == '0);
      assume (!filter_bi_done_valid);
    end else begin
      // Grant only outside the eviction reserve, on the slot numbered as its entry, and with a tag
      // not in use
      if (dec_trk_valid) begin
        assume (charged_q < COUNT_SUM_W'(ENTRIES - EVICT_RESERVE));
        assume (32'(dec_trk_req.host) < NUM_HOSTS);
        assume (!tag_in_use);
        assume (32'(dec_trk_req.mport) < NUM_MPORTS);
        assume (dec_trk_req.line_hash[LINE_HASH_W-1:1] == '0);
        assume (dec_trk_req.tag[TAG_W-1:2] == '0);
        assume (dec_trk_req.mem_line == '0);
        assume (dec_trk_req.dpa_line[DPA_LINE_W-1:1] == '0);
        assume (dec_trk_req.block == '0);
        assume (dec_trk_req.slot == SLOT_IDX_W'(alloc_entry));
        assume (dec_trk_req.op inside {OP_RDNC, OP_RDS, OP_RDE, OP_WRNC, OP_WRBACK} || !request_ok);
      end

      // Complete only issued entries, each once
      for (int unsigned port = 0; port < NUM_MPORTS; port++) begin
        if (mport_trk_rd_done_valid[port]) begin
          assume (mport_trk_rd_done[port].entry[TRK_IDX_W-1:LOCAL_W] == '0);
        end
        if (mport_trk_wr_done_valid[port]) begin
          assume (mport_trk_wr_done[port].entry[TRK_IDX_W-1:LOCAL_W] == '0);
        end
      end
      assume (done_twice == '0);
      assume ((read_done & ~(shadow_valid_q & shadow_handed_q & ~shadow_write_q & ~shadow_done_q))
              == '0);
      assume ((write_done & ~(shadow_valid_q & shadow_handed_q & shadow_write_q & ~shadow_done_q))
              == '0);

      // Take only offered responses
      assume ((hport_trk_ndr_take & ~trk_hport_ndr_valid) == '0);

      // Take only the line of a finished read, whose slot is not given out again in the take's cycle
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        if (hport_trk_drs_take[host]) begin
          assume (hport_trk_drs_slot[host][SLOT_IDX_W-1:LOCAL_W] == '0);
          assume (shadow_done_q[hport_trk_drs_slot[host][LOCAL_W-1:0]] ||
                  read_done[hport_trk_drs_slot[host][LOCAL_W-1:0]]);
          assume (!alloc_fire || (alloc_entry != hport_trk_drs_slot[host][LOCAL_W-1:0]));
        end
      end

      // Accept a lookup only with room in the filter pipeline
      assume (!lookup_fire || answer || (queue_count_q < QUEUE_W'(QUEUE_DEPTH)));

      // Answer each operation with an outcome that the filter can give it
      if (answer) begin
        if (answer_evict) begin
          assume (filter_outcome == SF_WAIT_BI);
        end else if (answer_op == OP_WRBACK) begin
          assume (filter_outcome inside {SF_PROCEED, SF_REFUSE});
        end else if (answer_line_marked) begin
          assume (filter_outcome == SF_RETRY);
        end else if (answer_op == OP_RDNC) begin
          assume ((filter_outcome inside {SF_PROCEED, SF_WAIT_BI}) ||
                  ((filter_outcome == SF_RETRY) && record_marked));
        end else begin
          assume ((filter_outcome inside {SF_PROCEED, SF_WAIT_BI}) ||
                  ((filter_outcome == SF_RETRY) && record_busy) ||
                  ((filter_outcome == SF_EVICT) && open_found));
        end
      end

      // Pick a victim line apart from the requester's line and from every live eviction
      if (answer_open) begin
        assume (filter_victim_line[DPA_LINE_W-1:1] == '0);
        assume (filter_victim_line != queue_line_q[0]);
        assume (!victim_clash);
      end

      // Report back-invalidate completion once, to an entry that waits for it
      if (filter_bi_done_valid) begin
        assume (filter_bi_done_entry[TRK_IDX_W-1:LOCAL_W] == '0);
        assume (bi_wait_q[bi_done_entry] || (answer_wait_bi && (answer_entry == bi_done_entry)));
      end
    end
  end

  // Find older entries of the issuing entry's line that have not woken
  logic [ENTRIES-1:0] older_same;
  logic [ENTRIES-1:0] older_unwoken;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      older_same[entry] = shadow_older_q[issue_entry][entry] && shadow_valid_q[entry] &&
          shadow_ok_q[entry] && (shadow_key_q[entry] == shadow_key_q[issue_entry]);
      older_unwoken[entry] = older_same[entry] && !shadow_woken_q[entry];
    end
  end

  // Same-line order
  always_comb begin
    if (rst_n) begin
      assert (!issue_fire || shadow_wrback_q[issue_entry] || (older_unwoken == '0));
    end
  end

  // Link each request behind at most one tail, put a WrBack in front of at most one unissued
  // entry, and send every wake to an entry that waits for it
  logic [ENTRIES-1:0] tail_match;
  logic [ENTRIES-1:0] wrback_front;
  logic [ENTRIES-1:0] link_clear;

  assign tail_match = u_trk.u_order.tail_c &
      {ENTRIES{u_trk.u_order.alloc_valid_c && !u_trk.u_order.alloc_wrback_c}};
  assign wrback_front = u_trk.u_order.wrback_front_c &
      {ENTRIES{u_trk.u_order.alloc_valid_c && u_trk.u_order.alloc_wrback_c}};
  assign link_clear = u_trk.link_clear_b;

  always_comb begin
    if (rst_n) begin
      assert ((tail_match & (tail_match - 1'b1)) == '0);
      assert ((wrback_front & (wrback_front - 1'b1)) == '0);
      assert ((link_clear & ~u_trk.entry_link) == '0);
      assert ((link_clear & ~shadow_valid_q) == '0);
      assert ((u_trk.succ_set_c & u_trk.entry_succ_valid) == '0);
    end
  end

  // Coherent reads retire only after a DRS take, refused WrBacks after their outcome
  always_comb begin
    if (rst_n) begin
      assert ((retired & ~(shadow_coherent_read_q & shadow_taken_q) & ~shadow_refused_q) == '0);
    end
  end

  // Win a lane only with an event waiting. A waiting entry stays valid and unwoken, so a
  // same-line request allocated meanwhile still counts it, and a write offers its NDR only
  // after its win.
  logic [ENTRIES-1:0] lane_queued;
  logic lane_shared;

  assign lane_queued = shadow_lane_wait_q & ~lane_won;

  always_comb begin
    lane_shared = 1'b0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      for (int unsigned other = 0; other < ENTRIES; other++) begin
        if ((entry != other) && ((entry % LANES) == (other % LANES))) begin
          lane_shared |= lane_won[entry] && lane_queued[other];
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert ((lane_won & ~shadow_lane_wait_q &
               ~((shadow_coherent_read_q & shadow_taken_q) | shadow_refused_q)) == '0);
      assert ((shadow_lane_wait_q & ~(shadow_valid_q & shadow_done_q)) == '0);
      assert ((shadow_lane_wait_q & u_trk.entry_woken) == '0);
      assert ((ndr_taken & shadow_lane_wait_q) == '0);
    end
  end

  // Issue only what the filter cleared, and never an eviction
  always_comb begin
    if (rst_n) begin
      assert (!issue_fire || (shadow_valid_q[issue_entry] && shadow_cleared_q[issue_entry] &&
                              !shadow_evict_q[issue_entry]));
    end
  end

  // Look up only a waiting entry, once per outcome, with its own operation
  always_comb begin
    if (rst_n && lookup_fire) begin
      assert (trk_sf_lookup.entry[TRK_IDX_W-1:LOCAL_W] == '0);
      assert (shadow_valid_q[lookup_entry] && !queued[lookup_entry] && !bi_wait_q[lookup_entry] &&
              !wake_wait_q[lookup_entry] && !shadow_cleared_q[lookup_entry]);
      assert (trk_sf_lookup.op == shadow_op_q[lookup_entry]);
      if (shadow_evict_q[lookup_entry]) begin
        assert (lookup_record_found);
        assert (trk_sf_lookup.dpa_line == lookup_record_line);
      end else begin
        assert (trk_sf_lookup.host == shadow_host_q[lookup_entry]);
        assert (shadow_coherent_read_q[lookup_entry] || shadow_wrback_q[lookup_entry]);
      end
    end
  end

  // Transfer a read only for an entry that no eviction holds
  always_comb begin
    if (rst_n && lookup_fire && lookup_read) begin
      assert (!held[lookup_entry]);
    end
  end

  // Take an eviction entry in the cycle after each SF_EVICT and report it in the next
  always_comb begin
    if (rst_n) begin
      assert ((evict_set != '0) == evict_due_q);
      assert ((evict_set & (evict_set - 1'b1)) == '0);
      assert ((evict_set & shadow_valid_q & ~freed) == '0);
      assert (trk_sf_evict_valid == evict_report_due_q);
      assert (!trk_sf_evict_valid || arm_found);
      assert (!trk_sf_evict_valid ||
              (trk_sf_evict_entry == {{(TRK_IDX_W - LOCAL_W) {1'b0}}, evict_report_entry_q}));
    end
  end

  // Entries never lost or allocated twice
  always_comb begin
    if (rst_n) begin
      assert (!alloc_fire || !shadow_valid_q[alloc_entry]);
      assert (u_trk.entry_valid == shadow_valid_q);
      assert (charged_q == valid_count - evict_count + reported_frees);
      assert (COUNT_SUM_W'(trk_qos_occupancy) == valid_count);
    end
  end

  // Reach the interesting cases
  always_comb begin
    if (rst_n) begin
      cover (issue_fire && !shadow_wrback_q[issue_entry] && (older_same != '0));
      cover (issue_fire && shadow_wrback_q[issue_entry] && (older_unwoken != '0));
      cover (alloc_fire && (valid_count == COUNT_SUM_W'(ENTRIES - 1 - EVICT_RESERVE)));
      cover (issue_fire && shadow_coherent_read_q[issue_entry]);
      cover (retired != '0);
      cover ((reported_frees != '0) && (valid_count == COUNT_SUM_W'(ENTRIES - 1 - EVICT_RESERVE)));
      cover (lookup_fire && (trk_sf_lookup.op == OP_EVICT));
      cover (issue_fire && shadow_coherent_read_q[issue_entry] && shadow_bi_cleared_q[issue_entry]);
      cover ((ndr_taken & shadow_refused_q) != '0);
      cover (lane_shared);
      cover (alloc_fire && (lane_queued != '0) && (shadow_key_q[0] == request_key) &&
             lane_queued[0]);
      cover (lookup_fire && lookup_read && register_held_q[lookup_entry] && !held[lookup_entry]);
      cover (lookup_fire && lookup_read && register_left_q[lookup_entry] && !held[lookup_entry]);
    end
  end

endmodule
