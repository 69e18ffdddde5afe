// Grant stage checker

module slv_qos_chk
  import slv_pkg::*;
#(
    parameter int unsigned NUM_HOSTS     = 8,
    parameter int unsigned NUM_PIPES     = 2,
    parameter int unsigned NUM_MPORTS    = 4,
    parameter int unsigned TRK_ENTRIES   = 256,
    parameter int unsigned DBUF_SLOTS    = 256,
    parameter int unsigned RWD_RESERVE   = 8,
    parameter int unsigned EVICT_RESERVE = 2
) (
    input logic clk,
    input logic rst_n,

    input logic      [NUM_HOSTS-1:0][NUM_PIPES-1:0] hport_qos_req_valid,
    input host_req_t [NUM_HOSTS-1:0][NUM_PIPES-1:0] hport_qos_req,
    input logic      [NUM_HOSTS-1:0][NUM_PIPES-1:0] qos_hport_req_pop,
    input logic      [NUM_HOSTS-1:0][NUM_PIPES-1:0] hport_qos_rwd_valid,
    input host_req_t [NUM_HOSTS-1:0][NUM_PIPES-1:0] hport_qos_rwd,
    input logic      [NUM_HOSTS-1:0][NUM_PIPES-1:0] qos_hport_rwd_pop,

    input logic      [NUM_PIPES-1:0] qos_dec_valid,
    input pipe_req_t [NUM_PIPES-1:0] qos_dec_req,
    input logic                      dcm_qos_hold,

    input logic [NUM_PIPES-1:0][SLOT_IDX_W-1:0] dbuf_qos_slot,

    input logic [NUM_PIPES-1:0][NUM_HOSTS-1:0][3:0] trk_qos_entry_free_count,
    input logic [NUM_PIPES-1:0][NUM_HOSTS-1:0][3:0] dbuf_qos_slot_free_count,

    input qos_host_cfg_t [NUM_HOSTS-1:0]              csr_qos_host_cfg,
    input logic          [          2:0][COUNT_W-1:0] csr_qos_load_threshold,

    input logic [   NUM_PIPES-1:0][COUNT_W-1:0] trk_qos_occupancy,
    input logic [  NUM_MPORTS-1:0][COUNT_W-1:0] mport_qos_queue_count,
    input logic [LOAD_CLASS_W-1:0]              qos_hport_load_class
);

  default clocking @(posedge clk);
  endclocking

  // Waive the mixed reset use, because the assertions only sample rst_n.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  localparam int unsigned TRK_HALF = TRK_ENTRIES / NUM_PIPES;
  localparam int unsigned SLOT_POOL = DBUF_SLOTS / NUM_PIPES;
  localparam int unsigned ENTRY_LIMIT = TRK_HALF - EVICT_RESERVE;

  // Collect the grants of each pipeline
  logic [NUM_PIPES-1:0][2*NUM_HOSTS-1:0] pipe_pops;
  logic [NUM_PIPES-1:0] pipe_granted;
  logic [NUM_HOSTS-1:0][1:0] host_spent;

  always_comb begin
    host_spent = '0;
    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        pipe_pops[pipe][host] = qos_hport_req_pop[host][pipe];
        pipe_pops[pipe][NUM_HOSTS+host] = qos_hport_rwd_pop[host][pipe];
        host_spent[host] += 2'(qos_hport_req_pop[host][pipe] || qos_hport_rwd_pop[host][pipe]);
      end
      pipe_granted[pipe] = |pipe_pops[pipe];
    end
  end

  // Note when the minimums have held for two cycles
  logic [NUM_HOSTS-1:0][15:0] minimum_now;
  logic [NUM_HOSTS-1:0][15:0] minimum_q;
  logic [NUM_HOSTS-1:0][15:0] minimum_q2;
  logic minimum_stable;

  always_comb begin
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      minimum_now[host] = {csr_qos_host_cfg[host].min_entries, csr_qos_host_cfg[host].min_slots};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      minimum_q  <= '0;
      minimum_q2 <= '0;
    end else begin
      minimum_q  <= minimum_now;
      minimum_q2 <= minimum_q;
    end
  end

  assign minimum_stable = (minimum_now == minimum_q) && (minimum_q == minimum_q2);

  // Check each grant against its queue head
  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_pipe
    pipe_req_t expected_next;
    pipe_req_t expected_q;
    logic granted_q;

    one_grant_per_pipe :
    assert property ($onehot0(pipe_pops[pipe]))
    else $error("pipe %0d: more than one grant in a cycle (%b)", pipe, pipe_pops[pipe]);

    no_grant_in_hold :
    assert property (dcm_qos_hold |-> !pipe_granted[pipe])
    else $error("pipe %0d: grant while dcm_qos_hold is high", pipe);

    for (genvar host = 0; host < NUM_HOSTS; host++) begin : g_host
      req_pop_of_valid_head :
      assert property (qos_hport_req_pop[host][pipe] |-> hport_qos_req_valid[host][pipe])
      else $error("pipe %0d: REQ pop of host %0d without a valid head", pipe, host);

      rwd_pop_of_valid_head :
      assert property (qos_hport_rwd_pop[host][pipe] |-> hport_qos_rwd_valid[host][pipe])
      else $error("pipe %0d: RWD pop of host %0d without a valid head", pipe, host);
    end

    // Form the expected grant from the popped head
    always_comb begin
      expected_next = '0;
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        if (qos_hport_req_pop[host][pipe] || qos_hport_rwd_pop[host][pipe]) begin
          expected_next.host = HOST_W'(host);
          expected_next.rwd = qos_hport_rwd_pop[host][pipe];
          expected_next.tag = qos_hport_rwd_pop[host][pipe] ? hport_qos_rwd[host][pipe].tag :
              hport_qos_req[host][pipe].tag;
          expected_next.op = qos_hport_rwd_pop[host][pipe] ? hport_qos_rwd[host][pipe].op :
              hport_qos_req[host][pipe].op;
          expected_next.hpa_line = qos_hport_rwd_pop[host][pipe] ?
              hport_qos_rwd[host][pipe].hpa_line : hport_qos_req[host][pipe].hpa_line;
          expected_next.slot = dbuf_qos_slot[pipe];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        granted_q  <= 1'b0;
        expected_q <= '0;
      end else begin
        granted_q  <= pipe_granted[pipe];
        expected_q <= expected_next;
      end
    end

    grant_registered :
    assert property (qos_dec_valid[pipe] == granted_q)
    else
      $error(
          "pipe %0d: qos_dec_valid %b one cycle after a grant of %b",
          pipe,
          qos_dec_valid[pipe],
          granted_q
      );

    grant_carries_head :
    assert property (qos_dec_valid[pipe] |-> (qos_dec_req[pipe] == expected_q))
    else
      $error(
          "pipe %0d: qos_dec_req %p differs from the popped head %p",
          pipe,
          qos_dec_req[pipe],
          expected_q
      );

    // Count what is charged to each host
    int entry_used_q[NUM_HOSTS];
    int slot_used_q [NUM_HOSTS];
    int entry_total;
    int slot_total;

    always_comb begin
      entry_total = 0;
      slot_total  = 0;
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        entry_total += entry_used_q[host];
        slot_total += slot_used_q[host];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
          entry_used_q[host] <= 0;
          slot_used_q[host]  <= 0;
        end
      end else begin
        for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
          entry_used_q[host] <= entry_used_q[host] + int'(pipe_pops[pipe][host]
              || pipe_pops[pipe][NUM_HOSTS+host]) - int'(trk_qos_entry_free_count[pipe][host]);
          slot_used_q[host] <= slot_used_q[host] + int'(pipe_pops[pipe][host]
              || pipe_pops[pipe][NUM_HOSTS+host]) - int'(dbuf_qos_slot_free_count[pipe][host]);
        end
      end
    end

    entry_pool_bound :
    assert property (entry_total <= int'(ENTRY_LIMIT))
    else
      $error(
          "pipe %0d: %0d entries charged, above the %0d requests may use",
          pipe,
          entry_total,
          ENTRY_LIMIT
      );

    slot_pool_bound :
    assert property (slot_total <= int'(SLOT_POOL))
    else $error("pipe %0d: %0d slots charged, above the pool of %0d", pipe, slot_total, SLOT_POOL);

    // Check that a grant above its minimum fits the shared pool
    // Only the RWD channel may go on into the RWD reserve. The check is skipped while a minimum is
    // changing, and the frees counted here at once keep it on the safe side.
    int   entry_charge_after;
    int   slot_charge_after;
    logic req_over_entry_min;
    logic rwd_over_entry_min;
    logic req_over_slot_min;
    logic rwd_over_slot_min;

    always_comb begin
      entry_charge_after = 0;
      slot_charge_after  = 0;
      req_over_entry_min = 1'b0;
      rwd_over_entry_min = 1'b0;
      req_over_slot_min  = 1'b0;
      rwd_over_slot_min  = 1'b0;
      for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
        int entry_after;
        int slot_after;
        int entry_min;
        int slot_min;
        entry_min = int'(csr_qos_host_cfg[host].min_entries);
        slot_min = int'(csr_qos_host_cfg[host].min_slots);
        entry_after = entry_used_q[host] + int'(pipe_pops[pipe][host] || pipe_pops[pipe][NUM_HOSTS+host])
                      - int'(trk_qos_entry_free_count[pipe][host]);
        slot_after = slot_used_q[host] + int'(pipe_pops[pipe][host] || pipe_pops[pipe][NUM_HOSTS+host])
                     - int'(dbuf_qos_slot_free_count[pipe][host]);
        entry_charge_after += (entry_after > entry_min) ? entry_after : entry_min;
        slot_charge_after += (slot_after > slot_min) ? slot_after : slot_min;
        if (entry_used_q[host] >= entry_min) begin
          req_over_entry_min |= pipe_pops[pipe][host];
          rwd_over_entry_min |= pipe_pops[pipe][NUM_HOSTS+host];
        end
        if (slot_used_q[host] >= slot_min) begin
          req_over_slot_min |= pipe_pops[pipe][host];
          rwd_over_slot_min |= pipe_pops[pipe][NUM_HOSTS+host];
        end
      end
    end

    req_entry_outside_reserve :
    assert property (minimum_stable && req_over_entry_min
                     |-> entry_charge_after <= int'(ENTRY_LIMIT) - int'(RWD_RESERVE))
    else
      $error(
          "pipe %0d: REQ grant takes an entry from the RWD reserve (charge %0d)",
          pipe,
          entry_charge_after
      );

    rwd_entry_within_reserve :
    assert property (minimum_stable && rwd_over_entry_min
                     |-> entry_charge_after <= int'(ENTRY_LIMIT))
    else
      $error("pipe %0d: RWD grant beyond the RWD reserve (charge %0d)", pipe, entry_charge_after);

    req_slot_outside_reserve :
    assert property (minimum_stable && req_over_slot_min
                     |-> slot_charge_after <= int'(SLOT_POOL) - int'(RWD_RESERVE))
    else
      $error(
          "pipe %0d: REQ grant takes a slot from the RWD reserve (charge %0d)",
          pipe,
          slot_charge_after
      );

    rwd_slot_within_reserve :
    assert property (minimum_stable && rwd_over_slot_min |-> slot_charge_after <= int'(SLOT_POOL))
    else $error("pipe %0d: RWD grant beyond the RWD reserve (charge %0d)", pipe, slot_charge_after);

    for (genvar host = 0; host < NUM_HOSTS; host++) begin : g_free
      entry_free_of_charged :
      assert property (int'(trk_qos_entry_free_count[pipe][host]) <= entry_used_q[host])
      else
        $error(
            "pipe %0d: host %0d frees %0d entries with %0d charged",
            pipe,
            host,
            trk_qos_entry_free_count[pipe][host],
            entry_used_q[host]
        );

      slot_free_of_charged :
      assert property (int'(dbuf_qos_slot_free_count[pipe][host]) <= slot_used_q[host])
      else
        $error(
            "pipe %0d: host %0d frees %0d slots with %0d charged",
            pipe,
            host,
            dbuf_qos_slot_free_count[pipe][host],
            slot_used_q[host]
        );
    end
  end

  // Take a burst of 0 as 1
  longint burst_taken[NUM_HOSTS];

  always_comb begin
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      burst_taken[host] = (csr_qos_host_cfg[host].burst == '0) ? 1
                          : longint'(csr_qos_host_cfg[host].burst);
    end
  end

  // Model each token bucket in 1/256 tokens
  for (genvar host = 0; host < NUM_HOSTS; host++) begin : g_bucket
    longint level_q;
    longint level_next;
    logic   regulated;

    assign regulated = (csr_qos_host_cfg[host].rate != '0);

    always_comb begin
      level_next = level_q - 256 * longint'(host_spent[host]) + longint'(csr_qos_host_cfg[host].rate);
      if (level_next > 256 * burst_taken[host]) begin
        level_next = 256 * burst_taken[host];
      end
      if (!regulated) begin
        level_next = 0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        level_q <= 0;
      end else begin
        level_q <= level_next;
      end
    end

    grant_within_bucket :
    assert property (regulated |-> (256 * longint'(host_spent[host]) <= level_q))
    else $error("host %0d: %0d grants with %0d/256 tokens", host, host_spent[host], level_q);
  end

  // Hold each regulated host to rate x T + burst + 1 over every interval
  // The grants left are tracked in 1/256 tokens as the minimum over all interval starts. A change
  // of rate or burst starts every interval afresh, so the bound applies to each setting.
  for (genvar host = 0; host < NUM_HOSTS; host++) begin : g_rate
    longint allowance_q;
    longint allowance_now;
    longint allowance_full;
    longint allowance_next;
    logic regulated;
    logic setting_changed;
    logic [$bits(csr_qos_host_cfg[host].rate)-1:0] rate_q;
    logic [$bits(csr_qos_host_cfg[host].burst)-1:0] burst_q;

    assign regulated = (csr_qos_host_cfg[host].rate != '0);
    assign setting_changed = (csr_qos_host_cfg[host].rate != rate_q)
                             || (csr_qos_host_cfg[host].burst != burst_q);
    assign allowance_full = 256 * (burst_taken[host] + 1) + longint'(csr_qos_host_cfg[host].rate);
    assign allowance_now = (!regulated || setting_changed) ? allowance_full : allowance_q;

    always_comb begin
      allowance_next = allowance_now - 256 * longint'(host_spent[host]);
      if (allowance_next > allowance_full - longint'(csr_qos_host_cfg[host].rate)) begin
        allowance_next = allowance_full - longint'(csr_qos_host_cfg[host].rate);
      end
      allowance_next += longint'(csr_qos_host_cfg[host].rate);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        allowance_q <= 0;
        rate_q <= '0;
        burst_q <= '0;
      end else begin
        allowance_q <= allowance_next;
        rate_q <= csr_qos_host_cfg[host].rate;
        burst_q <= csr_qos_host_cfg[host].burst;
      end
    end

    regulated_rate_bound :
    assert property (regulated && (host_spent[host] != '0)
                     |-> (256 * longint'(host_spent[host]) <= allowance_now))
    else
      $error(
          "host %0d: %0d grants with %0d/256 left of rate %0d/256 x T + burst %0d + 1",
          host,
          host_spent[host],
          allowance_now,
          csr_qos_host_cfg[host].rate,
          burst_taken[host]
      );
  end

  // Check the load class two cycles after its inputs
  int total;
  int total_q;
  logic [LOAD_CLASS_W-1:0] class_expected;

  always_comb begin
    total = 0;
    for (int unsigned pipe = 0; pipe < NUM_PIPES; pipe++) begin
      total += int'(trk_qos_occupancy[pipe]);
    end
    for (int unsigned port = 0; port < NUM_MPORTS; port++) begin
      total += int'(mport_qos_queue_count[port]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_q <= 0;
    end else begin
      total_q <= total;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_expected <= '0;
    end else if (total_q < int'(csr_qos_load_threshold[0])) begin
      class_expected <= 2'd0;
    end else if (total_q < int'(csr_qos_load_threshold[1])) begin
      class_expected <= 2'd1;
    end else if (total_q < int'(csr_qos_load_threshold[2])) begin
      class_expected <= 2'd2;
    end else begin
      class_expected <= 2'd3;
    end
  end

  load_class_from_occupancy :
  assert property (qos_hport_load_class == class_expected)
  else $error("load class %0d, expected %0d", qos_hport_load_class, class_expected);

endmodule
