// Snoop filter inclusion checker

module slv_sf_inclusion_chk
  import slv_pkg::*;
#(
    parameter  int unsigned PIPE        = 0,
    parameter  int unsigned NUM_HOSTS   = 8,
    parameter  int unsigned BIT_ENTRIES = 16,
    parameter  int unsigned TRK_ENTRIES = 128,
    parameter  int unsigned BLOCK_SHIFT = 28,
    localparam int unsigned LOCAL_W     = (TRK_ENTRIES > 1) ? $clog2(TRK_ENTRIES) : 1
) (
    input logic clk,
    input logic rst_n,

    // Lookups and outcomes
    input logic                       trk_sf_lookup_valid,
    input sf_lookup_t                 trk_sf_lookup,
    input logic                       sf_trk_read_ready,
    input logic                       sf_trk_wrback_ready,
    input logic                       sf_trk_result_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The victim line is not needed to follow the holders.
    input sf_result_t                 sf_trk_result,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       sf_trk_bi_done_valid,
    input logic       [TRK_IDX_W-1:0] sf_trk_bi_done_entry,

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

  typedef enum logic [2:0] {
    STATE_IDLE   = 3'd0,
    STATE_LOOKED = 3'd1,
    STATE_BI     = 3'd2,
    STATE_WAKE   = 3'd3
  } state_e;

  typedef logic [NUM_HOSTS-1:0] hosts_t;
  typedef logic [DPA_LINE_W-1:0] line_t;

  default clocking @(posedge clk);
  endclocking

  // Waive the mixed reset use, because the assertions only sample rst_n.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // Lookups of this half, by local tracker index
  state_e [TRK_ENTRIES-1:0]                                  entry_state_q;
  logic   [TRK_ENTRIES-1:0][     HOST_W-1:0]                 entry_host_q;
  op_e    [TRK_ENTRIES-1:0]                                  entry_op_q;
  logic   [TRK_ENTRIES-1:0][ DPA_LINE_W-1:0]                 entry_line_q;

  // BIInvs taken by the host ports and not yet answered
  logic   [  NUM_HOSTS-1:0][BIT_ENTRIES-1:0]                 snoop_pending_q;
  logic   [  NUM_HOSTS-1:0][BIT_ENTRIES-1:0][DPA_LINE_W-1:0] snoop_line_q;

  logic   [  NUM_HOSTS-1:0]                                  reset_active_q;

  function automatic logic entry_in_half(input logic [TRK_IDX_W-1:0] entry);
    logic [TRK_IDX_W-1:0] rebuilt;
    rebuilt = TRK_IDX_W'(entry[LOCAL_W-1:0]);
    rebuilt[TRK_IDX_W-1] = PIPE[0];
    return rebuilt == entry;
  endfunction

  // Decode the lookup, outcome and completion
  logic               lookup_fire;
  logic [LOCAL_W-1:0] lookup_entry;
  logic               result_in_half;
  logic               result_expected;
  logic [LOCAL_W-1:0] result_entry;
  logic               result_read;
  logic               result_wrback;
  logic               result_evict;
  logic               done_in_half;
  logic               done_expected;
  logic [LOCAL_W-1:0] done_entry;
  logic [LOCAL_W-1:0] wake_entry;
  logic               wake_in_half;
  logic               wake_expected;

  assign lookup_fire = trk_sf_lookup_valid &&
      ((trk_sf_lookup.op inside {OP_WRBACK, OP_EVICT}) ? sf_trk_wrback_ready : sf_trk_read_ready);
  assign lookup_entry = trk_sf_lookup.entry[LOCAL_W-1:0];
  assign result_entry = sf_trk_result.entry[LOCAL_W-1:0];
  assign result_in_half = entry_in_half(sf_trk_result.entry);
  assign result_expected = result_in_half && (entry_state_q[result_entry] == STATE_LOOKED);
  assign result_read = sf_trk_result_valid && result_expected &&
      (entry_op_q[result_entry] inside {OP_RDNC, OP_RDS, OP_RDE});
  assign result_wrback = sf_trk_result_valid && result_expected &&
      (entry_op_q[result_entry] == OP_WRBACK);
  assign result_evict = sf_trk_result_valid && result_expected &&
      (entry_op_q[result_entry] == OP_EVICT);
  assign done_entry = sf_trk_bi_done_entry[LOCAL_W-1:0];
  assign done_in_half = entry_in_half(sf_trk_bi_done_entry);
  assign done_expected = done_in_half && (entry_state_q[done_entry] == STATE_BI);
  assign wake_entry = sf_trk_result.wake_entry[LOCAL_W-1:0];
  assign wake_in_half = entry_in_half(sf_trk_result.wake_entry);
  assign wake_expected = wake_in_half && (entry_state_q[wake_entry] == STATE_WAKE);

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

  // Take only the BIAcks of this half, as the filter does
  logic [NUM_HOSTS-1:0]              answer_ours;
  logic [NUM_HOSTS-1:0][TABLE_W-1:0] answer_index;

  always_comb begin
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      answer_index[host] = TABLE_W'(hport_sf_birsp_tag[host][BI_LOCAL_W-1:0]);
      answer_ours[host] = hport_sf_birsp_valid[host] &&
          (hport_sf_birsp_tag[host][TAG_W-1:BI_IDX_W] == '0) &&
          (hport_sf_birsp_tag[host][BI_LOCAL_W] == PIPE[0]) &&
          (32'(hport_sf_birsp_tag[host][BI_LOCAL_W-1:0]) < BIT_ENTRIES);
    end
  end

  function automatic hosts_t host_bit(input logic [HOST_W-1:0] host);
    hosts_t mask;
    for (int unsigned index = 0; index < NUM_HOSTS; index++) begin
      mask[index] = (HOST_W'(index) == host);
    end
    return mask;
  endfunction

  function automatic logic grant_conflict(input logic [HOST_W-1:0] requester, input op_e op,
                                          input hosts_t hold, input hosts_t own);
    logic found;
    found = 1'b0;
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      if (HOST_W'(host) != requester) begin
        found |= hold[host] && ((op == OP_RDE) || own[host]);
      end
    end
    return found;
  endfunction

  logic grant_proceed;
  logic grant_done;
  logic grant_wake;

  assign grant_proceed = result_read && (sf_trk_result.outcome == SF_PROCEED);
  assign grant_done = sf_trk_bi_done_valid && done_expected && (entry_op_q[done_entry] != OP_EVICT);
  assign grant_wake = result_evict && sf_trk_result.wake_valid && wake_expected;

  // Holders and owners of every line some host may hold. A line whose holders or waiting
  // back-invalidates changed is checked for a lone owner in the next cycle, which is enough
  // because no other line can change.
  hosts_t hold_map [line_t];
  hosts_t own_map  [line_t];
  logic   check_map[line_t];

  function automatic logic line_waiting(input line_t line);
    logic found;
    found = 1'b0;
    for (int unsigned entry = 0; entry < TRK_ENTRIES; entry++) begin
      found |= (entry_state_q[entry] == STATE_BI) && (entry_line_q[entry] == line);
    end
    return found;
  endfunction

  function automatic hosts_t holders_of(input line_t line);
    return hold_map.exists(line) ? hold_map[line] : '0;
  endfunction

  function automatic hosts_t owners_of(input line_t line);
    return own_map.exists(line) ? own_map[line] : '0;
  endfunction

  task automatic drop_holders(input line_t line, input hosts_t hosts);
    if (hold_map.exists(line)) begin
      hold_map[line] &= ~hosts;
      own_map[line] &= ~hosts;
      check_map[line] = 1'b1;
      if (hold_map[line] == '0) begin
        hold_map.delete(line);
        own_map.delete(line);
      end
    end
  endtask

  // A host port in reset drops the data of every read, so a grant then gives no copy
  task automatic add_holder(input line_t line, input logic [HOST_W-1:0] host, input op_e op);
    if ((op inside {OP_RDS, OP_RDE}) && ((hport_sf_reset_active & host_bit(host)) == '0)) begin
      if (!hold_map.exists(line)) begin
        hold_map[line] = '0;
        own_map[line]  = '0;
      end
      hold_map[line] |= host_bit(host);
      if (op == OP_RDE) own_map[line] |= host_bit(host);
      else own_map[line] &= ~host_bit(host);
      check_map[line] = 1'b1;
    end
  endtask

  // Apply BIAcks, accepted WrBacks and port resets, then check and apply the grants
  // The maps are updated in place with blocking assignments, because the grants are checked
  // against the holders left after this cycle's drops.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_map.delete();
      own_map.delete();
      check_map.delete();
    end else begin
      line_t  lines[$];
      line_t  line;
      hosts_t hold;
      hosts_t own;

      // Check the lines changed in the last cycle
      foreach (check_map[checked]) begin
        hold = holders_of(checked);
        own  = owners_of(checked);
        if ((own != '0) && !line_waiting(checked)) begin
          owner_alone :
          assert (((hold & ~own) == '0) && $onehot(own))
          else
            $error(
                "line %0h owned by hosts %b and held by %b with no BIInv waiting",
                checked,
                own,
                hold
            );
        end
      end
      check_map.delete();

      // Drop holders that answered, were reset or wrote back
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        if (answer_ours[host] && snoop_pending_q[host][answer_index[host]]) begin
          drop_holders(snoop_line_q[host][answer_index[host]], host_bit(HOST_W'(host)));
        end
        if (hport_sf_reset_active[host] && !reset_active_q[host]) begin
          lines.delete();
          foreach (hold_map[held]) lines.push_back(held);
          foreach (lines[index]) drop_holders(lines[index], host_bit(HOST_W'(host)));
        end
      end
      if (result_wrback && (sf_trk_result.outcome == SF_PROCEED)) begin
        drop_holders(entry_line_q[result_entry], host_bit(entry_host_q[result_entry]));
      end

      // Check every grant against the other holders
      if (grant_proceed) begin
        line = entry_line_q[result_entry];
        hold = holders_of(line);
        proceed_without_holder :
        assert (!grant_conflict(
            entry_host_q[result_entry], entry_op_q[result_entry], hold, owners_of(line)
        ))
        else
          $error(
              "entry %0h proceeds on line %0h held by hosts %b", sf_trk_result.entry, line, hold
          );
      end
      if (grant_done) begin
        line = entry_line_q[done_entry];
        hold = holders_of(line);
        bi_done_without_holder :
        assert (!grant_conflict(
            entry_host_q[done_entry], entry_op_q[done_entry], hold, owners_of(line)
        ))
        else
          $error(
              "bi_done for entry %0h on line %0h held by hosts %b", sf_trk_bi_done_entry, line, hold
          );
      end
      if (grant_wake) begin
        line = entry_line_q[wake_entry];
        hold = holders_of(line);
        wake_without_holder :
        assert (!grant_conflict(
            entry_host_q[wake_entry], entry_op_q[wake_entry], hold, owners_of(line)
        ))
        else
          $error(
              "entry %0h woken on line %0h held by hosts %b", sf_trk_result.wake_entry, line, hold
          );
      end

      // Give each granted requester its copy
      if (grant_proceed) begin
        add_holder(entry_line_q[result_entry], entry_host_q[result_entry],
                   entry_op_q[result_entry]);
      end
      if (grant_done) begin
        add_holder(entry_line_q[done_entry], entry_host_q[done_entry], entry_op_q[done_entry]);
      end
      if (grant_wake) begin
        add_holder(entry_line_q[wake_entry], entry_host_q[wake_entry], entry_op_q[wake_entry]);
      end

      // Recheck a line once its last back-invalidate is done
      if (sf_trk_bi_done_valid && done_expected) check_map[entry_line_q[done_entry]] = 1'b1;
    end
  end
  /* verilator lint_on BLKSEQ */

  // Check each BIInv against the pending ones and the reads in progress
  logic [NUM_HOSTS-1:0] snoop_twice;
  logic [NUM_HOSTS-1:0] snoop_requester;

  // Compare only for a host that takes a BIInv in this cycle, because the checks need no other
  always_comb begin
    snoop_twice = '0;
    snoop_requester = '0;
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      if (hport_sf_bisnp_take[host]) begin
        snoop_twice[host] = snoop_pending_q[host][snoop_index[host]];
        for (int unsigned index = 0; index < BIT_ENTRIES; index++) begin
          snoop_twice[host] |= snoop_pending_q[host][index] &&
              (snoop_line_q[host][index] == snoop_line[host]);
        end
        for (int unsigned entry = 0; entry < TRK_ENTRIES; entry++) begin
          snoop_requester[host] |=
              (entry_state_q[entry] inside {STATE_LOOKED, STATE_BI, STATE_WAKE}) &&
              (entry_op_q[entry] inside {OP_RDNC, OP_RDS, OP_RDE}) &&
              (entry_host_q[entry] == HOST_W'(host)) && (entry_line_q[entry] == snoop_line[host]);
        end
      end
    end
  end

  // Update the lookups and the pending BIInvs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_state_q   <= {TRK_ENTRIES{STATE_IDLE}};
      snoop_pending_q <= '0;
      reset_active_q  <= '0;
    end else begin
      reset_active_q <= hport_sf_reset_active;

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
        if (answer_ours[host]) snoop_pending_q[host][answer_index[host]] <= 1'b0;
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

  // BIInvs decode, go once per host and line, and never to a read's own requester
  biinv_decodes :
  assert property ((hport_sf_bisnp_take & ~(snoop_decoded & snoop_tag_ok)) == '0)
  else $error("BIInv outside the host's ranges or with a bad tag, hosts %b", hport_sf_bisnp_take);

  biinv_once :
  assert property ((hport_sf_bisnp_take & snoop_twice) == '0)
  else $error("second BIInv for a line or tag still pending, hosts %b", hport_sf_bisnp_take);

  biinv_not_requester :
  assert property ((hport_sf_bisnp_take & snoop_requester) == '0)
  else
    $error("BIInv to a host whose read of the line is in progress, hosts %b", hport_sf_bisnp_take);

endmodule
