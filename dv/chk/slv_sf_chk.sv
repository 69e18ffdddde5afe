// Snoop filter checker

module slv_sf_chk
  import slv_pkg::*;
#(
    parameter  int unsigned PIPE          = 0,
    parameter  int unsigned NUM_PIPES     = 2,
    parameter  int unsigned NUM_HOSTS     = 8,
    parameter  int unsigned WAYS          = 8,
    parameter  int unsigned BIT_ENTRIES   = 16,
    parameter  int unsigned EVICT_RESERVE = 2,
    parameter  int unsigned TRK_ENTRIES   = 128,
    parameter  int unsigned WAY_USED_W    = 32,
    parameter  int unsigned WAY_W         = 32,
    localparam int unsigned TABLE_IDX_W   = (BIT_ENTRIES > 1) ? $clog2(BIT_ENTRIES) : 1,
    localparam int unsigned ENTRY_SPACE   = 1 << TRK_IDX_W
) (
    input logic clk,
    input logic rst_n,

    // Tracker port
    input logic                       trk_sf_lookup_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the entry and op of a lookup are checked here.
    input sf_lookup_t                 trk_sf_lookup,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       sf_trk_read_ready,
    input logic                       sf_trk_wrback_ready,
    input logic                       sf_trk_result_valid,
    input sf_result_t                 sf_trk_result,
    input logic                       trk_sf_evict_valid,
    input logic                       sf_trk_bi_done_valid,
    input logic       [TRK_IDX_W-1:0] sf_trk_bi_done_entry,

    // Host ports
    input logic       [NUM_HOSTS-1:0]            sf_hport_bisnp_valid,
    input bisnp_msg_t [NUM_HOSTS-1:0]            sf_hport_bisnp,
    input logic       [NUM_HOSTS-1:0]            hport_sf_bisnp_take,
    input logic       [NUM_HOSTS-1:0]            hport_sf_birsp_valid,
    input logic       [NUM_HOSTS-1:0][TAG_W-1:0] hport_sf_birsp_tag,
    input logic       [NUM_HOSTS-1:0]            hport_sf_reset_active,
    input logic       [NUM_HOSTS-1:0]            hport_sf_host_busy,
    input logic       [NUM_HOSTS-1:0]            sf_hport_busy,

    // Manager
    input logic dcm_sf_flush_valid,
    input logic sf_dcm_flush_done,
    input logic sf_init_done,

    // Table actions and states
    input logic [  BIT_ENTRIES-1:0][1:0] table_state,
    input logic [EVICT_RESERVE-1:0][1:0] evict_state,
    input logic                          lookup_table_reserve_s0,
    input logic [  TABLE_IDX_W-1:0]      table_free_index_s0,
    input logic                          lookup_table_release_s3,
    input logic [  TABLE_IDX_W-1:0]      lookup_table_release_index_s3,
    input logic                          lookup_table_start_s3,
    input logic [  TABLE_IDX_W-1:0]      lookup_table_start_index_s3,

    // Set pipeline
    input logic                       ram_read,
    input logic                       ram_write,
    input logic                       decide_result_valid_s3,
    input logic                       decide_evict_open_s3,
    input logic [WAYS-1:0]            hit_s3,
    input logic [WAYS-1:0]            victim_s3,
    input logic [WAYS-1:0][WAY_W-1:0] row_s3
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam logic [1:0] ENTRY_FREE = 2'd0;
  localparam logic [1:0] ENTRY_RESERVED = 2'd1;
  localparam logic [1:0] ENTRY_ACTIVE = 2'd2;
  localparam logic [1:0] RECORD_PENDING = 2'd1;
  localparam logic [1:0] RECORD_ARMED = 2'd2;
  localparam logic [TAG_W-BI_LOCAL_W-1:0] OWN_TAG_HIGH =
      (TAG_W - BI_LOCAL_W)'((NUM_PIPES > 1) ? PIPE[0] : 1'b0);
  localparam int unsigned TABLE_COUNT_W = $clog2(BIT_ENTRIES + 1) + 1;

  // Decode the lookup handshake
  logic lookup_wrback;
  logic lookup_accept;

  assign lookup_wrback = (trk_sf_lookup.op == OP_WRBACK) || (trk_sf_lookup.op == OP_EVICT);
  assign lookup_accept = trk_sf_lookup_valid
      && (lookup_wrback ? sf_trk_wrback_ready : sf_trk_read_ready);

  lookup_op_legal :
  assert property (trk_sf_lookup_valid |-> (trk_sf_lookup.op inside {OP_RDNC, OP_RDS, OP_RDE,
                                                                    OP_WRBACK, OP_EVICT}))
  else $error("lookup with op %0d", trk_sf_lookup.op);

  lookup_entry_in_half :
  assert property (trk_sf_lookup_valid |->
      ((NUM_PIPES == 1) || (trk_sf_lookup.entry[TRK_IDX_W-1] == PIPE[0]))
      && (32'(trk_sf_lookup.entry[TRK_IDX_W-2:0]) < TRK_ENTRIES))
  else $error("lookup entry %0d outside this half", trk_sf_lookup.entry);

  readies_known :
  assert property (!$isunknown({sf_trk_read_ready, sf_trk_wrback_ready}))
  else $error("filter readies unknown");

  no_lookup_before_init :
  assert property (!sf_init_done |-> !sf_trk_read_ready && !sf_trk_wrback_ready)
  else $error("lookup port ready before the filter is cleared");

  read_ready_with_table :
  assert property (sf_trk_read_ready |-> (32'(table_free_index_s0) < BIT_ENTRIES)
                   && (table_state[table_free_index_s0] == ENTRY_FREE))
  else $error("read ready without a free table entry");

  // Track lookups, outcomes and completions per entry
  logic [ENTRY_SPACE-1:0] outstanding_q;
  logic [ENTRY_SPACE-1:0] waiting_q;
  op_e outstanding_op_q[ENTRY_SPACE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      waiting_q <= '0;
    end else begin
      if (sf_trk_result_valid) begin
        outstanding_q[sf_trk_result.entry] <= 1'b0;
        if (sf_trk_result.outcome == SF_WAIT_BI) begin
          waiting_q[sf_trk_result.entry] <= 1'b1;
        end
      end
      if (sf_trk_bi_done_valid) begin
        waiting_q[sf_trk_bi_done_entry] <= 1'b0;
      end
      if (lookup_accept) begin
        outstanding_q[trk_sf_lookup.entry] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_accept) begin
      outstanding_op_q[trk_sf_lookup.entry] <= trk_sf_lookup.op;
    end
  end

  one_lookup_per_entry :
  assert property (lookup_accept |-> !outstanding_q[trk_sf_lookup.entry]
                   || (sf_trk_result_valid && (sf_trk_result.entry == trk_sf_lookup.entry)))
  else $error("entry %0d looked up again before its result", trk_sf_lookup.entry);

  result_for_lookup :
  assert property (sf_trk_result_valid |-> outstanding_q[sf_trk_result.entry])
  else $error("result for entry %0d without a lookup", sf_trk_result.entry);

  result_known :
  assert property (sf_trk_result_valid |-> !$isunknown(sf_trk_result))
  else $error("result with unknown fields");

  // Check each outcome against its op
  op_e result_op;

  assign result_op = outstanding_op_q[sf_trk_result.entry];

  wrback_outcome :
  assert property (sf_trk_result_valid && (result_op == OP_WRBACK)
                   |-> (sf_trk_result.outcome inside {SF_PROCEED, SF_REFUSE}))
  else $error("WrBack of entry %0d got outcome %0d", sf_trk_result.entry, sf_trk_result.outcome);

  evict_outcome :
  assert property (sf_trk_result_valid && (result_op == OP_EVICT)
                   |-> (sf_trk_result.outcome == SF_WAIT_BI) && sf_trk_result.wake_valid)
  else $error("eviction entry %0d executed without waking its requester", sf_trk_result.entry);

  read_outcome :
  assert property (sf_trk_result_valid && (result_op inside {OP_RDNC, OP_RDS, OP_RDE})
                   |-> (sf_trk_result.outcome != SF_REFUSE) && !sf_trk_result.wake_valid
                   && ((result_op != OP_RDNC) || (sf_trk_result.outcome != SF_EVICT)))
  else $error("read of entry %0d got outcome %0d", sf_trk_result.entry, sf_trk_result.outcome);

  // Check completions of back-invalidates
  wait_once :
  assert property (sf_trk_result_valid && (sf_trk_result.outcome == SF_WAIT_BI)
                   |-> !waiting_q[sf_trk_result.entry])
  else $error("entry %0d waits for two back-invalidates", sf_trk_result.entry);

  done_for_waiter :
  assert property (sf_trk_bi_done_valid |-> waiting_q[sf_trk_bi_done_entry])
  else $error("bi_done for entry %0d that waits for none", sf_trk_bi_done_entry);

  // Eviction entries arrive only for opened records
  logic [EVICT_RESERVE-1:0] record_pending;
  logic [EVICT_RESERVE-1:0] record_open;

  always_comb begin
    for (int unsigned index = 0; index < EVICT_RESERVE; index++) begin
      record_pending[index] = (evict_state[index] == RECORD_PENDING);
      record_open[index] = (evict_state[index] == RECORD_PENDING)
          || (evict_state[index] == RECORD_ARMED);
    end
  end

  // Count evictions from their SF_EVICT outcome to their retirement at bi_done
  localparam int unsigned LIVE_W = $clog2(EVICT_RESERVE + 2);

  logic [LIVE_W-1:0] live_evictions_q;
  logic eviction_started;
  logic eviction_retired;

  assign eviction_started = sf_trk_result_valid && (sf_trk_result.outcome == SF_EVICT);
  assign eviction_retired = sf_trk_bi_done_valid
      && (outstanding_op_q[sf_trk_bi_done_entry] == OP_EVICT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_evictions_q <= '0;
    end else if (eviction_started != eviction_retired) begin
      live_evictions_q <= eviction_started ? live_evictions_q + 1'b1 : live_evictions_q - 1'b1;
    end
  end

  evictions_within_reserve :
  assert property (eviction_started |-> (32'(live_evictions_q) < EVICT_RESERVE))
  else $error("eviction started with %0d evictions live", live_evictions_q);

  evict_report_expected :
  assert property (trk_sf_evict_valid |-> (record_pending != '0))
  else $error("eviction entry reported without an SF_EVICT outcome waiting");

  // Keep the table accounting
  logic [TABLE_COUNT_W-1:0] reserved_q;
  logic [TABLE_COUNT_W-1:0] reserved_count;
  logic [TABLE_COUNT_W-1:0] open_count;

  always_comb begin
    reserved_count = '0;
    open_count = '0;
    for (int unsigned index = 0; index < BIT_ENTRIES; index++) begin
      reserved_count += TABLE_COUNT_W'(table_state[index] == ENTRY_RESERVED);
    end
    for (int unsigned index = 0; index < EVICT_RESERVE; index++) begin
      open_count += TABLE_COUNT_W'(record_open[index]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + TABLE_COUNT_W'(lookup_table_reserve_s0)
          - TABLE_COUNT_W'(lookup_table_release_s3) - TABLE_COUNT_W'(lookup_table_start_s3);
    end
  end

  reserve_free_entry :
  assert property (lookup_table_reserve_s0 |-> (table_state[table_free_index_s0] == ENTRY_FREE))
  else $error("table entry %0d reserved while in use", table_free_index_s0);

  release_reserved_entry :
  assert property (lookup_table_release_s3
                   |-> (table_state[lookup_table_release_index_s3] == ENTRY_RESERVED))
  else $error("table entry %0d released without a reservation", lookup_table_release_index_s3);

  start_reserved_entry :
  assert property (lookup_table_start_s3 |-> (table_state[lookup_table_start_index_s3] == ENTRY_RESERVED))
  else $error("table entry %0d started without a reservation", lookup_table_start_index_s3);

  one_table_action :
  assert property (!(lookup_table_release_s3 && lookup_table_start_s3))
  else $error("table entry released and started in one cycle");

  reserved_count_matches :
  assert property (reserved_count == reserved_q)
  else $error("%0d table entries reserved, %0d expected", reserved_count, reserved_q);

  records_hold_reservations :
  assert property (open_count <= reserved_count)
  else $error("%0d eviction records but %0d reserved table entries", open_count, reserved_count);

  // No BI tag is reused while a host still owes its response
  logic [NUM_HOSTS-1:0][BIT_ENTRIES-1:0] tag_pending_q;
  logic [NUM_HOSTS-1:0] bisnp_transfer;
  logic [NUM_HOSTS-1:0] birsp_own;

  always_comb begin
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      bisnp_transfer[host] = sf_hport_bisnp_valid[host] && hport_sf_bisnp_take[host];
      birsp_own[host] = hport_sf_birsp_valid[host]
          && (hport_sf_birsp_tag[host][TAG_W-1:BI_LOCAL_W] == OWN_TAG_HIGH);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_pending_q <= '0;
    end else begin
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        if (birsp_own[host]) begin
          tag_pending_q[host][TABLE_IDX_W'(hport_sf_birsp_tag[host][BI_LOCAL_W-1:0])] <= 1'b0;
        end
        if (bisnp_transfer[host]) begin
          tag_pending_q[host][TABLE_IDX_W'(sf_hport_bisnp[host].tag[BI_LOCAL_W-1:0])] <= 1'b1;
        end
      end
    end
  end

  for (genvar host = 0; host < NUM_HOSTS; host++) begin : g_host
    bisnp_message :
    assert property (sf_hport_bisnp_valid[host]
                     |-> (sf_hport_bisnp[host].opcode == BISNP_BIINV)
                     && (sf_hport_bisnp[host].tag[TAG_W-1:BI_LOCAL_W] == OWN_TAG_HIGH)
                     && (32'(sf_hport_bisnp[host].tag[BI_LOCAL_W-1:0]) < BIT_ENTRIES)
                     && !$isunknown(
        sf_hport_bisnp[host]
    ))
    else $error("BISNP to host %0d malformed", host);

    bisnp_held :
    assert property (sf_hport_bisnp_valid[host] && !hport_sf_bisnp_take[host]
                     |=> sf_hport_bisnp_valid[host] && $stable(
        sf_hport_bisnp[host]
    ))
    else $error("BISNP to host %0d changed before its take", host);

    tag_not_reused :
    assert property (bisnp_transfer[host]
        |-> !tag_pending_q[host][TABLE_IDX_W'(sf_hport_bisnp[host].tag[BI_LOCAL_W-1:0])])
    else $error("BI tag %0d sent to host %0d while pending", sf_hport_bisnp[host].tag, host);

    birsp_expected :
    assert property (birsp_own[host]
        |-> tag_pending_q[host][TABLE_IDX_W'(hport_sf_birsp_tag[host][BI_LOCAL_W-1:0])])
    else $error("BIAck tag %0d from host %0d not pending", hport_sf_birsp_tag[host], host);

    busy_from_reset_start :
    assert property ($rose(hport_sf_reset_active[host]) |-> sf_hport_busy[host])
    else $error("host %0d not busy in the filter in the first cycle of its reset", host);

    busy_only_in_reset :
    assert property (sf_hport_busy[host] |-> hport_sf_reset_active[host])
    else $error("host %0d busy in the filter outside a reset", host);

    busy_while_host_busy :
    assert property (hport_sf_reset_active[host] && hport_sf_host_busy[host]
                     |-> sf_hport_busy[host])
    else $error("host %0d out of its reset pass while it still has requests for the filter", host);

    one_pass_per_reset :
    assert property (hport_sf_reset_active[host] && !sf_hport_busy[host]
                     |=> !hport_sf_reset_active[host] || !sf_hport_busy[host])
    else $error("host %0d busy in the filter again within one reset", host);

    reset_ends_after_pass :
    assert property ($fell(hport_sf_reset_active[host]) |-> $past(!sf_hport_busy[host]))
    else $error("reset of host %0d ended while the filter still held it", host);
  end

  for (genvar index = 0; index < BIT_ENTRIES; index++) begin : g_entry
    logic tag_pending;

    always_comb begin
      tag_pending = 1'b0;
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        tag_pending |= tag_pending_q[host][index];
      end
    end

    entry_live_while_tag_pending :
    assert property (tag_pending |-> (table_state[index] == ENTRY_ACTIVE))
    else $error("table entry %0d left while a host owes its BIAck", index);
  end

  // Check the set pipeline
  logic [WAYS-1:0] victim_marks;

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      victim_marks[way] = victim_s3[way] && row_s3[way][WAY_USED_W-1];
    end
  end

  port_one_access :
  assert property (!(ram_read && ram_write))
  else $error("set read and write in one cycle");

  line_in_one_way :
  assert property (decide_result_valid_s3 |-> $onehot0(hit_s3))
  else $error("line held by ways %b of one set", hit_s3);

  victim_unmarked :
  assert property (decide_evict_open_s3 |-> $onehot(victim_s3) && (victim_marks == '0))
  else $error("marked way chosen as victim");

  // Walkers and init
  flush_done_with_valid :
  assert property (sf_dcm_flush_done |-> dcm_sf_flush_valid)
  else $error("flush done without a flush");

  init_done_holds :
  assert property (sf_init_done |=> sf_init_done)
  else $error("init done fell");

endmodule
