// Grant stage proof harness

module slv_qos_formal
  import slv_pkg::*;
#(
    parameter int unsigned NUM_HOSTS = 2,
    parameter int unsigned TRK_ENTRIES = 4,
    parameter int unsigned DBUF_SLOTS = 4,
    parameter int unsigned RWD_RESERVE = 1,
    parameter int unsigned EVICT_RESERVE = 1,
    parameter int unsigned WAIT_BOUND = 16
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

    input logic [NUM_HOSTS-1:0][7:0] host_weight
);

  localparam int unsigned ENTRY_LIMIT = TRK_ENTRIES - EVICT_RESERVE;
  localparam int unsigned COUNT_LOCAL_W = 4;
  localparam int unsigned WAIT_W = $clog2(WAIT_BOUND + 2);

  // Hold reset for the first cycle
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // Unregulated hosts without minimums, weights from the environment
  qos_host_cfg_t [NUM_HOSTS-1:0] host_cfg;

  always_comb begin
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      host_cfg[host] = '0;
      host_cfg[host].weight = host_weight[host];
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

  // Count the cycles that the watched host's write waits with room in the pool
  logic watch_q;
  logic [NUM_HOSTS-1:0][7:0] weight_q;
  logic room;
  logic watch_waiting;
  logic [WAIT_W-1:0] wait_q;

  always_ff @(posedge clk) begin
    watch_q  <= watch_host;
    weight_q <= host_weight;
  end

  assign room = (entry_total < COUNT_LOCAL_W'(ENTRY_LIMIT)) &&
      (slot_total < COUNT_LOCAL_W'(DBUF_SLOTS));
  assign watch_waiting = rwd_valid[watch_host] && !rwd_pop[watch_host][0] && room;

  always_ff @(posedge clk) begin
    if (!rst_n || !watch_waiting) begin
      wait_q <= '0;
    end else if (wait_q != '1) begin
      wait_q <= wait_q + 1'b1;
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

  // Keep the reserve for writes
  always_comb begin
    if (rst_n) begin
      assert (!req_granted || ((entry_total < COUNT_LOCAL_W'(ENTRY_LIMIT - RWD_RESERVE)) &&
                               (slot_total < COUNT_LOCAL_W'(DBUF_SLOTS - RWD_RESERVE))));
      assert (!rwd_granted || room);
    end
  end

  // Grant a waiting write within the bound
`ifdef SLV_FORMAL_PROGRESS
  always_comb begin
    if (rst_n) begin
      assert (wait_q < WAIT_W'(WAIT_BOUND));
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
  logic grant_q;
  logic [COUNT_LOCAL_W-1:0] entry_used_sum_q;
  logic [COUNT_LOCAL_W-1:0] slot_used_sum_q;
  logic [COUNT_LOCAL_W-1:0] entry_used_sum;
  logic [COUNT_LOCAL_W-1:0] slot_used_sum;

  // Sum what the accounts hold
  always_comb begin
    entry_used_sum = '0;
    slot_used_sum  = '0;
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      entry_used_sum += COUNT_LOCAL_W'(u_qos.g_account[0].u_entry_account.used_q[host]);
      slot_used_sum += COUNT_LOCAL_W'(u_qos.g_account[0].u_slot_account.used_q[host]);
    end
  end

  // Keep the values the accounts register
  always_ff @(posedge clk) begin
    started_q <= rst_n;
    grant_q <= req_granted || rwd_granted;
    entry_used_sum_q <= entry_used_sum;
    slot_used_sum_q <= slot_used_sum;
  end

  // Compare from the second cycle after reset, when the first charge sum is in
  always_comb begin
    if (rst_n && started_q) begin
      assert (!u_qos.g_account[0].u_entry_account.settle_q);
      assert (!u_qos.g_account[0].u_slot_account.settle_q);
      assert (u_qos.g_account[0].u_entry_account.min_q == '0);
      assert (u_qos.g_account[0].u_slot_account.min_q == '0);
      assert (u_qos.g_account[0].u_entry_account.grant_cost_q == grant_q);
      assert (u_qos.g_account[0].u_slot_account.grant_cost_q == grant_q);
      assert (COUNT_LOCAL_W'(u_qos.g_account[0].u_entry_account.charge_sum_q) == entry_used_sum_q);
      assert (COUNT_LOCAL_W'(u_qos.g_account[0].u_slot_account.charge_sum_q) == slot_used_sum_q);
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
      cover (wait_q == WAIT_W'(WAIT_BOUND - 1));
    end
  end

endmodule
