// Grant stage proof harness

module slv_qos_formal
  import slv_pkg::*;
#(
    parameter int unsigned NUM_HOSTS = 2,
    parameter int unsigned TRK_ENTRIES = 4,
    parameter int unsigned DBUF_SLOTS = 4,
    parameter int unsigned RWD_RESERVE = 1,
    parameter int unsigned EVICT_RESERVE = 1,
    parameter int unsigned WAIT_BOUND = 16,
    parameter int unsigned MIN_WAIT_BOUND = 30
) (
    input logic clk,

    // Any one host, held for the whole trace
    input logic watch_host,

    input logic      [NUM_HOSTS-1:0] req_valid,
    input host_req_t [NUM_HOSTS-1:0] req_head,
    input logic      [NUM_HOSTS-1:0] rwd_valid,
    input host_req_t [NUM_HOSTS-1:0] rwd_head,

    input logic [NUM_HOSTS-1:0][3:0] entry_free_count,
    input logic [NUM_HOSTS-1:0][3:0] slot_free_count,

    // Settings, held after reset
    input logic [NUM_HOSTS-1:0][7:0] host_weight,
    input logic [NUM_HOSTS-1:0][7:0] host_min_entries,
    input logic [NUM_HOSTS-1:0][7:0] host_min_slots
);

  localparam int unsigned ENTRY_LIMIT = TRK_ENTRIES - EVICT_RESERVE;
  localparam int unsigned REQ_ENTRY_LIMIT = ENTRY_LIMIT - RWD_RESERVE;
  localparam int unsigned REQ_SLOT_LIMIT = DBUF_SLOTS - RWD_RESERVE;
  localparam int unsigned COUNT_LOCAL_W = 4;
  localparam int unsigned CHARGE_W = 10;
  localparam int unsigned WAIT_W = $clog2(MIN_WAIT_BOUND + 2);

  // Hold reset for the first cycle
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // Unregulated hosts, weights and minimums from the environment
  qos_host_cfg_t [NUM_HOSTS-1:0] host_cfg;

  always_comb begin
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      host_cfg[host] = '0;
      host_cfg[host].weight = host_weight[host];
      host_cfg[host].min_entries = host_min_entries[host];
      host_cfg[host].min_slots = host_min_slots[host];
    end
  end

  // Unit under proof
  logic      [   NUM_HOSTS-1:0][0:0] req_pop;
  logic      [   NUM_HOSTS-1:0][0:0] rwd_pop;
  logic      [             0:0]      qos_dec_valid;
  pipe_req_t [             0:0]      qos_dec_req;
  logic      [LOAD_CLASS_W-1:0]      load_class;

  slv_qos #(
      .NUM_HOSTS    (NUM_HOSTS),
      .NUM_PIPES    (1),
      .NUM_MPORTS   (1),
      .TRK_ENTRIES  (TRK_ENTRIES),
      .DBUF_SLOTS   (DBUF_SLOTS),
      .RWD_RESERVE  (RWD_RESERVE),
      .EVICT_RESERVE(EVICT_RESERVE)
  ) u_qos (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .hport_qos_req_valid     (req_valid),
      .hport_qos_req           (req_head),
      .qos_hport_req_pop       (req_pop),
      .hport_qos_rwd_valid     (rwd_valid),
      .hport_qos_rwd           (rwd_head),
      .qos_hport_rwd_pop       (rwd_pop),
      .qos_dec_valid           (qos_dec_valid),
      .qos_dec_req             (qos_dec_req),
      .dcm_qos_hold            (1'b0),
      .trk_qos_entry_free_count(entry_free_count),
      .dbuf_qos_slot_free_count(slot_free_count),
      .csr_qos_host_cfg        (host_cfg),
      .csr_qos_load_threshold  ('0),
      .trk_qos_occupancy       ('0),
      .mport_qos_queue_count   ('0),
      .qos_hport_load_class    (load_class)
  );

  // Count what each host holds, from grants and returns
  logic [NUM_HOSTS-1:0][COUNT_LOCAL_W-1:0] entry_held_q;
  logic [NUM_HOSTS-1:0][COUNT_LOCAL_W-1:0] slot_held_q;
  logic [COUNT_LOCAL_W-1:0] entry_total;
  logic [COUNT_LOCAL_W-1:0] slot_total;
  logic [NUM_HOSTS-1:0] granted;
  logic req_granted;
  logic rwd_granted;

  always_comb begin
    entry_total = '0;
    slot_total  = '0;
    req_granted = 1'b0;
    rwd_granted = 1'b0;
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      entry_total += entry_held_q[host];
      slot_total += slot_held_q[host];
      granted[host] = req_pop[host][0] || rwd_pop[host][0];
      req_granted |= req_pop[host][0];
      rwd_granted |= rwd_pop[host][0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_held_q <= '0;
      slot_held_q  <= '0;
    end else begin
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        entry_held_q[host] <= entry_held_q[host] + COUNT_LOCAL_W'(granted[host]) -
            entry_free_count[host];
        slot_held_q[host] <= slot_held_q[host] + COUNT_LOCAL_W'(granted[host]) -
            slot_free_count[host];
      end
    end
  end

  // Charge each host the larger of its holding and its minimum
  logic [NUM_HOSTS-1:0] entry_below_min;
  logic [NUM_HOSTS-1:0] slot_below_min;
  logic [CHARGE_W-1:0] entry_charge;
  logic [CHARGE_W-1:0] slot_charge;
  logic [CHARGE_W-1:0] entry_beyond_min;
  logic [CHARGE_W-1:0] slot_beyond_min;
  logic [CHARGE_W-1:0] min_entry_sum;
  logic [CHARGE_W-1:0] min_slot_sum;

  always_comb begin
    entry_charge = '0;
    slot_charge = '0;
    entry_beyond_min = '0;
    slot_beyond_min = '0;
    min_entry_sum = '0;
    min_slot_sum = '0;
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      entry_below_min[host] = CHARGE_W'(entry_held_q[host]) < CHARGE_W'(host_min_entries[host]);
      slot_below_min[host] = CHARGE_W'(slot_held_q[host]) < CHARGE_W'(host_min_slots[host]);
      min_entry_sum += CHARGE_W'(host_min_entries[host]);
      min_slot_sum += CHARGE_W'(host_min_slots[host]);
      if (entry_below_min[host]) begin
        entry_charge += CHARGE_W'(host_min_entries[host]);
      end else begin
        entry_charge += CHARGE_W'(entry_held_q[host]);
        entry_beyond_min += CHARGE_W'(entry_held_q[host]) - CHARGE_W'(host_min_entries[host]);
      end
      if (slot_below_min[host]) begin
        slot_charge += CHARGE_W'(host_min_slots[host]);
      end else begin
        slot_charge += CHARGE_W'(slot_held_q[host]);
        slot_beyond_min += CHARGE_W'(slot_held_q[host]) - CHARGE_W'(host_min_slots[host]);
      end
    end
  end

  // Find room for the watched host's heads
  // A write has room by the eligibility rules. A read is only bounded while no host holds or is
  // granted anything beyond its minimum. The charges are then the minimums alone, so the read
  // bound fails if the reservations can fill the shared pool. Traffic beyond the minimums can
  // hold a read back for longer, because the accounts see frees two cycles late.
  logic watch_q;
  logic [NUM_HOSTS-1:0][7:0] weight_q;
  logic [NUM_HOSTS-1:0][7:0] min_entries_q;
  logic [NUM_HOSTS-1:0][7:0] min_slots_q;
  logic pool_room;
  logic rwd_room;
  logic req_room;
  logic beyond_grant;

  always_ff @(posedge clk) begin
    watch_q  <= watch_host;
    weight_q <= host_weight;
    min_entries_q <= host_min_entries;
    min_slots_q <= host_min_slots;
  end

  assign pool_room = (entry_total < COUNT_LOCAL_W'(ENTRY_LIMIT)) &&
      (slot_total < COUNT_LOCAL_W'(DBUF_SLOTS));
  assign rwd_room =
      ((entry_charge < CHARGE_W'(ENTRY_LIMIT)) ||
       (entry_below_min[watch_host] && (entry_charge <= CHARGE_W'(ENTRY_LIMIT)))) &&
      ((slot_charge < CHARGE_W'(DBUF_SLOTS)) ||
       (slot_below_min[watch_host] && (slot_charge <= CHARGE_W'(DBUF_SLOTS))));
  assign beyond_grant = |(granted & ~(entry_below_min & slot_below_min));
  assign req_room = (entry_beyond_min == '0) && (slot_beyond_min == '0) && !beyond_grant;

  // Count the cycles that the watched host's heads wait with room
  logic rwd_waiting;
  logic req_waiting;
  logic [WAIT_W-1:0] rwd_wait_q;
  logic [WAIT_W-1:0] req_wait_q;

  assign rwd_waiting = rwd_valid[watch_host] && !rwd_pop[watch_host][0] && rwd_room;
  assign req_waiting = req_valid[watch_host] && !req_pop[watch_host][0] && req_room;

  always_ff @(posedge clk) begin
    if (!rst_n || !rwd_waiting) begin
      rwd_wait_q <= '0;
    end else if (rwd_wait_q != '1) begin
      rwd_wait_q <= rwd_wait_q + 1'b1;
    end
    if (!rst_n || !req_waiting) begin
      req_wait_q <= '0;
    end else if (req_wait_q != '1) begin
      req_wait_q <= req_wait_q + 1'b1;
    end
  end

  // Constrain the environment
  logic [NUM_HOSTS-1:0] req_valid_q;
  logic [NUM_HOSTS-1:0] rwd_valid_q;
  logic [NUM_HOSTS-1:0] req_pop_q;
  logic [NUM_HOSTS-1:0] rwd_pop_q;

  always_ff @(posedge clk) begin
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      req_valid_q[host] <= rst_n && req_valid[host];
      rwd_valid_q[host] <= rst_n && rwd_valid[host];
      req_pop_q[host]   <= req_pop[host][0];
      rwd_pop_q[host]   <= rwd_pop[host][0];
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (watch_host == watch_q);
      assume (host_weight == weight_q);
      assume (host_min_entries == min_entries_q);
      assume (host_min_slots == min_slots_q);

      // Keep the minimums within the register block's QOS_MIN limits
      assume (min_entry_sum <= CHARGE_W'(REQ_ENTRY_LIMIT - 1));
      assume (min_slot_sum <= CHARGE_W'(REQ_SLOT_LIMIT - 1));
`ifdef SLV_FORMAL_NO_MINIMUMS
      // Leave the minimums to the k-induction task, since PDR does not close the bounds with them
      assume ((min_entry_sum == '0) && (min_slot_sum == '0));
`endif
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        // Keep a queue head until it is popped, and return only what is held
        assume (!req_valid_q[host] || req_pop_q[host] || req_valid[host]);
        assume (!rwd_valid_q[host] || rwd_pop_q[host] || rwd_valid[host]);
        assume (entry_free_count[host] <= entry_held_q[host]);
        assume (slot_free_count[host] <= slot_held_q[host]);
`ifdef SLV_FORMAL_PROGRESS
        assume (host_weight[host] <= 8'd1);
`else
        assume (host_weight[host] <= 8'd3);
`endif
      end
    end else begin
      assume (req_valid == '0);
      assume (rwd_valid == '0);
      assume (entry_free_count == '0);
      assume (slot_free_count == '0);
    end
  end

  // Keep the pools and the reserve for writes
  // A grant within the host's minimum draws on its own reservation, which the charges already
  // count, so it needs only room in the pool.
  always_comb begin
    if (rst_n) begin
      assert (!(req_granted || rwd_granted) || pool_room);
      assert (entry_charge <= CHARGE_W'(ENTRY_LIMIT));
      assert (slot_charge <= CHARGE_W'(DBUF_SLOTS));
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        assert (!req_pop[host][0] || entry_below_min[host] ||
                (entry_charge < CHARGE_W'(REQ_ENTRY_LIMIT)));
        assert (!req_pop[host][0] || slot_below_min[host] ||
                (slot_charge < CHARGE_W'(REQ_SLOT_LIMIT)));
        assert (!rwd_pop[host][0] || entry_below_min[host] ||
                (entry_charge < CHARGE_W'(ENTRY_LIMIT)));
        assert (!rwd_pop[host][0] || slot_below_min[host] ||
                (slot_charge < CHARGE_W'(DBUF_SLOTS)));
      end
    end
  end

  // Grant a waiting head within the bound
  // A write goes in by the sixth cycle in which the pools accept it. The other host can take
  // three of them on its credit, the watched host one for its own REQ, and the other host one
  // more. With minimums, five cycles can pass between two of them: two until a free reaches the
  // charge sum, one for a grant to a host below its minimum (its own compare sees the free a
  // cycle before the sum does), and two for the free of that grant. That gives 6 x 5 = 30.
  logic no_minimum;

  assign no_minimum = (min_entry_sum == '0) && (min_slot_sum == '0);

`ifdef SLV_FORMAL_PROGRESS
  always_comb begin
    if (rst_n) begin
      assert (rwd_wait_q < WAIT_W'(no_minimum ? WAIT_BOUND : MIN_WAIT_BOUND));
      assert (req_wait_q < WAIT_W'(WAIT_BOUND));
    end
  end
`endif

  // Bound each arbiter credit
  // The credit lies between one weight of debt and two weights of turns.
  localparam int unsigned CREDIT_W = $bits(host_weight[0]) + 2;
  localparam int unsigned CHECK_W = CREDIT_W + 2;

  logic other_host;
  logic signed [CHECK_W-1:0] credit[NUM_HOSTS];
  logic signed [CHECK_W-1:0] round_turns[NUM_HOSTS];
  logic floor_grant;
  logic held_round_grant;

  assign other_host = !watch_host;

  always_comb begin
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      credit[host] = CHECK_W'($signed(u_qos.g_arb[0].u_wrr.credit_q[host]));
      round_turns[host] = (weight_q[host] == '0) ? CHECK_W'(1) : CHECK_W'(weight_q[host]);
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        assert (credit[host] >= -round_turns[host]);
        assert (credit[host] <= 2 * round_turns[host]);
      end
    end
  end

  // Grant a write at the debt floor, or in debt while a refused host holds the round open
  assign floor_grant = rwd_pop[watch_host][0] && (credit[watch_host] == -round_turns[watch_host]);
  assign held_round_grant = rwd_pop[watch_host][0] && (credit[watch_host] <= 0) &&
      (req_valid[other_host] || rwd_valid[other_host]) && (credit[other_host] > 0);

  // Tie the accounts to the harness counts
  // k-induction needs these invariants, because without them it starts from account states that
  // no trace reaches. Only the induction tasks assert them.
`ifdef SLV_FORMAL_INDUCTION
  logic started_q = 1'b0;
  logic settled_q = 1'b0;
  logic entry_grant_cost;
  logic slot_grant_cost;
  logic entry_grant_cost_q;
  logic slot_grant_cost_q;
  logic [CHARGE_W-1:0] entry_account_charge;
  logic [CHARGE_W-1:0] slot_account_charge;
  logic [CHARGE_W-1:0] entry_account_charge_q;
  logic [CHARGE_W-1:0] slot_account_charge_q;

  // Charge what the accounts hold, and find grants beyond the minimums
  always_comb begin
    entry_account_charge = '0;
    slot_account_charge = '0;
    entry_grant_cost = 1'b0;
    slot_grant_cost = 1'b0;
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      automatic logic [CHARGE_W-1:0] entry_used =
          CHARGE_W'(u_qos.g_account[0].u_entry_account.used_q[host]);
      automatic logic [CHARGE_W-1:0] slot_used =
          CHARGE_W'(u_qos.g_account[0].u_slot_account.used_q[host]);

      if (entry_used < CHARGE_W'(host_min_entries[host])) begin
        entry_account_charge += CHARGE_W'(host_min_entries[host]);
      end else begin
        entry_account_charge += entry_used;
        entry_grant_cost |= granted[host];
      end
      if (slot_used < CHARGE_W'(host_min_slots[host])) begin
        slot_account_charge += CHARGE_W'(host_min_slots[host]);
      end else begin
        slot_account_charge += slot_used;
        slot_grant_cost |= granted[host];
      end
    end
  end

  // Keep the values the accounts register
  always_ff @(posedge clk) begin
    started_q <= rst_n;
    settled_q <= started_q;
    entry_grant_cost_q <= entry_grant_cost;
    slot_grant_cost_q <= slot_grant_cost;
    entry_account_charge_q <= entry_account_charge;
    slot_account_charge_q <= slot_account_charge;
  end

  // Follow the minimums into the accounts
  // The accounts reset their minimums to 0 and take the driven ones in the first cycle after
  // reset. An account whose minimums are not all 0 then settles in the second cycle, and its
  // charge sum holds the minimums from the third.
  always_comb begin
    if (rst_n && !started_q) begin
      assert (u_qos.g_account[0].u_entry_account.settle_q);
      assert (u_qos.g_account[0].u_slot_account.settle_q);
      assert (u_qos.g_account[0].u_entry_account.min_q == '0);
      assert (u_qos.g_account[0].u_slot_account.min_q == '0);
    end
    if (rst_n && started_q) begin
      assert (u_qos.g_account[0].u_entry_account.min_q == host_min_entries);
      assert (u_qos.g_account[0].u_slot_account.min_q == host_min_slots);
      assert (u_qos.g_account[0].u_entry_account.settle_q ==
              (!settled_q && (host_min_entries != '0)));
      assert (u_qos.g_account[0].u_slot_account.settle_q ==
              (!settled_q && (host_min_slots != '0)));
    end
    if (rst_n && started_q && !u_qos.g_account[0].u_entry_account.settle_q) begin
      assert (u_qos.g_account[0].u_entry_account.grant_cost_q == entry_grant_cost_q);
      assert (CHARGE_W'(u_qos.g_account[0].u_entry_account.charge_sum_q) ==
              entry_account_charge_q);
    end
    if (rst_n && started_q && !u_qos.g_account[0].u_slot_account.settle_q) begin
      assert (u_qos.g_account[0].u_slot_account.grant_cost_q == slot_grant_cost_q);
      assert (CHARGE_W'(u_qos.g_account[0].u_slot_account.charge_sum_q) ==
              slot_account_charge_q);
    end
    if (rst_n) begin
      assert (entry_total <= COUNT_LOCAL_W'(ENTRY_LIMIT));
      assert (slot_total <= COUNT_LOCAL_W'(DBUF_SLOTS));
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        assert (entry_held_q[host] <= COUNT_LOCAL_W'(ENTRY_LIMIT));
        assert (slot_held_q[host] <= COUNT_LOCAL_W'(DBUF_SLOTS));
        assert (COUNT_LOCAL_W'(u_qos.g_account[0].u_entry_account.used_q[host]) ==
                entry_held_q[host] + u_qos.g_account[0].u_entry_account.free_q[host]);
        assert (COUNT_LOCAL_W'(u_qos.g_account[0].u_slot_account.used_q[host]) ==
                slot_held_q[host] + u_qos.g_account[0].u_slot_account.free_q[host]);
      end
    end
  end
`endif

  // Reach the interesting cases
  always_comb begin
    if (rst_n) begin
      cover (floor_grant);
      cover (held_round_grant);
      cover (rwd_pop[watch_host][0] && (entry_total == COUNT_LOCAL_W'(ENTRY_LIMIT - RWD_RESERVE)) &&
             (entry_held_q[watch_host] == '0));
      cover (rwd_wait_q == WAIT_W'(WAIT_BOUND - 1));
      cover (req_waiting && granted[other_host]);
      cover (req_pop[watch_host][0] && entry_below_min[watch_host] &&
             (entry_charge == CHARGE_W'(ENTRY_LIMIT)));
      cover (req_pop[watch_host][0] && (host_min_entries[watch_host] == '0) &&
             (host_min_entries[other_host] == 8'(REQ_ENTRY_LIMIT - 1)) &&
             (host_min_slots[other_host] == 8'(REQ_SLOT_LIMIT - 1)));
    end
  end

endmodule
