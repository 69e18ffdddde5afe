// Tracker checker

module slv_trk_chk
  import slv_pkg::*;
#(
    parameter int unsigned PIPE = 0,
    parameter int unsigned ENTRIES = 128,
    parameter int unsigned NUM_HOSTS = 8,
    parameter int unsigned NUM_MPORTS = 4,
    parameter int unsigned EVICT_RESERVE = 2,
    localparam int unsigned LOCAL_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1,
    localparam int unsigned LANES = 2,
    localparam int unsigned GROUP = ENTRIES / LANES,
    localparam int unsigned LOWER_W = $clog2(LANES + 1),
    localparam int unsigned TAKE_ROWS = ENTRIES
) (
    input logic clk,
    input logic rst_n,

    // Ports of the tracker
    input logic                       dec_trk_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the fields that order requests are checked here.
    input trk_req_t                   dec_trk_req,
    input logic      [NUM_MPORTS-1:0] trk_mport_valid,
    input mem_req_t                   trk_mport_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [NUM_MPORTS-1:0] mport_trk_ready,
    input logic      [NUM_MPORTS-1:0] mport_trk_rd_done_valid,
    input mem_done_t [NUM_MPORTS-1:0] mport_trk_rd_done,
    input logic      [NUM_MPORTS-1:0] mport_trk_wr_done_valid,
    input mem_done_t [NUM_MPORTS-1:0] mport_trk_wr_done,
    input logic      [ NUM_HOSTS-1:0] trk_hport_ndr_valid,
    input logic      [ NUM_HOSTS-1:0] hport_trk_ndr_take,

    // Snoop filter ports
    input logic                                       trk_sf_lookup_valid,
    input logic                                       sf_trk_read_ready,
    input logic                                       sf_trk_wrback_ready,
    input logic                                       sf_trk_result_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Lines and hosts are checked by the testbench, and the completion's pipeline by the filter.
    input sf_lookup_t                                 trk_sf_lookup,
    input sf_result_t                                 sf_trk_result,
    input logic       [TRK_IDX_W-1:0]                 sf_trk_bi_done_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                       trk_sf_evict_valid,
    input logic       [TRK_IDX_W-1:0]                 trk_sf_evict_entry,
    input logic                                       sf_trk_bi_done_valid,
    input logic       [NUM_HOSTS-1:0]                 hport_trk_drs_take,
    input logic       [NUM_HOSTS-1:0][SLOT_IDX_W-1:0] hport_trk_drs_slot,

    // Entry table
    input logic [  ENTRIES-1:0][        2:0] entry_state,
    input logic [  ENTRIES-1:0][LOCAL_W-1:0] entry_count,
    input logic [  ENTRIES-1:0]              entry_link,
    input logic [  ENTRIES-1:0]              entry_succ_valid,
    input logic [  ENTRIES-1:0]              entry_blocked,
    input logic [  ENTRIES-1:0]              entry_woken,
    input logic [  ENTRIES-1:0]              entry_passed,
    input logic [  ENTRIES-1:0]              entry_wrback,
    input logic [  ENTRIES-1:0]              entry_coherent_read,
    input logic [  ENTRIES-1:0]              entry_evict,
    input logic [  ENTRIES-1:0]              entry_write,
    input logic [  ENTRIES-1:0][LOWER_W-1:0] entry_lower_sum,
    input logic [  ENTRIES-1:0]              wrback_hold,
    input logic [  ENTRIES-1:0]              link_clear,
    input logic [  ENTRIES-1:0]              succ_set,
    input logic [  ENTRIES-1:0]              tail_match,
    input logic [  ENTRIES-1:0]              wrback_front,
    input logic                              link_request,
    input logic                              link_wrback,
    input logic [  ENTRIES-1:0]              build_set,
    input logic [  ENTRIES-1:0]              alloc_set,
    input logic [  ENTRIES-1:0]              evict_alloc_set,
    input logic [  ENTRIES-1:0]              issue_set,
    input logic [  ENTRIES-1:0]              lookup_set,
    input logic [  ENTRIES-1:0]              retire_set,
    input logic [  ENTRIES-1:0]              lane_set,
    input logic [  ENTRIES-1:0]              lane_wait,
    input logic [  ENTRIES-1:0]              wake_now,
    input logic [    LANES-1:0][  GROUP-1:0] lane_request,
    input logic [    LANES-1:0][  GROUP-1:0] lane_grant,
    input logic [  ENTRIES-1:0]              take_free,
    input logic [  ENTRIES-1:0]              take_hit,
    input logic                              alloc_found,
    input logic [  LOCAL_W-1:0]              alloc_index,
    input logic                              evict_alloc_valid,
    input logic                              evict_alloc_found,
    input logic [  LOCAL_W-1:0]              evict_alloc_index,
    input logic [LINE_HASH_W:0]              evict_alloc_key,
    input logic                              record_found,
    input logic                              fresh_issue,
    input logic                              request_blocked,
    input logic                              lookup_wrback_waiting,
    input logic                              lookup_wrback_go,
    input logic [  LOCAL_W-1:0]              lookup_wrback_pick,
    input logic                              lookup_read_go,
    input logic [  LOCAL_W-1:0]              lookup_read_pick,
    input logic                              lookup_wrback_loading,
    input logic                              lookup_wrback_fire,
    input logic                              lookup_read_waiting,
    input logic                              lookup_read_loading,
    input logic                              lookup_read_fire,
    input logic                              lookup_read_drop,
    input logic [  ENTRIES-1:0]              lookup_drop,
    input logic                              lookup_fresh_take,
    input logic                              lookup_fresh_wrback,
    input logic                              lookup_ram_want,
    input logic                              lookup_ram_grant,

    // Take queue, one bit per slot of the half
    input logic [TAKE_ROWS-1:0] take_queued,
    input logic [TAKE_ROWS-1:0] take_rows,
    input logic [TAKE_ROWS-1:0] take_row_coherent_read,
    input logic [TAKE_ROWS-1:0] take_row_alloc,
    input logic [TAKE_ROWS-1:0] take_grant,

    // Eviction records
    input logic [EVICT_RESERVE-1:0]              record_valid,
    input logic [EVICT_RESERVE-1:0][ENTRIES-1:0] record_hold,
    input logic [EVICT_RESERVE-1:0][ENTRIES-1:0] record_watch,
    input logic [      ENTRIES-1:0]              evict_held
);

  // Record each request's slot for the take checks and its opcode for the outcome check
  logic [ENTRIES-1:0][SLOT_IDX_W-1:0] entry_slot;
  op_e  [ENTRIES-1:0]                 entry_op;

  always_ff @(posedge clk) begin
    if (dec_trk_valid) begin
      entry_slot[alloc_index] <= dec_trk_req.slot;
      entry_op[alloc_index]   <= dec_trk_req.op;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam logic [2:0] STATE_FREE = 3'd0;
  localparam logic [2:0] STATE_WAIT = 3'd1;
  localparam logic [2:0] STATE_ISSUED = 3'd2;
  localparam logic [2:0] STATE_NDR = 3'd3;
  localparam logic [2:0] STATE_LOOKUP = 3'd4;
  localparam logic [2:0] STATE_HELD = 3'd5;
  localparam logic [2:0] STATE_DRS = 3'd6;
  localparam logic [2:0] STATE_RETIRE = 3'd7;

  // Decode completions of this pipeline
  logic [ENTRIES-1:0] read_hit;
  logic [ENTRIES-1:0] write_hit;
  logic [ENTRIES-1:0] lane_collision;

  always_comb begin
    read_hit = '0;
    write_hit = '0;
    lane_collision = '0;
    for (int unsigned port = 0; port < NUM_MPORTS; port++) begin
      if (mport_trk_rd_done_valid[port] &&
          (mport_trk_rd_done[port].entry[TRK_IDX_W-1] == PIPE[0])) begin
        if (read_hit[mport_trk_rd_done[port].entry[LOCAL_W-1:0]] ||
            write_hit[mport_trk_rd_done[port].entry[LOCAL_W-1:0]]) begin
          lane_collision[mport_trk_rd_done[port].entry[LOCAL_W-1:0]] = 1'b1;
        end
        read_hit[mport_trk_rd_done[port].entry[LOCAL_W-1:0]] = 1'b1;
      end
    end
    for (int unsigned port = 0; port < NUM_MPORTS; port++) begin
      if (mport_trk_wr_done_valid[port] &&
          (mport_trk_wr_done[port].entry[TRK_IDX_W-1] == PIPE[0])) begin
        if (read_hit[mport_trk_wr_done[port].entry[LOCAL_W-1:0]] ||
            write_hit[mport_trk_wr_done[port].entry[LOCAL_W-1:0]]) begin
          lane_collision[mport_trk_wr_done[port].entry[LOCAL_W-1:0]] = 1'b1;
        end
        write_hit[mport_trk_wr_done[port].entry[LOCAL_W-1:0]] = 1'b1;
      end
    end
  end

  // Allocate only free entries, eviction entries beside requests
  alloc_entry_free :
  assert property (dec_trk_valid |-> alloc_found && (entry_state[alloc_index] == STATE_FREE))
  else $error("entry %0d allocated while in use", alloc_index);

  evict_entry_free :
  assert property (evict_alloc_valid |-> evict_alloc_found && record_found &&
                   (entry_state[evict_alloc_index] == STATE_FREE))
  else $error("eviction entry %0d allocated without a free entry or record", evict_alloc_index);

  // Keep a free record's vectors empty, because a load only adds to them
  for (genvar record = 0; record < EVICT_RESERVE; record++) begin : g_record_empty
    record_empty_when_free :
    assert property (!record_valid[record] |-> (record_hold[record] == '0) &&
                     (record_watch[record] == '0))
    else $error("eviction record %0d is free but holds or watches entries", record);
  end

  evict_apart_from_request :
  assert property (evict_alloc_valid && dec_trk_valid |-> evict_alloc_index != alloc_index)
  else $error("eviction and request both allocated entry %0d", alloc_index);

  // Decode every entry state once
  logic [ENTRIES-1:0] entry_free;
  logic [ENTRIES-1:0] entry_waiting;
  logic [ENTRIES-1:0] lookup_state;
  logic [ENTRIES-1:0] entry_issued;
  logic [ENTRIES-1:0] ndr_entry;
  logic [ENTRIES-1:0] retire_state;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      entry_free[entry] = (entry_state[entry] == STATE_FREE);
      entry_waiting[entry] = (entry_state[entry] == STATE_WAIT);
      lookup_state[entry] = (entry_state[entry] == STATE_LOOKUP);
      entry_issued[entry] = (entry_state[entry] == STATE_ISSUED);
      ndr_entry[entry] = (entry_state[entry] == STATE_NDR);
      retire_state[entry] = (entry_state[entry] == STATE_RETIRE);
    end
  end

  // Find every watched entry woken once it is free, because an eviction's wait reads only woken
  for (genvar record = 0; record < EVICT_RESERVE; record++) begin : g_watch_woken
    watch_free_woken :
    assert property ((record_watch[record] & entry_free & ~entry_woken) == '0)
    else $error("eviction record %0d watches free entries %h that are not woken", record,
                record_watch[record] & entry_free & ~entry_woken);
  end

  // Free only valid entries
  logic [ENTRIES-1:0] issued_read;
  logic [ENTRIES-1:0] issued_write;

  assign issued_read  = entry_issued & ~entry_write;
  assign issued_write = entry_issued & entry_write;

  read_done_issued :
  assert property ((read_hit & ~issued_read) == '0)
  else $error("read completion for entries %h not issued reads", read_hit & ~issued_read);

  write_done_issued :
  assert property ((write_hit & ~issued_write) == '0)
  else $error("write completion for entries %h not issued writes", write_hit & ~issued_write);

  take_frees_ndr :
  assert property ((take_free & ~ndr_entry) == '0)
  else $error("take frees entries %h without a pending NDR", take_free & ~ndr_entry);

  take_offered :
  assert property ((hport_trk_ndr_take & ~trk_hport_ndr_valid) == '0)
  else
    $error(
        "NDR taken from hosts %b with nothing offered", hport_trk_ndr_take & ~trk_hport_ndr_valid
    );

  // Wake each entry exactly once
  logic [ENTRIES-1:0] evict_done;

  always_comb begin
    evict_done = '0;
    if (sf_trk_bi_done_valid) begin
      evict_done[sf_trk_bi_done_entry[LOCAL_W-1:0]] =
          entry_evict[sf_trk_bi_done_entry[LOCAL_W-1:0]];
    end
  end

  one_completion_per_entry :
  assert property (lane_collision == '0)
  else $error("two completions for entries %h in one cycle", lane_collision);

  wake_once :
  assert property (((read_hit | write_hit | retire_set | lane_set | evict_done) & entry_woken) ==
                   '0)
  else
    $error(
        "second wake from entries %h", (read_hit | write_hit | retire_set | lane_set) & entry_woken
    );

  free_after_wake :
  assert property ((take_free & ~entry_woken) == '0)
  else $error("entries %h freed before their wake broadcast", take_free & ~entry_woken);

  // Queue private reads and writes in their entries until they win their lane
  logic [ENTRIES-1:0] lane_arrive;
  logic [ENTRIES-1:0] lane_arrive_q;
  logic [ENTRIES-1:0] lane_pending;
  logic [ENTRIES-1:0] lane_set_q;
  logic [ENTRIES-1:0] live_unwoken_q;
  int lane_age_q[ENTRIES];

  assign lane_arrive  = (read_hit & ~entry_coherent_read) | write_hit;
  assign lane_pending = lane_wait | retire_state;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_arrive_q  <= '0;
      lane_set_q     <= '0;
      live_unwoken_q <= '0;
      for (int entry = 0; entry < ENTRIES; entry++) lane_age_q[entry] <= 0;
    end else begin
      lane_arrive_q  <= lane_arrive;
      lane_set_q     <= lane_set;
      live_unwoken_q <= ~entry_free & ~entry_woken & ~wake_now;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        lane_age_q[entry] <= (lane_pending[entry] && !lane_set[entry]) ? lane_age_q[entry] + 1 : 0;
      end
    end
  end

  lane_arrival_queued :
  assert property ((lane_arrive_q & ~lane_wait) == '0)
  else $error("completions of entries %h not queued for a lane", lane_arrive_q & ~lane_wait);

  lane_wait_live_unwoken :
  assert property ((lane_pending & (entry_free | entry_woken)) == '0)
  else
    $error(
        "entries %h wait for a lane while free or woken", lane_pending & (entry_free | entry_woken)
    );

  lane_win_pending :
  assert property ((lane_set & ~lane_pending) == '0)
  else $error("entries %h won a lane with no event waiting", lane_set & ~lane_pending);

  lane_win_wakes :
  assert property ((lane_set_q & ~entry_woken) == '0)
  else $error("entries %h won a lane but did not wake", lane_set_q & ~entry_woken);

  freed_after_wake :
  assert property ((live_unwoken_q & entry_free) == '0)
  else $error("entries %h freed before their wake went out", live_unwoken_q & entry_free);

  // Serve a waiting entry within one pass of its lane's round-robin pick
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_lane_age
    lane_served_in_bound :
    assert property (lane_age_q[entry] <= GROUP)
    else $error("entry %0d waited %0d cycles for its lane", entry, lane_age_q[entry]);
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_bound
    slv_rr_bound_chk #(
        .N(GROUP)
    ) u_lane_bound_chk (
        .clk      (clk),
        .rst_n    (rst_n),
        .arb_req  (lane_request[lane]),
        .arb_grant(lane_grant[lane])
    );
  end

  // Keep the counts from wrapping
  logic [ENTRIES-1:0] count_underflow;
  logic [ENTRIES-1:0] count_overflow;
  logic [ENTRIES-1:0] count_rewritten;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      count_rewritten[entry] = alloc_set[entry] || evict_alloc_set[entry] || build_set[entry];
      count_underflow[entry] = !count_rewritten[entry] &&
          (32'(entry_lower_sum[entry]) > 32'(entry_count[entry]) + 32'(wrback_hold[entry]));
      count_overflow[entry] = !count_rewritten[entry] &&
          (32'(entry_count[entry]) + 32'(wrback_hold[entry]) > ENTRIES - 1);
    end
  end

  count_no_underflow :
  assert property (count_underflow == '0)
  else $error("blocker count underflow in entries %h", count_underflow);

  count_no_overflow :
  assert property (count_overflow == '0)
  else $error("blocker count overflow in entries %h", count_overflow);

  // Deliver each wake to a waiting successor, and link each entry once
  link_clear_waiting :
  assert property ((link_clear & ~entry_link) == '0)
  else $error("link cleared on entries %h that wait for no predecessor", link_clear & ~entry_link);

  link_clear_live :
  assert property ((link_clear & entry_free) == '0)
  else $error("wake delivered to free entries %h", link_clear & entry_free);

  succ_once :
  assert property ((succ_set & entry_succ_valid) == '0)
  else $error("successor of entries %h written twice", succ_set & entry_succ_valid);

  // Find at most one tail, and for a WrBack at most one oldest unissued entry
  tail_unique :
  assert property (link_request && !link_wrback |-> $onehot0(tail_match))
  else $error("line has more than one tail: %h", tail_match);

  front_unique :
  assert property (link_request && link_wrback |-> $onehot0(wrback_front))
  else $error("WrBack finds more than one unissued front: %h", wrback_front);

  // Issue only unblocked entries that the filter has passed
  logic [ENTRIES-1:0] issue_blocked;
  logic [ENTRIES-1:0] lookup_blocked;
  logic [ENTRIES-1:0] lookup_unpicked;
  logic [ENTRIES-1:0] lookup_pick;
  logic [ENTRIES-1:0] lookup_pick_q;

  always_comb begin
    lookup_pick = '0;
    if (lookup_wrback_go) lookup_pick[lookup_wrback_pick] = 1'b1;
    if (lookup_read_go) lookup_pick[lookup_read_pick] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_pick_q <= '0;
    end else begin
      lookup_pick_q <= lookup_pick;
    end
  end

  assign issue_blocked = issue_set &
      (~entry_waiting | entry_blocked | entry_evict |
       ((entry_coherent_read | entry_wrback) & ~entry_passed));

  // Pick only at the head of the line. A count raised before the pick loads is allowed.
  assign lookup_blocked = lookup_pick &
      (~entry_waiting | entry_passed | (~entry_wrback & entry_blocked) |
       ~(entry_coherent_read | entry_wrback | entry_evict));

  assign lookup_unpicked = lookup_set & ~lookup_pick_q;

  release_unblocked :
  assert property (issue_blocked == '0)
  else $error("blocked entries %h released", issue_blocked);

  lookup_at_head :
  assert property (lookup_blocked == '0)
  else $error("entries %h looked up away from the head of their line", lookup_blocked);

  lookup_as_picked :
  assert property (lookup_unpicked == '0)
  else $error("entries %h moved to lookup without a pick", lookup_unpicked);

  bypass_unblocked :
  assert property (fresh_issue |-> dec_trk_valid && !request_blocked)
  else $error("blocked request bypassed to a memory port");

  mport_valid_onehot :
  assert property ($onehot0(trk_mport_valid))
  else $error("trk_mport_valid %b not one-hot", trk_mport_valid);

  // Model the filter exchange from the ports
  logic lookup_fire;
  logic lookup_read;
  logic [LOCAL_W-1:0] lookup_entry;
  logic [LOCAL_W-1:0] result_entry;
  logic [LOCAL_W-1:0] wake_entry;
  logic [LOCAL_W-1:0] done_entry;
  logic [ENTRIES-1:0] outstanding_q;
  logic [ENTRIES-1:0] bi_wait_q;
  logic [ENTRIES-1:0] wake_wait_q;
  logic [ENTRIES-1:0] retry_wait_q;
  logic [ENTRIES-1:0] go_q;
  logic [ENTRIES-1:0] refused_q;
  logic [ENTRIES-1:0] taken_q;
  logic [ENTRIES-1:0] evict_live_q;
  logic [1:0] evict_report_q;
  int evictions_q;
  logic evict_retired;

  assign lookup_read = (trk_sf_lookup.op == OP_RDNC) || (trk_sf_lookup.op == OP_RDS) ||
      (trk_sf_lookup.op == OP_RDE);
  assign lookup_fire = trk_sf_lookup_valid &&
      (lookup_read ? sf_trk_read_ready : sf_trk_wrback_ready);
  assign lookup_entry = trk_sf_lookup.entry[LOCAL_W-1:0];
  assign result_entry = sf_trk_result.entry[LOCAL_W-1:0];
  assign wake_entry = sf_trk_result.wake_entry[LOCAL_W-1:0];
  assign done_entry = sf_trk_bi_done_entry[LOCAL_W-1:0];
  assign evict_retired = sf_trk_bi_done_valid && evict_live_q[done_entry];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q  <= '0;
      bi_wait_q      <= '0;
      wake_wait_q    <= '0;
      retry_wait_q   <= '0;
      go_q           <= '0;
      refused_q      <= '0;
      taken_q        <= '0;
      evict_live_q   <= '0;
      evict_report_q <= '0;
      evictions_q    <= 0;
    end else begin
      evict_report_q <= {
        evict_report_q[0], sf_trk_result_valid && (sf_trk_result.outcome == SF_EVICT)
      };
      evictions_q <= evictions_q +
          int'(sf_trk_result_valid && (sf_trk_result.outcome == SF_EVICT)) - int'(evict_retired);
      if (evict_retired || (evictions_q == 0)) begin
        retry_wait_q <= '0;
      end
      go_q <= go_q & ~(alloc_set | evict_alloc_set);
      refused_q <= refused_q & ~(alloc_set | evict_alloc_set);
      taken_q <= taken_q & ~(alloc_set | evict_alloc_set);
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        if (hport_trk_drs_take[host]) begin
          for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
            if ((hport_trk_drs_slot[host] == entry_slot[entry]) &&
                (entry_state[entry] == STATE_DRS)) begin
              taken_q[entry] <= 1'b1;
            end
          end
        end
      end
      if (lookup_fire) begin
        outstanding_q[lookup_entry] <= 1'b1;
      end
      if (trk_sf_evict_valid) begin
        evict_live_q[trk_sf_evict_entry[LOCAL_W-1:0]] <= 1'b1;
      end
      if (sf_trk_result_valid) begin
        outstanding_q[result_entry] <= 1'b0;
        unique case (sf_trk_result.outcome)
          SF_PROCEED: go_q[result_entry] <= 1'b1;
          SF_WAIT_BI: begin
            go_q[result_entry] <= 1'b1;
            bi_wait_q[result_entry] <= !(sf_trk_bi_done_valid && (done_entry == result_entry));
          end
          SF_EVICT: wake_wait_q[result_entry] <= 1'b1;
          SF_RETRY: retry_wait_q[result_entry] <= !evict_retired && (evictions_q != 0);
          SF_REFUSE: refused_q[result_entry] <= 1'b1;
          default: ;
        endcase
        if (sf_trk_result.wake_valid) begin
          wake_wait_q[wake_entry] <= 1'b0;
          go_q[wake_entry] <= 1'b1;
        end
      end
      if (sf_trk_bi_done_valid) begin
        bi_wait_q[done_entry] <= 1'b0;
        evict_live_q[done_entry] <= 1'b0;
      end
    end
  end

  // One lookup at a time per entry and exactly one outcome for each
  lookup_from_lookup_state :
  assert property (trk_sf_lookup_valid |->
                   (trk_sf_lookup.entry[TRK_IDX_W-1] == PIPE[0]) &&
                   (entry_state[lookup_entry] == STATE_LOOKUP))
  else $error("lookup presented for entry %0d not in its lookup state", lookup_entry);

  lookup_once :
  assert property (lookup_fire |-> !outstanding_q[lookup_entry])
  else $error("second lookup of entry %0d before its outcome", lookup_entry);

  result_for_lookup :
  assert property (sf_trk_result_valid |-> outstanding_q[result_entry] &&
                   (sf_trk_result.entry[TRK_IDX_W-1] == PIPE[0]))
  else $error("outcome for entry %0d without an outstanding lookup", result_entry);

  lookup_read_ready :
  assert property (trk_sf_lookup_valid && lookup_read |-> sf_trk_read_ready)
  else $error("read lookup presented without sf_trk_read_ready");

  lookup_wrback_first :
  assert property (trk_sf_lookup_valid && lookup_read |-> !(lookup_wrback_waiting &&
                                                            sf_trk_wrback_ready))
  else $error("read lookup presented ahead of a WrBack that the filter could take");

  // Refill a lookup register only as it empties, and never from a pick and the bypass at once
  lookup_wrback_refill :
  assert property ((lookup_wrback_loading || (lookup_fresh_take && lookup_fresh_wrback)) |->
                   (!lookup_wrback_waiting || lookup_wrback_fire) &&
                   !(lookup_wrback_loading && lookup_fresh_take && lookup_fresh_wrback))
  else $error("WrBack lookup register loaded over a lookup that did not transfer");

  lookup_read_refill :
  assert property ((lookup_read_loading || (lookup_fresh_take && !lookup_fresh_wrback)) |->
                   (!lookup_read_waiting || lookup_read_fire || lookup_read_drop) &&
                   !(lookup_read_loading && lookup_fresh_take && !lookup_fresh_wrback))
  else $error("read lookup register loaded over a lookup that did not transfer");

  // Send no read to the filter while an eviction holds its entry, and drop it instead
  lookup_read_unheld :
  assert property (lookup_fire && lookup_read |-> !evict_held[lookup_entry])
  else $error("read lookup of entry %0d transferred while an eviction holds it", lookup_entry);

  // Hold neither WrBacks nor evictions, so that the WrBack register never carries a held entry
  hold_no_wrback :
  assert property ((evict_held & (entry_free | entry_wrback | entry_evict)) == '0)
  else $error("free, WrBack or eviction entries %h held by an eviction",
              evict_held & (entry_free | entry_wrback | entry_evict));

  lookup_drop_held :
  assert property ((lookup_drop & ~evict_held) == '0)
  else $error("entries %h dropped from the read lookup register without a hold",
              lookup_drop & ~evict_held);

  // Drop one entry, in its lookup state, in a cycle in which its read would transfer and nothing
  // else is presented
  lookup_drop_in_place :
  assert property (lookup_read_drop || (lookup_drop != '0) |-> $onehot(lookup_drop) &&
                   lookup_read_drop &&
                   ((lookup_drop & ~lookup_state) == '0) && lookup_read_waiting &&
                   sf_trk_read_ready && !lookup_wrback_fire && !trk_sf_lookup_valid)
  else $error("entries %h dropped outside a held read's transfer", lookup_drop);

  lookup_drop_waits :
  assert property ((lookup_drop != '0) |=> (($past(lookup_drop) & ~entry_waiting) == '0))
  else $error("dropped entries %h did not return to wait", $past(lookup_drop) & ~entry_waiting);

  lookup_ram_first :
  assert property (lookup_ram_want |-> lookup_ram_grant)
  else $error("lookup pick lost the payload RAM to another read");

  lookup_after_retry :
  assert property (lookup_fire |-> !retry_wait_q[lookup_entry])
  else $error("entry %0d looked up again before an eviction retired", lookup_entry);

  // Outcomes and completions arrive only where the contract allows them
  outcome_legal :
  assert property (sf_trk_result_valid |->
                   (entry_evict[result_entry] ? (sf_trk_result.outcome == SF_WAIT_BI) :
                    entry_wrback[result_entry] ?
                        (sf_trk_result.outcome inside {SF_PROCEED, SF_REFUSE}) :
                    (entry_coherent_read[result_entry] &&
                     (sf_trk_result.outcome inside {SF_PROCEED, SF_WAIT_BI, SF_RETRY, SF_EVICT})
                     && ((sf_trk_result.outcome != SF_EVICT) ||
                         (entry_op[result_entry] != OP_RDNC)))))
  else $error("outcome %0d not allowed for entry %0d", sf_trk_result.outcome, result_entry);

  wake_for_requester :
  assert property (sf_trk_result_valid && sf_trk_result.wake_valid |->
                   wake_wait_q[wake_entry] && (entry_state[wake_entry] == STATE_HELD))
  else $error("wake for entry %0d that waits for no eviction", wake_entry);

  bi_done_for_waiter :
  assert property (sf_trk_bi_done_valid |->
                   (bi_wait_q[done_entry] && (entry_state[done_entry] == STATE_HELD)) ||
                   (sf_trk_result_valid && (result_entry == done_entry) &&
                    (sf_trk_result.outcome == SF_WAIT_BI)))
  else $error("back-invalidate completion for entry %0d that waits for none", done_entry);

  // Eviction entries stay within the reserve and are reported two cycles after their outcome
  logic [31:0] live_evictions;

  assign live_evictions = 32'($countones(entry_evict & ~entry_free));

  evictions_in_reserve :
  assert property (live_evictions <= EVICT_RESERVE)
  else $error("%0d eviction entries live, reserve %0d", live_evictions, EVICT_RESERVE);

  evict_reported :
  assert property (trk_sf_evict_valid == evict_report_q[1])
  else $error("eviction entry report not two cycles after its outcome");

  evict_report_entry :
  assert property (trk_sf_evict_valid |->
                   (trk_sf_evict_entry[TRK_IDX_W-1] == PIPE[0]) &&
                   entry_evict[trk_sf_evict_entry[LOCAL_W-1:0]] &&
                   (entry_state[trk_sf_evict_entry[LOCAL_W-1:0]] != STATE_FREE))
  else $error("reported eviction entry %0d is not a live eviction", trk_sf_evict_entry);

  // Go to memory only after the filter, its back-invalidates and the eviction
  logic issue_fire;
  logic [LOCAL_W-1:0] issue_entry;

  assign issue_fire  = (trk_mport_valid & mport_trk_ready) != '0;
  assign issue_entry = trk_mport_req.entry[LOCAL_W-1:0];

  issue_after_filter :
  assert property (issue_fire && (entry_coherent_read[issue_entry] || entry_wrback[issue_entry])
                   |-> go_q[issue_entry] && !bi_wait_q[issue_entry] &&
                   !wake_wait_q[issue_entry] && !refused_q[issue_entry])
  else $error("coherent entry %0d issued before the filter let it", issue_entry);

  evict_never_issues :
  assert property ((issue_set & entry_evict) == '0)
  else $error("eviction entries %h issued to memory", issue_set & entry_evict);

  // Free a coherent read only after its DRS take
  logic [  ENTRIES-1:0] retire_early;
  logic [NUM_HOSTS-1:0] take_ambiguous;

  always_comb begin
    retire_early = retire_set & entry_coherent_read & ~taken_q;

    // Count slot matches only for a host that takes, because no other host can fail the check
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      int slot_matches;
      slot_matches = 0;
      if (hport_trk_drs_take[host]) begin
        for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
          slot_matches += int'((entry_state[entry] == STATE_DRS) &&
                          (hport_trk_drs_slot[host] == entry_slot[entry]));
        end
      end
      take_ambiguous[host] = hport_trk_drs_take[host] && (slot_matches > 1);
    end
  end

  retire_from_retire_state :
  assert property ((retire_set & ~retire_state) == '0)
  else $error("entries %h retired outside their retire state", retire_set & ~retire_state);

  read_freed_at_take :
  assert property (retire_early == '0)
  else $error("coherent reads %h retired before their DRS take", retire_early);

  take_matches_once :
  assert property (take_ambiguous == '0)
  else $error("DRS take of hosts %b slot_matches more than one entry", take_ambiguous);

  // Match each take as a compare of its slot with every recorded slot would, a cycle later
  logic [NUM_HOSTS-1:0] take_q;
  logic [NUM_HOSTS-1:0][SLOT_IDX_W-1:0] take_slot_q;
  logic [ENTRIES-1:0] take_expected;
  logic [NUM_HOSTS-1:0] take_out_of_range;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q <= '0;
    end else begin
      take_q <= hport_trk_drs_take;
    end
  end

  always_ff @(posedge clk) begin
    take_slot_q <= hport_trk_drs_slot;
  end

  always_comb begin
    take_expected = '0;
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      take_out_of_range[host] = hport_trk_drs_take[host] &&
          !slot_in_range(hport_trk_drs_slot[host]);
      if (take_q[host]) begin
        for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
          if ((entry_state[entry] == STATE_DRS) && (take_slot_q[host] == entry_slot[entry])) begin
            take_expected[entry] = 1'b1;
          end
        end
      end
    end
  end

  // Hit an entry at its take or, when the take queued, later, and within a bounded wait
  localparam int unsigned TAKE_WAIT_LIMIT = 2 * TAKE_ROWS;

  logic [ENTRIES-1:0] take_owed_q;
  int unsigned take_wait_q[ENTRIES];
  logic [ENTRIES-1:0] take_unowed;
  logic [ENTRIES-1:0] take_overdue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_owed_q <= '0;
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        take_wait_q[entry] <= 0;
      end
    end else begin
      take_owed_q <= (take_owed_q | take_expected) & ~take_hit;
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        take_wait_q[entry] <= ((take_owed_q[entry] || take_expected[entry]) && !take_hit[entry]) ?
            take_wait_q[entry] + 1 : 0;
      end
    end
  end

  always_comb begin
    take_unowed = take_hit & ~(take_owed_q | take_expected);
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      take_overdue[entry] = take_wait_q[entry] >= TAKE_WAIT_LIMIT;
    end
  end

  take_hit_after_take :
  assert property (take_unowed == '0)
  else $error("DRS take hit entries %h with no take of their slot", take_unowed);

  take_hit_in_time :
  assert property (take_overdue == '0)
  else $error("DRS takes of entries %h waited %0d cycles", take_overdue, TAKE_WAIT_LIMIT);

  // Queue a take only behind takes of other slots, and serve it before its slot is allocated again
  logic [TAKE_ROWS-1:0] take_merged;
  logic [TAKE_ROWS-1:0] take_overwritten;

  assign take_merged = take_queued & take_rows & take_row_coherent_read;
  assign take_overwritten = (take_queued | (take_rows & take_row_coherent_read)) & take_row_alloc &
      ~take_grant;

  take_queue_once :
  assert property (take_merged == '0)
  else $error("DRS take of slots %h while an earlier one is queued", take_merged);

  take_served_before_alloc :
  assert property (take_overwritten == '0)
  else $error("slots %h allocated again over a queued take", take_overwritten);

  // Keep every slot in its pipeline's pool, no larger than the half, because the take match keeps
  // one row per entry and drops the pipeline bit
  function automatic logic slot_in_range(input logic [SLOT_IDX_W-1:0] slot);
    return (slot[SLOT_IDX_W-1] == 1'(PIPE)) && (32'(slot[SLOT_IDX_W-2:0]) < ENTRIES);
  endfunction

  alloc_slot_in_range :
  assert property (dec_trk_valid |-> slot_in_range(dec_trk_req.slot))
  else $error("request slot %0d outside the pool of pipeline %0d", dec_trk_req.slot, PIPE);

  take_slot_in_range :
  assert property (take_out_of_range == '0)
  else $error("DRS take of hosts %b outside the pool of pipeline %0d", take_out_of_range, PIPE);

  // Shadow allocation order and completion
  logic [63:0] alloc_sequence_q;
  logic [ENTRIES-1:0][63:0] entry_sequence_q;
  logic [ENTRIES-1:0] shadow_valid_q;
  logic [ENTRIES-1:0] shadow_ok_q;
  logic [ENTRIES-1:0] shadow_wrback_q;
  logic [ENTRIES-1:0] shadow_handed_q;
  logic [ENTRIES-1:0] shadow_woken_q;
  logic [ENTRIES-1:0][LINE_HASH_W:0] shadow_key_q;
  logic [ENTRIES-1:0] shadow_wake;
  logic [ENTRIES-1:0] shadow_free;

  // Private reads wake at their data, coherent reads at their retirement
  assign shadow_wake = (read_hit & ~entry_coherent_read) | write_hit | retire_set | evict_done;
  assign shadow_free = (read_hit & ~entry_coherent_read) | take_free |
      (retire_set & ~entry_write) | evict_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_sequence_q <= '0;
      shadow_valid_q   <= '0;
      shadow_handed_q  <= '0;
      shadow_woken_q   <= '0;
    end else begin
      shadow_woken_q <= shadow_woken_q | shadow_wake;
      shadow_valid_q <= shadow_valid_q & ~shadow_free;
      if (issue_fire) begin
        shadow_handed_q[issue_entry] <= 1'b1;
      end
      // A refused WrBack never reaches memory and counts as handed
      if (sf_trk_result_valid && (sf_trk_result.outcome == SF_REFUSE)) begin
        shadow_handed_q[result_entry] <= 1'b1;
      end
      if (dec_trk_valid) begin
        entry_sequence_q[alloc_index] <= alloc_sequence_q;
        shadow_valid_q[alloc_index] <= 1'b1;
        shadow_ok_q[alloc_index] <= (dec_trk_req.status == STATUS_OK);
        shadow_wrback_q[alloc_index] <= (dec_trk_req.op == OP_WRBACK);
        shadow_handed_q[alloc_index] <= 1'b0;
        shadow_woken_q[alloc_index] <= (dec_trk_req.status != STATUS_OK);
        shadow_key_q[alloc_index] <= {dec_trk_req.coherent, dec_trk_req.line_hash};
      end
      // Evictions never reach memory, and retire only after the older entries they count
      if (evict_alloc_valid) begin
        entry_sequence_q[evict_alloc_index] <= alloc_sequence_q + 64'(dec_trk_valid);
        shadow_valid_q[evict_alloc_index] <= 1'b1;
        shadow_ok_q[evict_alloc_index] <= 1'b0;
        shadow_wrback_q[evict_alloc_index] <= 1'b0;
        shadow_handed_q[evict_alloc_index] <= 1'b1;
        shadow_woken_q[evict_alloc_index] <= 1'b0;
        shadow_key_q[evict_alloc_index] <= evict_alloc_key;
      end
      alloc_sequence_q <= alloc_sequence_q + 64'(dec_trk_valid) + 64'(evict_alloc_valid);
    end
  end

  // Compare the issuing entry with every older entry of its line hash and class
  logic [ENTRIES-1:0] older_unhanded;
  logic [ENTRIES-1:0] older_unwoken;

  always_comb begin
    older_unhanded = '0;
    older_unwoken  = '0;
    if (issue_fire && !shadow_wrback_q[issue_entry]) begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (shadow_valid_q[entry] && (LOCAL_W'(entry) != issue_entry) &&
            (shadow_key_q[entry] == shadow_key_q[issue_entry]) &&
            (entry_sequence_q[entry] < entry_sequence_q[issue_entry])) begin
          older_unhanded[entry] = shadow_ok_q[entry] && !shadow_handed_q[entry];
          older_unwoken[entry]  = !shadow_woken_q[entry];
        end
      end
    end
  end

  issue_in_order :
  assert property (older_unhanded == '0)
  else $error("entry %0d issued ahead of older entries %h", issue_entry, older_unhanded);

  issue_after_wake :
  assert property (older_unwoken == '0)
  else $error("entry %0d issued before older entries %h woke", issue_entry, older_unwoken);

  issue_once :
  assert property (issue_fire |-> shadow_valid_q[issue_entry] && shadow_ok_q[issue_entry] &&
                   !shadow_handed_q[issue_entry])
  else $error("entry %0d issued twice or without a request", issue_entry);

endmodule
