// Snoop filter inclusion checker

module slv_sf_inclusion_chk
  import slv_pkg::*;
#(
    parameter  int unsigned PIPE        = 0,
    parameter  int unsigned NUM_HOSTS   = 8,
    parameter  int unsigned BIT_ENTRIES = 16,
    parameter  int unsigned TRK_ENTRIES = 128,
    parameter  int unsigned BLOCK_SHIFT = 28,
    parameter  int unsigned RECORDS     = 64,
    localparam int unsigned LOCAL_W     = (TRK_ENTRIES > 1) ? $clog2(TRK_ENTRIES) : 1
) (
    input logic clk,
    input logic rst_n,

    // Lookups and outcomes
    input logic                 trk_sf_lookup_valid,
    input sf_lookup_t           trk_sf_lookup,
    input logic                 sf_trk_read_ready,
    input logic                 sf_trk_wrback_ready,
    input logic                 sf_trk_result_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The victim line is not needed to follow the holders.
    input sf_result_t           sf_trk_result,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                 sf_trk_bi_done_valid,
    input logic [TRK_IDX_W-1:0] sf_trk_bi_done_entry,

    // Back-invalidates
    input bisnp_msg_t [NUM_HOSTS-1:0]                      sf_hport_bisnp,
    input logic       [NUM_HOSTS-1:0]                      hport_sf_bisnp_take,
    input logic       [NUM_HOSTS-1:0]                      hport_sf_birsp_valid,
    input logic       [NUM_HOSTS-1:0][          TAG_W-1:0] hport_sf_birsp_tag,
    input range_t     [NUM_HOSTS-1:0][RANGES_PER_HOST-1:0] csr_sf_range,
    input logic       [NUM_HOSTS-1:0]                      hport_sf_reset_active
);

  localparam int unsigned OFFSET_W = BLOCK_SHIFT - LINE_SHIFT;
  localparam int unsigned TABLE_W = (BIT_ENTRIES > 1) ? $clog2(BIT_ENTRIES) : 1;
  localparam int unsigned RECORD_W = (RECORDS > 1) ? $clog2(RECORDS) : 1;

  typedef enum logic [2:0] {
    STATE_IDLE   = 3'd0,
    STATE_LOOKED = 3'd1,
    STATE_BI     = 3'd2,
    STATE_WAKE   = 3'd3
  } state_e;

  default clocking @(posedge clk);
  endclocking

  // Waive the mixed reset use, because the assertions only sample rst_n.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // Lookups of this half, by local tracker index
  state_e [TRK_ENTRIES-1:0]                  entry_state_q;
  logic   [TRK_ENTRIES-1:0][     HOST_W-1:0] entry_host_q;
  op_e    [TRK_ENTRIES-1:0]                  entry_op_q;
  logic   [TRK_ENTRIES-1:0][ DPA_LINE_W-1:0] entry_line_q;

  // Lines that some host may hold, with the hosts that may hold and own them
  logic [RECORDS-1:0]                 record_valid_q;
  logic [RECORDS-1:0][DPA_LINE_W-1:0] record_line_q;
  logic [RECORDS-1:0][ NUM_HOSTS-1:0] record_hold_q;
  logic [RECORDS-1:0][ NUM_HOSTS-1:0] record_own_q;

  // BIInvs taken by the host ports and not yet answered
  logic [NUM_HOSTS-1:0][BIT_ENTRIES-1:0]                 snoop_pending_q;
  logic [NUM_HOSTS-1:0][BIT_ENTRIES-1:0][DPA_LINE_W-1:0] snoop_line_q;

  logic [NUM_HOSTS-1:0] reset_active_q;

  function automatic logic entry_in_half(input logic [TRK_IDX_W-1:0] entry);
    logic [TRK_IDX_W-1:0] local_mask;
    local_mask = TRK_IDX_W'((1 << LOCAL_W) - 1);
    return (entry[TRK_IDX_W-1] == PIPE[0]) && ((entry & ~local_mask & ~(TRK_IDX_W'(1) << (TRK_IDX_W - 1))) == '0);
  endfunction

  // Decode the lookup, outcome and completion
  logic                  lookup_fire;
  logic [   LOCAL_W-1:0] lookup_entry;
  logic                  result_expected;
  logic [   LOCAL_W-1:0] result_entry;
  logic                  result_read;
  logic                  result_wrback;
  logic                  result_evict;
  logic                  done_expected;
  logic [   LOCAL_W-1:0] done_entry;
  logic [   LOCAL_W-1:0] wake_entry;
  logic                  wake_expected;

  assign lookup_fire = trk_sf_lookup_valid &&
      ((trk_sf_lookup.op inside {OP_WRBACK, OP_EVICT}) ? sf_trk_wrback_ready : sf_trk_read_ready);
  assign lookup_entry = trk_sf_lookup.entry[LOCAL_W-1:0];
  assign result_entry = sf_trk_result.entry[LOCAL_W-1:0];
  assign result_expected = entry_in_half(sf_trk_result.entry) &&
      (entry_state_q[result_entry] == STATE_LOOKED);
  assign result_read = sf_trk_result_valid && result_expected &&
      (entry_op_q[result_entry] inside {OP_RDNC, OP_RDS, OP_RDE});
  assign result_wrback = sf_trk_result_valid && result_expected &&
      (entry_op_q[result_entry] == OP_WRBACK);
  assign result_evict = sf_trk_result_valid && result_expected &&
      (entry_op_q[result_entry] == OP_EVICT);
  assign done_entry = sf_trk_bi_done_entry[LOCAL_W-1:0];
  assign done_expected = entry_in_half(sf_trk_bi_done_entry) &&
      (entry_state_q[done_entry] == STATE_BI);
  assign wake_entry = sf_trk_result.wake_entry[LOCAL_W-1:0];
  assign wake_expected = entry_in_half(sf_trk_result.wake_entry) &&
      (entry_state_q[wake_entry] == STATE_WAKE);

  // Translate each BIInv back to its device line through the host's ranges
  logic [NUM_HOSTS-1:0]                 snoop_decoded;
  logic [NUM_HOSTS-1:0][DPA_LINE_W-1:0] snoop_line;
  logic [NUM_HOSTS-1:0][   TABLE_W-1:0] snoop_index;
  logic [NUM_HOSTS-1:0]                 snoop_tag_ok;

  always_comb begin
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      logic [HPA_BLOCK_W-1:0] hpa_block;
      hpa_block = HPA_BLOCK_W'(sf_hport_bisnp[host].addr >> OFFSET_W);
      snoop_decoded[host] = 1'b0;
      snoop_line[host] = '0;
      for (int unsigned range = 0; range < RANGES_PER_HOST; range++) begin
        if (!snoop_decoded[host] && csr_sf_range[host][range].enable &&
            (hpa_block >= csr_sf_range[host][range].hpa_base) &&
            (hpa_block <= csr_sf_range[host][range].hpa_limit)) begin
          snoop_decoded[host] = 1'b1;
          snoop_line[host] = (DPA_LINE_W'(csr_sf_range[host][range].dpa_base +
              BLOCK_IDX_W'(hpa_block - csr_sf_range[host][range].hpa_base)) << OFFSET_W) |
              DPA_LINE_W'(sf_hport_bisnp[host].addr[OFFSET_W-1:0]);
        end
      end
      snoop_index[host] = TABLE_W'(sf_hport_bisnp[host].tag[BI_LOCAL_W-1:0]);
      snoop_tag_ok[host] = (sf_hport_bisnp[host].tag[TAG_W-1:BI_IDX_W] == '0) &&
          (sf_hport_bisnp[host].tag[BI_LOCAL_W] == PIPE[0]) &&
          (32'(sf_hport_bisnp[host].tag[BI_LOCAL_W-1:0]) < BIT_ENTRIES);
    end
  end

  function automatic logic [NUM_HOSTS-1:0] host_bit(input logic [HOST_W-1:0] host);
    logic [NUM_HOSTS-1:0] mask;
    for (int unsigned index = 0; index < NUM_HOSTS; index++) begin
      mask[index] = (HOST_W'(index) == host);
    end
    return mask;
  endfunction

  // Find the record of a line
  function automatic logic record_find(input logic [DPA_LINE_W-1:0] line,
                                       input logic [RECORDS-1:0] valid,
                                       input logic [RECORDS-1:0][DPA_LINE_W-1:0] lines,
                                       output logic [RECORD_W-1:0] index);
    logic found;
    found = 1'b0;
    index = '0;
    for (int unsigned record = 0; record < RECORDS; record++) begin
      if (!found && valid[record] && (lines[record] == line)) begin
        found = 1'b1;
        index = RECORD_W'(record);
      end
    end
    return found;
  endfunction

  // Apply this cycle's BIAcks, accepted WrBacks and port resets, then check and apply grants
  logic [RECORDS-1:0]                 record_valid_next;
  logic [RECORDS-1:0][DPA_LINE_W-1:0] record_line_next;
  logic [RECORDS-1:0][ NUM_HOSTS-1:0] record_hold_next;
  logic [RECORDS-1:0][ NUM_HOSTS-1:0] record_own_next;
  logic                               grant_proceed;
  logic                               grant_done;
  logic                               grant_wake;
  logic                               conflict_proceed;
  logic                               conflict_done;
  logic                               conflict_wake;
  logic                               record_overflow;
  logic [NUM_HOSTS-1:0]               snoop_twice;
  logic [NUM_HOSTS-1:0]               snoop_requester;

  assign grant_proceed = result_read && (sf_trk_result.outcome == SF_PROCEED);
  assign grant_done = sf_trk_bi_done_valid && done_expected && (entry_op_q[done_entry] != OP_EVICT);
  assign grant_wake = result_evict && sf_trk_result.wake_valid && wake_expected;

  function automatic logic grant_conflict(input logic [HOST_W-1:0] requester, input op_e op,
                                          input logic [NUM_HOSTS-1:0] hold,
                                          input logic [NUM_HOSTS-1:0] own);
    logic found;
    found = 1'b0;
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      if (HOST_W'(host) != requester) begin
        found |= hold[host] && ((op == OP_RDE) || own[host]);
      end
    end
    return found;
  endfunction

  always_comb begin
    logic [RECORD_W-1:0] index;
    record_valid_next = record_valid_q;
    record_line_next = record_line_q;
    record_hold_next = record_hold_q;
    record_own_next = record_own_q;
    conflict_proceed = 1'b0;
    conflict_done = 1'b0;
    conflict_wake = 1'b0;
    record_overflow = 1'b0;

    // Drop holders that answered, wrote back or were reset
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      if (hport_sf_birsp_valid[host] &&
          snoop_pending_q[host][TABLE_W'(hport_sf_birsp_tag[host][BI_LOCAL_W-1:0])] &&
          record_find(snoop_line_q[host][TABLE_W'(hport_sf_birsp_tag[host][BI_LOCAL_W-1:0])],
                      record_valid_next, record_line_next, index)) begin
        record_hold_next[index][host] = 1'b0;
        record_own_next[index][host]  = 1'b0;
      end
      if (hport_sf_reset_active[host] && !reset_active_q[host]) begin
        for (int unsigned record = 0; record < RECORDS; record++) begin
          record_hold_next[record][host] = 1'b0;
          record_own_next[record][host]  = 1'b0;
        end
      end
    end
    if (result_wrback && (sf_trk_result.outcome == SF_PROCEED) &&
        record_find(entry_line_q[result_entry], record_valid_next, record_line_next, index)) begin
      record_hold_next[index] &= ~host_bit(entry_host_q[result_entry]);
      record_own_next[index]  &= ~host_bit(entry_host_q[result_entry]);
    end
    for (int unsigned record = 0; record < RECORDS; record++) begin
      record_valid_next[record] = record_hold_next[record] != '0;
    end

    // Check every grant against the other holders
    if (grant_proceed && record_find(entry_line_q[result_entry], record_valid_next,
                                     record_line_next, index)) begin
      conflict_proceed = grant_conflict(entry_host_q[result_entry], entry_op_q[result_entry],
                                        record_hold_next[index], record_own_next[index]);
    end
    if (grant_done && record_find(entry_line_q[done_entry], record_valid_next,
                                  record_line_next, index)) begin
      conflict_done = grant_conflict(entry_host_q[done_entry], entry_op_q[done_entry],
                                     record_hold_next[index], record_own_next[index]);
    end
    if (grant_wake && record_find(entry_line_q[wake_entry], record_valid_next,
                                  record_line_next, index)) begin
      conflict_wake = grant_conflict(entry_host_q[wake_entry], entry_op_q[wake_entry],
                                     record_hold_next[index], record_own_next[index]);
    end

    // Give each granted requester its copy, in a new record if the line has none
    for (int unsigned grant = 0; grant < 3; grant++) begin
      logic [LOCAL_W-1:0] entry;
      logic               active;
      logic               found;
      case (grant)
        0: begin
          active = grant_proceed;
          entry  = result_entry;
        end
        1: begin
          active = grant_done;
          entry  = done_entry;
        end
        default: begin
          active = grant_wake;
          entry  = wake_entry;
        end
      endcase
      if (active && (entry_op_q[entry] inside {OP_RDS, OP_RDE})) begin
        found = record_find(entry_line_q[entry], record_valid_next, record_line_next, index);
        if (!found) begin
          for (int record = RECORDS - 1; record >= 0; record--) begin
            if (!record_valid_next[record]) begin
              found = 1'b1;
              index = RECORD_W'(record);
            end
          end
          if (found) begin
            record_valid_next[index] = 1'b1;
            record_line_next[index]  = entry_line_q[entry];
            record_hold_next[index]  = '0;
            record_own_next[index]   = '0;
          end
        end
        if (found) begin
          record_hold_next[index] |= host_bit(entry_host_q[entry]);
          if (entry_op_q[entry] == OP_RDE) begin
            record_own_next[index] |= host_bit(entry_host_q[entry]);
          end else begin
            record_own_next[index] &= ~host_bit(entry_host_q[entry]);
          end
        end
        record_overflow |= !found;
      end
    end
  end

  // Check each BIInv against the pending ones and the reads in progress
  always_comb begin
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      snoop_twice[host] = snoop_pending_q[host][snoop_index[host]];
      for (int unsigned index = 0; index < BIT_ENTRIES; index++) begin
        snoop_twice[host] |= snoop_pending_q[host][index] &&
            (snoop_line_q[host][index] == snoop_line[host]);
      end
      snoop_requester[host] = 1'b0;
      for (int unsigned entry = 0; entry < TRK_ENTRIES; entry++) begin
        snoop_requester[host] |= (entry_state_q[entry] inside {STATE_LOOKED, STATE_BI, STATE_WAKE}) &&
            (entry_op_q[entry] inside {OP_RDNC, OP_RDS, OP_RDE}) &&
            (entry_host_q[entry] == HOST_W'(host)) && (entry_line_q[entry] == snoop_line[host]);
      end
    end
  end

  // Find owners that share a line while no back-invalidate of it is waiting
  logic [RECORDS-1:0] owner_shared;

  always_comb begin
    for (int unsigned record = 0; record < RECORDS; record++) begin
      logic line_waiting;
      logic owned;
      line_waiting = 1'b0;
      for (int unsigned entry = 0; entry < TRK_ENTRIES; entry++) begin
        line_waiting |= (entry_state_q[entry] == STATE_BI) &&
            (entry_line_q[entry] == record_line_q[record]);
      end
      owned = record_own_q[record] != '0;
      owner_shared[record] = record_valid_q[record] && !line_waiting && owned &&
          ((record_hold_q[record] & ~record_own_q[record]) != '0 ||
           !$onehot(record_own_q[record]));
    end
  end

  // Update the model
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_state_q   <= {TRK_ENTRIES{STATE_IDLE}};
      record_valid_q  <= '0;
      record_hold_q   <= '0;
      record_own_q    <= '0;
      snoop_pending_q <= '0;
      reset_active_q  <= '0;
    end else begin
      reset_active_q <= hport_sf_reset_active;
      record_valid_q <= record_valid_next;
      record_line_q  <= record_line_next;
      record_hold_q  <= record_hold_next;
      record_own_q   <= record_own_next;

      if (lookup_fire) begin
        entry_state_q[lookup_entry] <= STATE_LOOKED;
        entry_host_q[lookup_entry]  <= trk_sf_lookup.host;
        entry_op_q[lookup_entry]    <= trk_sf_lookup.op;
        entry_line_q[lookup_entry]  <= trk_sf_lookup.dpa_line;
      end
      if (sf_trk_result_valid && result_expected) begin
        case (sf_trk_result.outcome)
          SF_WAIT_BI: entry_state_q[result_entry] <= STATE_BI;
          SF_EVICT:   entry_state_q[result_entry] <= STATE_WAKE;
          default:    entry_state_q[result_entry] <= STATE_IDLE;
        endcase
      end
      if (grant_wake) entry_state_q[wake_entry] <= STATE_IDLE;
      if (sf_trk_bi_done_valid && done_expected) entry_state_q[done_entry] <= STATE_IDLE;

      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        if (hport_sf_birsp_valid[host]) begin
          snoop_pending_q[host][TABLE_W'(hport_sf_birsp_tag[host][BI_LOCAL_W-1:0])] <= 1'b0;
        end
        if (hport_sf_bisnp_take[host]) begin
          snoop_pending_q[host][snoop_index[host]] <= 1'b1;
          snoop_line_q[host][snoop_index[host]]    <= snoop_line[host];
        end
      end
    end
  end

  // Outcomes and completions belong to lookups
  result_for_lookup :
  assert property (sf_trk_result_valid |-> result_expected)
  else $error("outcome for entry %0h, which has no lookup in flight", sf_trk_result.entry);

  wake_for_requester :
  assert property (sf_trk_result_valid && sf_trk_result.wake_valid |->
                   result_evict && wake_expected)
  else $error("wake of entry %0h, which waits for no eviction", sf_trk_result.wake_entry);

  bi_done_for_waiter :
  assert property (sf_trk_bi_done_valid |-> done_expected)
  else $error("bi_done for entry %0h, which waits for no back-invalidate", sf_trk_bi_done_entry);

  // A read is granted only once every conflicting holder has answered its BIInv
  proceed_without_holder :
  assert property (grant_proceed |-> !conflict_proceed)
  else $error("entry %0h proceeds on line %0h while another host holds it",
              sf_trk_result.entry, entry_line_q[result_entry]);

  bi_done_without_holder :
  assert property (grant_done |-> !conflict_done)
  else $error("bi_done for entry %0h on line %0h while another host holds it",
              sf_trk_bi_done_entry, entry_line_q[done_entry]);

  wake_without_holder :
  assert property (grant_wake |-> !conflict_wake)
  else $error("entry %0h woken on line %0h while another host holds it",
              sf_trk_result.wake_entry, entry_line_q[wake_entry]);

  owner_alone :
  assert property (owner_shared == '0)
  else $error("an owned line has a second holder with no back-invalidate waiting, records %h",
              owner_shared);

  // BIInvs decode, go once per host and line, and never to a read's own requester
  biinv_decodes :
  assert property ((hport_sf_bisnp_take & ~(snoop_decoded & snoop_tag_ok)) == '0)
  else $error("BIInv outside the host's ranges or with a bad tag, hosts %b", hport_sf_bisnp_take);

  biinv_once :
  assert property ((hport_sf_bisnp_take & snoop_twice) == '0)
  else $error("second BIInv for a line or tag still pending, hosts %b", hport_sf_bisnp_take);

  biinv_not_requester :
  assert property ((hport_sf_bisnp_take & snoop_requester) == '0)
  else $error("BIInv to a host whose read of the line is in progress, hosts %b",
              hport_sf_bisnp_take);

  records_fit :
  assert property (!record_overflow)
  else $error("more than %0d lines held, raise RECORDS", RECORDS);

endmodule
