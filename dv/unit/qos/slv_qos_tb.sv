// Grant stage unit testbench

module slv_qos_tb
  import slv_pkg::*;
#(
    parameter int unsigned NUM_HOSTS     = 8,
    parameter int unsigned NUM_PIPES     = 2,
    parameter int unsigned TRK_ENTRIES   = 256,
    parameter int unsigned DBUF_SLOTS    = 256,
    parameter int unsigned RWD_RESERVE   = 8,
    parameter int unsigned EVICT_RESERVE = 2
);

  localparam int unsigned NUM_MPORTS = 4;
  localparam int unsigned ENTRY_POOL = TRK_ENTRIES / NUM_PIPES;
  localparam int unsigned SLOT_POOL = DBUF_SLOTS / NUM_PIPES;
  localparam int unsigned FREE_MAX = 15;
  localparam int unsigned WINDOW = 8192;
  localparam int unsigned SHARE_PERCENT = 90;
  localparam int unsigned WATCHDOG_CYCLES = 3000;

  // Frees may reach the accounting up to this many cycles late, so rules that depend on
  // eligibility are checked only where the last LAG cycles of frees do not change it.
  localparam int unsigned LAG = 4;
  localparam int unsigned POOLS = 2;
  localparam int unsigned ENTRIES_POOL = 0;
  localparam int unsigned SLOTS_POOL = 1;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Grant stage ports
  logic          [   NUM_HOSTS-1:0][NUM_PIPES-1:0]      hport_qos_req_valid;
  host_req_t     [   NUM_HOSTS-1:0][NUM_PIPES-1:0]      hport_qos_req;
  logic          [   NUM_HOSTS-1:0][NUM_PIPES-1:0]      qos_hport_req_pop;
  logic          [   NUM_HOSTS-1:0][NUM_PIPES-1:0]      hport_qos_rwd_valid;
  host_req_t     [   NUM_HOSTS-1:0][NUM_PIPES-1:0]      hport_qos_rwd;
  logic          [   NUM_HOSTS-1:0][NUM_PIPES-1:0]      qos_hport_rwd_pop;
  logic          [   NUM_PIPES-1:0]                     qos_dec_valid;
  pipe_req_t     [   NUM_PIPES-1:0]                     qos_dec_req;
  logic                                                 dcm_qos_hold;
  logic          [   NUM_PIPES-1:0][SLOT_IDX_W-1:0]     dbuf_qos_slot;
  logic          [   NUM_PIPES-1:0][NUM_HOSTS-1:0][3:0] trk_qos_entry_free_count;
  logic          [   NUM_PIPES-1:0][NUM_HOSTS-1:0][3:0] dbuf_qos_slot_free_count;
  qos_host_cfg_t [   NUM_HOSTS-1:0]                     csr_qos_host_cfg;
  logic          [             2:0][  COUNT_W-1:0]      csr_qos_load_threshold;
  logic          [   NUM_PIPES-1:0][  COUNT_W-1:0]      trk_qos_occupancy;
  logic          [  NUM_MPORTS-1:0][  COUNT_W-1:0]      mport_qos_queue_count;
  logic          [LOAD_CLASS_W-1:0]                     qos_hport_load_class;

  slv_qos #(
      .NUM_HOSTS    (NUM_HOSTS),
      .NUM_PIPES    (NUM_PIPES),
      .NUM_MPORTS   (NUM_MPORTS),
      .TRK_ENTRIES  (TRK_ENTRIES),
      .DBUF_SLOTS   (DBUF_SLOTS),
      .RWD_RESERVE  (RWD_RESERVE),
      .EVICT_RESERVE(EVICT_RESERVE)
  ) u_qos (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .hport_qos_req_valid     (hport_qos_req_valid),
      .hport_qos_req           (hport_qos_req),
      .qos_hport_req_pop       (qos_hport_req_pop),
      .hport_qos_rwd_valid     (hport_qos_rwd_valid),
      .hport_qos_rwd           (hport_qos_rwd),
      .qos_hport_rwd_pop       (qos_hport_rwd_pop),
      .qos_dec_valid           (qos_dec_valid),
      .qos_dec_req             (qos_dec_req),
      .dcm_qos_hold            (dcm_qos_hold),
      .dbuf_qos_slot_valid     ('1),
      .dbuf_qos_slot           (dbuf_qos_slot),
      .trk_qos_entry_free_count(trk_qos_entry_free_count),
      .dbuf_qos_slot_free_count(dbuf_qos_slot_free_count),
      .csr_qos_host_cfg        (csr_qos_host_cfg),
      .csr_qos_load_threshold  (csr_qos_load_threshold),
      .trk_qos_occupancy       (trk_qos_occupancy),
      .mport_qos_queue_count   (mport_qos_queue_count),
      .qos_hport_load_class    (qos_hport_load_class)
  );

  // Settings of the run
  int unsigned weight[NUM_HOSTS];
  int unsigned rate[NUM_HOSTS];
  int unsigned burst[NUM_HOSTS];
  int unsigned minimum[POOLS][NUM_HOSTS];
  int unsigned req_rate[NUM_HOSTS];
  int unsigned rwd_rate[NUM_HOSTS];
  int unsigned hold_rate;
  int unsigned free_latency_min;
  int unsigned free_latency_max;
  bit free_enable;
  bit fairness_check;

  // Host links with credits, for the supply test
  int unsigned send_delay;
  int unsigned req_return_delay;
  int unsigned rwd_return_delay;
  bit link_supply;
  int unsigned write_percent;
  int link_credits[NUM_HOSTS][2];
  bit link_next_rwd[NUM_HOSTS];
  int queued[NUM_HOSTS][NUM_PIPES][2];
  longint arrival_due[NUM_HOSTS][$];
  int unsigned arrival_slot[NUM_HOSTS][$];
  longint return_due[NUM_HOSTS][$];
  bit return_rwd[NUM_HOSTS][$];

  // Reference model state
  int used[POOLS][NUM_PIPES][NUM_HOSTS];
  int recent_free[LAG][POOLS][NUM_PIPES][NUM_HOSTS];
  longint free_due[POOLS][NUM_PIPES][NUM_HOSTS][$];
  longint token_level[NUM_HOSTS];
  bit preferred_pipe[NUM_HOSTS];
  int last_kind[NUM_PIPES][NUM_HOSTS];
  longint granted_total[NUM_HOSTS];
  longint token_floor[NUM_HOSTS];
  int unsigned waiting[NUM_PIPES][NUM_HOSTS];
  bit expect_valid[NUM_PIPES];
  pipe_req_t expect_req[NUM_PIPES];
  int unsigned hold_left;

  // Grant history for the share windows
  bit [NUM_HOSTS-1:0] grant_history[NUM_PIPES][WINDOW];
  int unsigned window_grants[NUM_PIPES][NUM_HOSTS];
  longint windows_checked;
  real worst_share;
  int worst_host;
  bit share_skip[NUM_HOSTS];
  int peak_used[POOLS][NUM_PIPES][NUM_HOSTS];
  longint share_start;
  bit share_by_host;

  longint cycle;
  longint last_grant_cycle;
  longint grants_by_pipe[NUM_PIPES];
  longint rwd_grants;
  longint reserve_grants;
  longint minimum_grants;
  longint double_grants;
  int unsigned errors;
  string test_name;
  int unsigned seed;
  int unsigned run_cycles;

  // Host without a minimum, for the min_limit test
  bit unreserved_check;
  int unsigned unreserved_host;
  int unsigned unreserved_bound;
  int unsigned unreserved_wait[NUM_PIPES];
  int unsigned unreserved_longest;
  longint unreserved_grants;

  // Regulated host with a burst of 0, for the zero_burst test
  bit zero_check;
  bit zero_alone;
  int unsigned zero_host;
  int unsigned zero_interval;
  int unsigned zero_bound;
  longint zero_since;
  int unsigned zero_wait;
  longint zero_longest_gap;
  int unsigned zero_longest_wait;
  longint zero_grants;
  longint zero_alone_grants;
  longint zero_gaps_checked;
  longint zero_excused;
  longint worst_excess[NUM_HOSTS];

  // Report a failed check
  function automatic void fail(input string message);
    errors++;
    $display("[%0d] ERROR: %s", cycle, message);
    if (errors >= 20) begin
      if (windows_checked != 0) begin
        $display("worst share so far: host %0d at %0.1f%% of its weighted share", worst_host,
                 100.0 * worst_share);
      end
      $display("FAIL: %s stopped after %0d errors", test_name, errors);
      $finish;
    end
  endfunction

  function automatic int unsigned draw(input int unsigned range);
    return $urandom_range(range - 1, 0);
  endfunction

  function automatic bit chance(input int unsigned percent);
    return draw(100) < percent;
  endfunction

  function automatic int unsigned weight_of(input int unsigned host);
    return (weight[host] == 0) ? 1 : weight[host];
  endfunction

  function automatic int unsigned burst_of(input int unsigned host);
    return (burst[host] == 0) ? 1 : burst[host];
  endfunction

  function automatic int unsigned pool_size(input int unsigned pool);
    return (pool == ENTRIES_POOL) ? ENTRY_POOL : SLOT_POOL;
  endfunction

  function automatic int unsigned held_back(input int unsigned pool);
    return (pool == ENTRIES_POOL) ? EVICT_RESERVE : 0;
  endfunction

  // Charge of a host, with or without the frees of the last LAG cycles
  function automatic int charge_of(input int unsigned pool, input int unsigned pipe,
                                   input int unsigned host, input bit late);
    int charge;
    charge = used[pool][pipe][host];
    if (late) begin
      for (int age = 0; age < LAG; age++) charge += recent_free[age][pool][pipe][host];
    end
    return charge;
  endfunction

  // Shared pool left per contract: size - held - reserve - used - unused minimums
  function automatic int shared_left(input int unsigned pool, input int unsigned pipe,
                                     input bit late);
    int left;
    left = int'(pool_size(pool)) - int'(held_back(pool)) - int'(RWD_RESERVE);
    for (int host = 0; host < NUM_HOSTS; host++) begin
      int charge;
      charge = charge_of(pool, pipe, host, late);
      left -= (charge > int'(minimum[pool][host])) ? charge : int'(minimum[pool][host]);
    end
    return left;
  endfunction

  function automatic bit below_minimum(input int unsigned pool, input int unsigned pipe,
                                       input int unsigned host, input bit late);
    return charge_of(pool, pipe, host, late) < int'(minimum[pool][host]);
  endfunction

  // Nothing charged in a pipeline, counting the frees of the last LAG cycles as charged
  function automatic bit pipe_empty(input int unsigned pipe);
    for (int pool = 0; pool < POOLS; pool++) begin
      for (int host = 0; host < NUM_HOSTS; host++) begin
        if (charge_of(pool, pipe, host, 1'b1) != 0) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Eligibility of one kind of head in both pools
  function automatic bit kind_eligible(input int unsigned pipe, input int unsigned host,
                                       input bit rwd, input bit late);
    bit ok;
    ok = 1'b1;
    for (int pool = 0; pool < POOLS; pool++) begin
      int left;
      left = shared_left(pool, pipe, late) + (rwd ? int'(RWD_RESERVE) : 0);
      if (!below_minimum(pool, pipe, host, late) && (left <= 0)) ok = 1'b0;
    end
    return ok;
  endfunction

  function automatic bit head_eligible(input int unsigned pipe, input int unsigned host,
                                       input bit rwd, input bit late);
    logic valid;
    valid = rwd ? hport_qos_rwd_valid[host][pipe] : hport_qos_req_valid[host][pipe];
    return valid && kind_eligible(pipe, host, rwd, late);
  endfunction

  function automatic bit host_eligible(input int unsigned pipe, input int unsigned host,
                                       input bit late);
    return head_eligible(pipe, host, 1'b0, late) || head_eligible(pipe, host, 1'b1, late);
  endfunction

  function automatic int unsigned weight_sum();
    int unsigned sum;
    sum = 0;
    for (int host = 0; host < NUM_HOSTS; host++) sum += weight_of(host);
    return sum;
  endfunction

  // Weights of the hosts whose shares are checked
  function automatic int unsigned share_weight_sum();
    int unsigned sum;
    sum = 0;
    for (int host = 0; host < NUM_HOSTS; host++) if (!share_skip[host]) sum += weight_of(host);
    return sum;
  endfunction

  function automatic host_req_t random_head(input bit rwd);
    host_req_t head;
    head.tag = TAG_W'(draw(NUM_TAGS));
    if (rwd) head.op = chance(50) ? OP_WRNC : OP_WRBACK;
    else head.op = (draw(3) == 0) ? OP_RDNC : (draw(2) == 0) ? OP_RDS : OP_RDE;
    head.hpa_line = {$urandom(), $urandom()};
    return head;
  endfunction

  // Observe the cycle that ends, then drive the next one
  always @(posedge clk) begin
    if (rst_n) begin
      observe_cycle();
    end
    drive_cycle();
  end

  task automatic observe_cycle();
    int unsigned pops[NUM_PIPES];
    int unsigned spent[NUM_HOSTS];
    bit granted[NUM_PIPES][NUM_HOSTS];
    bit granted_rwd[NUM_PIPES][NUM_HOSTS];
    bit eligible_late[NUM_PIPES][NUM_HOSTS];
    bit eligible_exact[NUM_PIPES][NUM_HOSTS];
    bit any_late;

    // Take this cycle's frees
    for (int age = LAG - 1; age > 0; age--) recent_free[age] = recent_free[age-1];
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      for (int host = 0; host < NUM_HOSTS; host++) begin
        recent_free[0][ENTRIES_POOL][pipe][host] = int'(trk_qos_entry_free_count[pipe][host]);
        recent_free[0][SLOTS_POOL][pipe][host]   = int'(dbuf_qos_slot_free_count[pipe][host]);
        for (int pool = 0; pool < POOLS; pool++) begin
          used[pool][pipe][host] -= recent_free[0][pool][pipe][host];
          if (used[pool][pipe][host] < 0) fail("model returned more than it charged");
        end
      end
    end

    // Compare the registered grant of the last cycle
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      if (qos_dec_valid[pipe] !== expect_valid[pipe]) begin
        fail($sformatf(
             "pipe %0d grant valid %b, expected %b", pipe, qos_dec_valid[pipe], expect_valid[pipe]
             ));
      end else if (expect_valid[pipe] && (qos_dec_req[pipe] !== expect_req[pipe])) begin
        fail($sformatf("pipe %0d grant %h, expected %h", pipe, qos_dec_req[pipe], expect_req[pipe]
             ));
      end
    end

    // Collect the pops
    any_late = 1'b0;
    for (int host = 0; host < NUM_HOSTS; host++) spent[host] = 0;
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      pops[pipe] = 0;
      expect_valid[pipe] = 1'b0;
      for (int host = 0; host < NUM_HOSTS; host++) begin
        eligible_late[pipe][host]  = host_eligible(pipe, host, 1'b1);
        eligible_exact[pipe][host] = host_eligible(pipe, host, 1'b0);
        any_late |= eligible_late[pipe][host] && ((rate[host] == 0) || (token_level[host] >= 512));
        granted[pipe][host] = qos_hport_req_pop[host][pipe] || qos_hport_rwd_pop[host][pipe];
        granted_rwd[pipe][host] = qos_hport_rwd_pop[host][pipe];
        if (qos_hport_req_pop[host][pipe] && !hport_qos_req_valid[host][pipe]) begin
          fail($sformatf("host %0d pipe %0d REQ popped without a head", host, pipe));
        end
        if (qos_hport_rwd_pop[host][pipe] && !hport_qos_rwd_valid[host][pipe]) begin
          fail($sformatf("host %0d pipe %0d RWD popped without a head", host, pipe));
        end
        pops[pipe] += qos_hport_req_pop[host][pipe] + qos_hport_rwd_pop[host][pipe];
        if (granted[pipe][host]) begin
          spent[host]++;
          expect_valid[pipe] = 1'b1;
          expect_req[pipe].host = HOST_W'(host);
          expect_req[pipe].rwd = granted_rwd[pipe][host];
          expect_req[pipe].tag = granted_rwd[pipe][host] ? hport_qos_rwd[host][pipe].tag :
              hport_qos_req[host][pipe].tag;
          expect_req[pipe].op = granted_rwd[pipe][host] ? hport_qos_rwd[host][pipe].op :
              hport_qos_req[host][pipe].op;
          expect_req[pipe].hpa_line = granted_rwd[pipe][host] ?
              hport_qos_rwd[host][pipe].hpa_line : hport_qos_req[host][pipe].hpa_line;
          expect_req[pipe].slot = dbuf_qos_slot[pipe];
        end
      end
      if (pops[pipe] > 1)
        fail($sformatf("pipe %0d made %0d grants in one cycle", pipe, pops[pipe]));
      if (dcm_qos_hold && (pops[pipe] != 0)) fail($sformatf("pipe %0d granted during hold", pipe));
    end

    // Check each grant against the pools, the tokens and the rules
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      for (int host = 0; host < NUM_HOSTS; host++) begin
        bit both_kinds;
        if (!granted[pipe][host]) continue;
        if (!kind_eligible(pipe, host, granted_rwd[pipe][host], 1'b0)) begin
          fail($sformatf(
               "host %0d pipe %0d %s granted with entries %0d/%0d slots %0d/%0d",
               host,
               pipe,
               granted_rwd[pipe][host] ? "RWD" : "REQ",
               shared_left(
                   ENTRIES_POOL, pipe, 1'b0
               ),
               used[ENTRIES_POOL][pipe][host],
               shared_left(
                   SLOTS_POOL, pipe, 1'b0
               ),
               used[SLOTS_POOL][pipe][host]
               ));
        end
        if (granted_rwd[pipe][host] && !kind_eligible(pipe, host, 1'b0, 1'b0)) reserve_grants++;
        if (below_minimum(
                ENTRIES_POOL, pipe, host, 1'b0
            ) && (shared_left(
                ENTRIES_POOL, pipe, 1'b0
            ) + int'(RWD_RESERVE) <= 0)) begin
          minimum_grants++;
        end
        // Alternate kinds when both heads were eligible beyond doubt
        both_kinds = head_eligible(pipe, host, 1'b0, 1'b1) && head_eligible(pipe, host, 1'b1, 1'b1);
        if (both_kinds && (last_kind[pipe][host] >= 0) &&
            (int'(granted_rwd[pipe][host]) == last_kind[pipe][host])) begin
          fail($sformatf(
               "host %0d pipe %0d granted %s twice with both kinds waiting",
               host,
               pipe,
               granted_rwd[pipe][host] ? "RWD" : "REQ"
               ));
        end
        last_kind[pipe][host] = granted_rwd[pipe][host];
      end
    end

    // Tokens
    for (int host = 0; host < NUM_HOSTS; host++) begin
      if (rate[host] == 0) continue;
      if (token_level[host] < longint'(spent[host]) * 256) begin
        fail($sformatf(
             "host %0d granted %0d lines with %0d/256 tokens", host, spent[host], token_level[host]
             ));
      end
      if (spent[host] == 2) double_grants++;
      if ((NUM_PIPES > 1) && (spent[host] == 1) && !granted[preferred_pipe[host]][host] &&
          eligible_late[0][host] && eligible_late[NUM_PIPES-1][host] &&
          (token_level[host] < 512)) begin
        fail($sformatf(
             "host %0d granted its other pipeline with one token while eligible in both", host));
      end
    end

    // A REQ head that finds its pipeline empty must be served
    // The wait is judged on the pipeline being empty, not on the model's eligibility, because the
    // model charges unused minimums in the same way as the design and would excuse the same stall.
    if (unreserved_check) begin
      for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
        bit due;
        due = hport_qos_req_valid[unreserved_host][pipe] && !dcm_qos_hold && pipe_empty(pipe);
        if (due && qos_hport_req_pop[unreserved_host][pipe]) unreserved_grants++;
        if (!due || qos_hport_req_pop[unreserved_host][pipe]) begin
          unreserved_wait[pipe] = 0;
        end else begin
          unreserved_wait[pipe]++;
          if (unreserved_wait[pipe] > unreserved_longest) begin
            unreserved_longest = unreserved_wait[pipe];
          end
          if (unreserved_wait[pipe] > unreserved_bound) begin
            fail($sformatf(
                 "host %0d without a minimum waited %0d cycles in empty pipe %0d",
                 unreserved_host,
                 unreserved_wait[pipe],
                 pipe
                 ));
            unreserved_wait[pipe] = 0;
          end
        end
      end
    end

    // Check the gaps of the host with a burst of 0 against ceil(256 / rate) cycles
    // A cycle is excused when a hold, the pools or another host's head in the preferred pipeline
    // could keep the host waiting. The count restarts there, because the bucket gains the rate in
    // every cycle without a grant and one token is all it can hold.
    if (zero_check) begin
      int unsigned first_pipe;
      bit zero_granted;
      bit excused;
      bit due;
      first_pipe = (NUM_PIPES > 1) ? int'(preferred_pipe[zero_host]) : 0;
      zero_granted = (spent[zero_host] != 0);
      excused = dcm_qos_hold || !eligible_late[first_pipe][zero_host];
      for (int host = 0; host < NUM_HOSTS; host++) begin
        if ((host != int'(zero_host)) && (hport_qos_req_valid[host][first_pipe] ||
                                          hport_qos_rwd_valid[host][first_pipe])) begin
          excused = 1'b1;
        end
      end
      if (excused) zero_excused++;
      if (zero_granted) begin
        zero_grants++;
        if (zero_alone) zero_alone_grants++;
      end

      if (zero_granted && !excused) begin
        zero_gaps_checked++;
        if (cycle - zero_since > zero_longest_gap) zero_longest_gap = cycle - zero_since;
      end
      if (zero_granted || excused) begin
        zero_since = cycle;
      end else if (cycle - zero_since >= longint'(zero_interval)) begin
        fail($sformatf(
             "host %0d with a burst of 0 and rate %0d/256 not granted for %0d cycles, allowed %0d",
             zero_host,
             rate[zero_host],
             cycle - zero_since,
             zero_interval
             ));
        zero_since = cycle;
      end

      // Bound the wait with a token in hand beside other hosts
      // A hold stops every arbiter, so it pauses the count rather than ending it.
      due = (token_level[zero_host] >= 256) && eligible_late[first_pipe][zero_host];
      if (zero_granted || (!due && !dcm_qos_hold)) begin
        zero_wait = 0;
      end else if (!dcm_qos_hold) begin
        zero_wait++;
        if (zero_wait > zero_longest_wait) zero_longest_wait = zero_wait;
        if (zero_wait > zero_bound) begin
          fail($sformatf(
               "host %0d with a burst of 0 held a token for %0d cycles in pipe %0d, allowed %0d",
               zero_host,
               zero_wait,
               first_pipe,
               zero_bound
               ));
          zero_wait = 0;
        end
      end
    end

    // Apply the grants to the model
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      for (int host = 0; host < NUM_HOSTS; host++) begin
        if (!granted[pipe][host]) continue;
        grants_by_pipe[pipe]++;
        if (granted_rwd[pipe][host]) rwd_grants++;
        last_grant_cycle = cycle;
        for (int pool = 0; pool < POOLS; pool++) begin
          used[pool][pipe][host]++;
          if (used[pool][pipe][host] > peak_used[pool][pipe][host]) begin
            peak_used[pool][pipe][host] = used[pool][pipe][host];
          end
          free_due[pool][pipe][host].push_back(cycle + free_latency_min + draw(
                                               free_latency_max - free_latency_min + 1));
        end
      end
    end
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      int entry_total;
      int slot_total;
      entry_total = 0;
      slot_total  = 0;
      for (int host = 0; host < NUM_HOSTS; host++) begin
        entry_total += used[ENTRIES_POOL][pipe][host];
        slot_total += used[SLOTS_POOL][pipe][host];
      end
      if (entry_total > int'(ENTRY_POOL - EVICT_RESERVE)) begin
        fail($sformatf(
             "pipe %0d has %0d entries charged, limit %0d",
             pipe,
             entry_total,
             ENTRY_POOL - EVICT_RESERVE
             ));
      end
      if (slot_total > int'(SLOT_POOL)) begin
        fail($sformatf("pipe %0d has %0d slots charged, pool %0d", pipe, slot_total, SLOT_POOL));
      end
    end

    // Refill the buckets and move the preferred pipelines
    for (int host = 0; host < NUM_HOSTS; host++) begin
      longint cap;
      granted_total[host] += spent[host];
      if ((NUM_PIPES > 1) && granted[preferred_pipe[host]][host]) begin
        preferred_pipe[host] = !preferred_pipe[host];
      end
      if (rate[host] == 0) continue;
      cap = longint'(burst_of(host)) * 256;
      token_level[host] = token_level[host] - longint'(spent[host]) * 256 + rate[host];
      if (token_level[host] > cap) token_level[host] = cap;

      // Bound the grants of every window by rate x length + burst
      begin
        longint mark;
        mark = granted_total[host] * 256 - longint'(rate[host]) * (cycle + 1);
        if (mark - token_floor[host] > worst_excess[host]) begin
          worst_excess[host] = mark - token_floor[host];
        end
        if (mark - token_floor[host] > cap) begin
          fail($sformatf(
               "host %0d exceeded rate %0d/256 and burst %0d over a window",
               host,
               rate[host],
               burst_of(host)
               ));
        end
        if (mark < token_floor[host]) token_floor[host] = mark;
      end
    end

    // A host below its minimum in both pools must be served
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      for (int host = 0; host < NUM_HOSTS; host++) begin
        bit owed;
        owed = !dcm_qos_hold && eligible_late[pipe][host] && below_minimum(
            ENTRIES_POOL, pipe, host, 1'b1) && below_minimum(SLOTS_POOL, pipe, host, 1'b1) &&
            ((rate[host] == 0) || (token_level[host] >= 512));
        if (granted[pipe][host] || !owed) begin
          waiting[pipe][host] = 0;
        end else begin
          waiting[pipe][host]++;
          if (waiting[pipe][host] > 2 * weight_sum() + 16) begin
            fail($sformatf(
                 "host %0d below its minimum waited %0d cycles in pipe %0d",
                 host,
                 waiting[pipe][host],
                 pipe
                 ));
            waiting[pipe][host] = 0;
          end
        end
      end
    end

    // Weighted share over a sliding window
    if (fairness_check) check_share();

    // Watchdog
    if (any_late && !dcm_qos_hold && (cycle - last_grant_cycle > WATCHDOG_CYCLES)) begin
      fail($sformatf("watchdog: no grant for %0d cycles with eligible heads", WATCHDOG_CYCLES));
      $display("FAIL: %s", test_name);
      $finish;
    end
  endtask

  // Keep the lowest fraction of a weighted share seen in any window
  function automatic void note_share(input int unsigned host, input longint got,
                                     input longint total);
    real fraction;
    if (total == 0) return;
    fraction = real'(got) * real'(share_weight_sum()) / (real'(total) * real'(weight_of(host)));
    if (fraction < worst_share) begin
      worst_share = fraction;
      worst_host  = host;
    end
  endfunction

  // Each saturating host must get 90% of its weighted part of the window's grants
  task automatic check_share();
    int unsigned slot;
    longint host_grants[NUM_HOSTS];
    longint all_grants;
    slot = int'(cycle % WINDOW);
    all_grants = 0;
    for (int host = 0; host < NUM_HOSTS; host++) host_grants[host] = 0;
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      bit [NUM_HOSTS-1:0] now;
      longint total;
      for (int host = 0; host < NUM_HOSTS; host++) begin
        now[host] = qos_hport_req_pop[host][pipe] || qos_hport_rwd_pop[host][pipe];
        window_grants[pipe][host] += now[host];
        window_grants[pipe][host] -= grant_history[pipe][slot][host];
        host_grants[host] += window_grants[pipe][host];
        if (!share_skip[host]) all_grants += window_grants[pipe][host];
      end
      grant_history[pipe][slot] = now;
      if ((cycle < share_start + WINDOW) || share_by_host) continue;
      total = 0;
      for (int host = 0; host < NUM_HOSTS; host++) total += window_grants[pipe][host];
      windows_checked++;
      for (int host = 0; host < NUM_HOSTS; host++) begin
        longint share_scaled;
        note_share(host, window_grants[pipe][host], total);
        share_scaled = total * weight_of(host) * SHARE_PERCENT;
        if (longint'(window_grants[pipe][host]) * weight_sum() * 100 < share_scaled) begin
          fail($sformatf(
               "pipe %0d host %0d weight %0d got %0d of %0d grants in the window",
               pipe,
               host,
               weight_of(
                   host
               ),
               window_grants[pipe][host],
               total
               ));
        end
      end
    end

    // Check each host over both pipelines
    if ((cycle < share_start + WINDOW) || !share_by_host) return;
    windows_checked++;
    for (int host = 0; host < NUM_HOSTS; host++) begin
      if (share_skip[host]) continue;
      note_share(host, host_grants[host], all_grants);
      if (host_grants[host] * share_weight_sum() * 100 < all_grants * weight_of(
              host
          ) * SHARE_PERCENT) begin
        fail($sformatf(
             "host %0d weight %0d got %0d of %0d grants in the window",
             host,
             weight_of(
                 host
             ),
             host_grants[host],
             all_grants
             ));
      end
    end
  endtask

  task automatic drive_cycle();
    if (!rst_n) begin
      hport_qos_req_valid <= '0;
      hport_qos_rwd_valid <= '0;
      hport_qos_req <= '0;
      hport_qos_rwd <= '0;
      dcm_qos_hold <= 1'b0;
      dbuf_qos_slot <= '0;
      trk_qos_entry_free_count <= '0;
      dbuf_qos_slot_free_count <= '0;
    end else begin
      cycle++;

      // Move messages over the host links
      if (link_supply) drive_links();

      // Replace popped heads and offer new ones
      for (int host = 0; host < NUM_HOSTS; host++) begin
        for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
          bit req_valid;
          bit rwd_valid;
          req_valid = hport_qos_req_valid[host][pipe] && !qos_hport_req_pop[host][pipe];
          rwd_valid = hport_qos_rwd_valid[host][pipe] && !qos_hport_rwd_pop[host][pipe];
          if (link_supply) begin
            if (!req_valid && (queued[host][pipe][0] > 0)) begin
              req_valid = 1'b1;
              hport_qos_req[host][pipe] <= random_head(1'b0);
            end
            if (!rwd_valid && (queued[host][pipe][1] > 0)) begin
              rwd_valid = 1'b1;
              hport_qos_rwd[host][pipe] <= random_head(1'b1);
            end
          end else begin
            if (!req_valid && chance(req_rate[host])) begin
              req_valid = 1'b1;
              hport_qos_req[host][pipe] <= random_head(1'b0);
            end
            if (!rwd_valid && chance(rwd_rate[host])) begin
              rwd_valid = 1'b1;
              hport_qos_rwd[host][pipe] <= random_head(1'b1);
            end
          end
          hport_qos_req_valid[host][pipe] <= req_valid;
          hport_qos_rwd_valid[host][pipe] <= rwd_valid;
        end
      end

      // Hold for a few cycles now and then
      if (hold_left != 0) begin
        hold_left--;
      end else if (chance(hold_rate)) begin
        hold_left = 1 + draw(6);
      end
      dcm_qos_hold <= (hold_left != 0);

      // Offer a slot per pipeline, which the grant carries to decode
      for (int pipe = 0; pipe < NUM_PIPES; pipe++) dbuf_qos_slot[pipe] <= SLOT_IDX_W'($urandom);

      // Return entries and slots whose time has come
      for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
        for (int host = 0; host < NUM_HOSTS; host++) begin
          int unsigned count[POOLS];
          for (int pool = 0; pool < POOLS; pool++) begin
            count[pool] = 0;
            if (free_enable) begin
              for (int index = free_due[pool][pipe][host].size() - 1; index >= 0; index--) begin
                if ((free_due[pool][pipe][host][index] <= cycle) && (count[pool] < FREE_MAX)) begin
                  free_due[pool][pipe][host].delete(index);
                  count[pool]++;
                end
              end
            end
          end
          trk_qos_entry_free_count[pipe][host] <= 4'(count[ENTRIES_POOL]);
          dbuf_qos_slot_free_count[pipe][host] <= 4'(count[SLOTS_POOL]);
        end
      end
    end
  endtask

  // Pop the queues, return credits and send new messages
  // Each host sends at most one message a cycle, in the order it drew them, to a random
  // pipeline. A message that finds no credit of its channel waits, and so do those behind it.
  task automatic drive_links();
    for (int host = 0; host < NUM_HOSTS; host++) begin
      for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
        if (qos_hport_req_pop[host][pipe]) begin
          queued[host][pipe][0]--;
          return_due[host].push_back(cycle + req_return_delay);
          return_rwd[host].push_back(1'b0);
        end
        if (qos_hport_rwd_pop[host][pipe]) begin
          queued[host][pipe][1]--;
          return_due[host].push_back(cycle + rwd_return_delay);
          return_rwd[host].push_back(1'b1);
        end
      end

      for (int index = return_due[host].size() - 1; index >= 0; index--) begin
        if (return_due[host][index] <= cycle) begin
          link_credits[host][return_rwd[host][index]]++;
          return_due[host].delete(index);
          return_rwd[host].delete(index);
        end
      end

      if (link_credits[host][link_next_rwd[host]] > 0) begin
        link_credits[host][link_next_rwd[host]]--;
        arrival_due[host].push_back(cycle + send_delay);
        arrival_slot[host].push_back(2 * draw(NUM_PIPES) + link_next_rwd[host]);
        link_next_rwd[host] = chance(write_percent);
      end

      while ((arrival_due[host].size() > 0) && (arrival_due[host][0] <= cycle)) begin
        queued[host][arrival_slot[host][0]/2][arrival_slot[host][0]%2]++;
        void'(arrival_due[host].pop_front());
        void'(arrival_slot[host].pop_front());
      end
    end
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // Wait until no grant has been made for a while
  task automatic wait_quiet(input int quiet, input int limit);
    for (int step = 0; step < limit; step++) begin
      if (cycle - last_grant_cycle >= quiet) return;
      @(posedge clk);
    end
    fail("grants never stopped");
  endtask

  function automatic int unsigned charged(input int unsigned pool, input int unsigned pipe);
    int unsigned total;
    total = 0;
    for (int host = 0; host < NUM_HOSTS; host++) total += used[pool][pipe][host];
    return total;
  endfunction

  // Apply the settings to the configuration inputs
  task automatic apply_settings();
    for (int host = 0; host < NUM_HOSTS; host++) begin
      csr_qos_host_cfg[host].weight = 8'(weight[host]);
      csr_qos_host_cfg[host].rate = 16'(rate[host]);
      csr_qos_host_cfg[host].burst = 16'(burst[host]);
      csr_qos_host_cfg[host].min_entries = 8'(minimum[ENTRIES_POOL][host]);
      csr_qos_host_cfg[host].min_slots = 8'(minimum[SLOTS_POOL][host]);
      $display("host %0d: weight %0d rate %0d/256 burst %0d min entries %0d slots %0d", host,
               weight[host], rate[host], burst[host], minimum[ENTRIES_POOL][host],
               minimum[SLOTS_POOL][host]);
    end
  endtask

  // Largest sum of one pool's minimums that the register block accepts
  function automatic int unsigned minimum_limit(input int unsigned pool);
    return pool_size(pool) - held_back(pool) - RWD_RESERVE - 1;
  endfunction

  // Draw minimums within the register limit, starting at a random host
  // The first hosts drawn take the room first, and in the proof size it holds one entry.
  task automatic random_minimums(input int unsigned limit);
    for (int pool = 0; pool < POOLS; pool++) begin
      int unsigned room;
      int unsigned first;
      room = minimum_limit(pool);
      first = draw(NUM_HOSTS);
      for (int step = 0; step < NUM_HOSTS; step++) begin
        int unsigned host;
        host = (first + step) % NUM_HOSTS;
        minimum[pool][host] = draw(limit + 1);
        if (minimum[pool][host] > room) minimum[pool][host] = room;
        room -= minimum[pool][host];
      end
    end
  endtask

  // Random traffic, settings and frees
  task automatic run_random();
    for (int host = 0; host < NUM_HOSTS; host++) begin
      weight[host] = draw(6);
      if (chance(40)) begin
        rate[host] = 16 + draw(400);
        burst[host] = 1 + draw(6);
        req_rate[host] = 100;
        rwd_rate[host] = 60;
      end else begin
        rate[host] = 0;
        burst[host] = draw(4);
        req_rate[host] = 10 + draw(80);
        rwd_rate[host] = draw(50);
      end
    end
    random_minimums((ENTRY_POOL >= 64) ? 6 : 1);
    apply_settings();
    hold_rate   = 2;
    free_enable = 1'b1;
    wait_cycles(4);
    for (int phase = 0; phase < int'(run_cycles / 5000) + 1; phase++) begin
      // Alternate short and long lifetimes so the pools run both empty and full
      free_latency_min = 1;
      free_latency_max = (phase % 2 == 0) ? 40 : ENTRY_POOL * 3;
      $display("[%0d] random: phase %0d, lifetimes up to %0d cycles, %0d grants so far", cycle,
               phase, free_latency_max, grants_by_pipe[0]);
      wait_cycles(5000);
    end
  endtask

  // Every host saturates with equal access to the pools
  task automatic run_fairness();
    for (int host = 0; host < NUM_HOSTS; host++) begin
      weight[host] = (host == 0) ? 0 : 1 + draw(7);
      rate[host] = 0;
      burst[host] = 0;
      minimum[ENTRIES_POOL][host] = 0;
      minimum[SLOTS_POOL][host] = 0;
      req_rate[host] = 100;
      rwd_rate[host] = 100;
    end
    apply_settings();
    hold_rate = 1;
    free_enable = 1'b1;
    fairness_check = 1'b1;
    wait_cycles(4);
    for (int phase = 0; phase < int'(run_cycles / 5000) + 1; phase++) begin
      free_latency_min = 1;
      free_latency_max = (phase % 2 == 0) ? 20 : ENTRY_POOL * 2;
      $display("[%0d] fairness: phase %0d, lifetimes up to %0d cycles, %0d windows checked", cycle,
               phase, free_latency_max, windows_checked);
      wait_cycles(5000);
    end
  endtask

  // Every host saturates its link credits, and shares count both pipelines
  task automatic run_supply();
    int unsigned lifetime;
    int unsigned weights[8];
    string minimums;
    int unsigned light_min;
    weights = '{1, 2, 3, 4, 1, 3, 2, 4};
    if (!$value$plusargs("lifetime=%d", lifetime)) lifetime = 60;
    if (!$value$plusargs("send_delay=%d", send_delay)) send_delay = 3;
    if (!$value$plusargs("req_return=%d", req_return_delay)) req_return_delay = 3;
    if (!$value$plusargs("rwd_return=%d", rwd_return_delay)) rwd_return_delay = 12;
    if (!$value$plusargs("minimums=%s", minimums)) minimums = "none";
    if (!$value$plusargs("light_min=%d", light_min)) light_min = 0;
    for (int host = 0; host < NUM_HOSTS; host++) begin
      weight[host] = weights[host%8];
      rate[host] = 0;
      burst[host] = 0;
      minimum[ENTRIES_POOL][host] = 0;
      minimum[SLOTS_POOL][host] = 0;
      link_credits[host][0] = REQ_CREDITS;
      link_credits[host][1] = RWD_CREDITS;
      link_next_rwd[host] = 1'b0;
    end

    // Set each minimum to the whole entries and slots of the host's weighted share of the pool
    if (minimums == "share") begin
      for (int pool = 0; pool < POOLS; pool++) begin
        for (int host = 0; host < NUM_HOSTS; host++) begin
          minimum[pool][host] =
              weight_of(host) * (pool_size(pool) - held_back(pool) - RWD_RESERVE) / weight_sum();
        end
      end
    end

    // Give host 0 a minimum above its share and check the others among their own weights
    if (light_min != 0) begin
      minimum[ENTRIES_POOL][0] = light_min;
      minimum[SLOTS_POOL][0] = light_min;
      share_skip[0] = 1'b1;
    end
    apply_settings();
    write_percent = 33;
    hold_rate = 0;
    free_enable = 1'b1;
    free_latency_min = lifetime / 2;
    free_latency_max = lifetime;
    link_supply = 1'b1;
    wait_cycles(2000);
    share_start = cycle;
    share_by_host = 1'b1;
    fairness_check = 1'b1;
    for (int phase = 0; phase < int'(run_cycles / 5000) + 1; phase++) begin
      $display("[%0d] supply: phase %0d, lifetimes %0d to %0d cycles, %0d windows checked", cycle,
               phase, free_latency_min, free_latency_max, windows_checked);
      wait_cycles(5000);
    end

    // A minimum above the share must have been held in full in every pool
    if (light_min != 0) begin
      for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
        for (int pool = 0; pool < POOLS; pool++) begin
          $display("[%0d] supply: host 0 held up to %0d of pool %0d in pipe %0d, minimum %0d",
                   cycle, peak_used[pool][pipe][0], pool, pipe, light_min);
          if (peak_used[pool][pipe][0] < int'(light_min)) begin
            fail($sformatf(
                 "host 0 never reached its minimum of %0d in pool %0d pipe %0d",
                 light_min,
                 pool,
                 pipe
                 ));
          end
        end
      end
      if (minimum_grants == 0) fail("no grant was made on a minimum alone");
    end
  endtask

  // Reserve the register limit among the other hosts and send only from the host without a minimum
  task automatic run_min_limit();
    int unsigned last_other;
    int unsigned heads;
    heads = 0;
    unreserved_host = draw(NUM_HOSTS);
    last_other = (unreserved_host == NUM_HOSTS - 1) ? NUM_HOSTS - 2 : NUM_HOSTS - 1;
    for (int host = 0; host < NUM_HOSTS; host++) begin
      weight[host] = 1;
      rate[host] = 0;
      burst[host] = 0;
      req_rate[host] = 0;
      rwd_rate[host] = 0;
    end

    // Spread each limit over the other hosts and give the remainder to the last
    for (int pool = 0; pool < POOLS; pool++) begin
      int unsigned limit;
      int unsigned given;
      limit = minimum_limit(pool);
      given = 0;
      for (int host = 0; host < NUM_HOSTS; host++) begin
        minimum[pool][host] = (host == unreserved_host) ? 0 : limit / (NUM_HOSTS - 1);
        given += minimum[pool][host];
      end
      minimum[pool][last_other] += limit - given;
      $display("min_limit: pool %0d minimums sum to %0d, host %0d has none", pool, limit,
               unreserved_host);
    end
    apply_settings();

    // Allow one round of every host at its weight
    unreserved_bound = weight_sum();
    hold_rate = 0;
    free_enable = 1'b1;
    wait_cycles(4);

    // Offer one head per pipeline at a time, each once the pipelines have drained
    unreserved_check = 1'b1;
    for (int phase = 0; phase < int'(run_cycles / 5000) + 1; phase++) begin
      longint phase_end;
      free_latency_min = 1;
      free_latency_max = (phase % 2 == 0) ? 10 : 60;
      $display("[%0d] min_limit: phase %0d, lifetimes up to %0d cycles, %0d heads offered", cycle,
               phase, free_latency_max, heads * NUM_PIPES);
      phase_end = cycle + 5000;
      while (cycle < phase_end) begin
        wait_drained(1000);
        if (!drained()) break;
        req_rate[unreserved_host] = 100;
        @(negedge clk);
        req_rate[unreserved_host] = 0;
        heads++;
      end
    end
    wait_drained(1000);
    unreserved_check = 1'b0;

    $display("[%0d] min_limit: %0d of %0d heads granted, longest wait %0d cycles, bound %0d",
             cycle, unreserved_grants, heads * NUM_PIPES, unreserved_longest, unreserved_bound);
    if (heads == 0) fail("min_limit: no head was offered");
    if (unreserved_grants != heads * NUM_PIPES) begin
      fail($sformatf(
           "min_limit: %0d of %0d heads granted into an empty pipeline",
           unreserved_grants,
           heads * NUM_PIPES
           ));
    end
  endtask

  // Saturate from one regulated host with a burst of 0, alone and then beside other traffic
  task automatic run_zero_burst();
    int unsigned zero_rate;
    int unsigned alone_cycles;
    if (!$value$plusargs("rate=%d", zero_rate)) zero_rate = 5;
    if (zero_rate == 0) fail("zero_burst: +rate must be non-zero");
    zero_host = draw(NUM_HOSTS);
    for (int host = 0; host < NUM_HOSTS; host++) begin
      weight[host] = draw(6);
      rate[host] = 0;
      burst[host] = draw(4);
      req_rate[host] = 0;
      rwd_rate[host] = 0;
    end
    rate[zero_host] = zero_rate;
    burst[zero_host] = 0;
    req_rate[zero_host] = 100;
    rwd_rate[zero_host] = 100;
    random_minimums((ENTRY_POOL >= 64) ? 6 : 1);
    apply_settings();

    // Give a host with a token the wait allowed a host below its minimum
    zero_interval = (256 + zero_rate - 1) / zero_rate;
    zero_bound = 2 * weight_sum() + 16;
    alone_cycles = run_cycles / 4;
    hold_rate = 0;
    free_enable = 1'b1;
    free_latency_min = 1;
    free_latency_max = 10;
    wait_cycles(4);

    // Start counting after reset, once the bucket refills
    zero_since = cycle;
    zero_alone = 1'b1;
    zero_check = 1'b1;

    $display("[%0d] zero_burst: host %0d alone at rate %0d/256, a grant every %0d cycles", cycle,
             zero_host, zero_rate, zero_interval);
    wait_cycles(alone_cycles);
    $display("[%0d] zero_burst: host %0d granted %0d times alone, longest gap %0d cycles", cycle,
             zero_host, zero_alone_grants, zero_longest_gap);
    if (zero_gaps_checked == 0) fail("zero_burst: no grant was made with nothing holding it back");

    // Add unregulated traffic, holds and long lifetimes
    zero_alone = 1'b0;
    for (int host = 0; host < NUM_HOSTS; host++) begin
      if (host == int'(zero_host)) continue;
      req_rate[host] = 10 + draw(80);
      rwd_rate[host] = draw(50);
    end
    hold_rate = 2;
    for (int phase = 0; phase < int'((run_cycles - alone_cycles + 4999) / 5000); phase++) begin
      free_latency_max = (phase % 2 == 0) ? 40 : ENTRY_POOL * 3;
      $display("[%0d] zero_burst: phase %0d beside other hosts, lifetimes up to %0d cycles", cycle,
               phase, free_latency_max);
      wait_cycles(5000);
    end
    zero_check = 1'b0;

    $display("[%0d] zero_burst: host %0d granted %0d times, longest gap %0d of %0d in %0d gaps",
             cycle, zero_host, zero_grants, zero_longest_gap, zero_interval, zero_gaps_checked);
    $display("[%0d] zero_burst: longest wait with a token %0d of %0d cycles, %0d cycles excused",
             cycle, zero_longest_wait, zero_bound, zero_excused);
    $display("[%0d] zero_burst: worst excess over the rate %0.2f tokens, model allows %0d", cycle,
             real'(worst_excess[zero_host]) / 256.0, burst_of(zero_host));
    if (zero_grants == zero_alone_grants) begin
      fail($sformatf("zero_burst: host %0d was never granted beside other hosts", zero_host));
    end
  endtask

  // No charge in any pipeline and no head of the host without a minimum
  function automatic bit drained();
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      if (!pipe_empty(pipe) || hport_qos_req_valid[unreserved_host][pipe]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Sample on the falling edge, after the rising edge has offered heads and taken grants, so
  // that exactly one new head is offered per pipeline.
  task automatic wait_drained(input int limit);
    for (int step = 0; step < limit; step++) begin
      @(negedge clk);
      if (drained()) return;
    end
    fail("min_limit: the pipelines never drained");
  endtask

  // Fill the shared pool, then serve a minimum and the write-back reserve
  task automatic run_pool();
    int unsigned share_limit;
    int unsigned host_min;
    int unsigned grants_before;
    host_min = (ENTRY_POOL >= 64) ? 4 : 1;
    for (int host = 0; host < NUM_HOSTS; host++) begin
      weight[host] = 1 + draw(3);
      rate[host] = 0;
      burst[host] = 0;
      minimum[ENTRIES_POOL][host] = (host == 0) ? host_min : 0;
      minimum[SLOTS_POOL][host] = (host == 0) ? host_min : 0;
      req_rate[host] = 0;
      rwd_rate[host] = 0;
    end
    apply_settings();
    hold_rate = 0;
    free_enable = 1'b0;
    free_latency_min = 1;
    free_latency_max = 20;
    share_limit = ENTRY_POOL - EVICT_RESERVE - RWD_RESERVE - host_min;
    wait_cycles(4);

    $display("[%0d] pool: other hosts fill the shared entries", cycle);
    for (int host = 1; host < NUM_HOSTS; host++) req_rate[host] = 100;
    wait_cycles(10);
    wait_quiet(50, 20000);
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      if (charged(ENTRIES_POOL, pipe) != share_limit) begin
        fail($sformatf(
             "pool: pipe %0d stopped at %0d entries, expected %0d",
             pipe,
             charged(
                 ENTRIES_POOL, pipe
             ),
             share_limit
             ));
      end
    end

    $display("[%0d] pool: host 0 below its minimum of %0d", cycle, host_min);
    req_rate[0] = 100;
    wait_cycles(10);
    wait_quiet(50, 2000);
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      if (used[ENTRIES_POOL][pipe][0] != int'(host_min)) begin
        fail($sformatf(
             "pool: host 0 holds %0d entries in pipe %0d, minimum %0d",
             used[ENTRIES_POOL][pipe][0],
             pipe,
             host_min
             ));
      end
    end

    $display("[%0d] pool: write-backs use the reserve", cycle);
    grants_before = rwd_grants;
    rwd_rate[NUM_HOSTS-1] = 100;
    wait_cycles(RWD_RESERVE * 2 + 10);
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      if (charged(ENTRIES_POOL, pipe) != ENTRY_POOL - EVICT_RESERVE) begin
        fail($sformatf(
             "pool: pipe %0d reached %0d entries with the reserve, expected %0d",
             pipe,
             charged(
                 ENTRIES_POOL, pipe
             ),
             ENTRY_POOL - EVICT_RESERVE
             ));
      end
    end
    if (rwd_grants - grants_before != RWD_RESERVE * NUM_PIPES) begin
      fail($sformatf(
           "pool: %0d write-backs granted from the reserve, expected %0d",
           rwd_grants - grants_before,
           RWD_RESERVE * NUM_PIPES
           ));
    end
    wait_cycles(50);

    $display("[%0d] pool: entries return and grants resume", cycle);
    free_enable   = 1'b1;
    grants_before = grants_by_pipe[0];
    wait_cycles(200);
    if (grants_by_pipe[0] == grants_before) fail("pool: no grant after the entries returned");
    for (int host = 0; host < NUM_HOSTS; host++) begin
      req_rate[host] = 0;
      rwd_rate[host] = 0;
    end
    wait_cycles(ENTRY_POOL * 4);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 40000;
    void'($urandom(seed));
    cycle = 0;
    last_grant_cycle = 0;
    errors = 0;
    hold_left = 0;
    hold_rate = 0;
    free_enable = 1'b0;
    fairness_check = 1'b0;
    link_supply = 1'b0;
    write_percent = 0;
    free_latency_min = 1;
    free_latency_max = 10;
    windows_checked = 0;
    worst_share = 1.0e9;
    worst_host = -1;
    share_start = 0;
    share_by_host = 1'b0;
    rwd_grants = 0;
    reserve_grants = 0;
    minimum_grants = 0;
    double_grants = 0;
    unreserved_check = 1'b0;
    unreserved_host = 0;
    unreserved_bound = 0;
    unreserved_longest = 0;
    unreserved_grants = 0;
    zero_check = 1'b0;
    zero_alone = 1'b0;
    zero_host = 0;
    zero_interval = 0;
    zero_bound = 0;
    zero_since = 0;
    zero_wait = 0;
    zero_longest_gap = 0;
    zero_longest_wait = 0;
    zero_grants = 0;
    zero_alone_grants = 0;
    zero_gaps_checked = 0;
    zero_excused = 0;
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      expect_valid[pipe]   = 1'b0;
      grants_by_pipe[pipe] = 0;
      for (int slot = 0; slot < WINDOW; slot++) grant_history[pipe][slot] = '0;
      unreserved_wait[pipe] = 0;
      for (int host = 0; host < NUM_HOSTS; host++) begin
        window_grants[pipe][host] = 0;
        queued[host][pipe] = '{0, 0};
        last_kind[pipe][host] = -1;
        share_skip[host] = 1'b0;
        for (int pool = 0; pool < POOLS; pool++) peak_used[pool][pipe][host] = 0;
        waiting[pipe][host] = 0;
        for (int pool = 0; pool < POOLS; pool++) begin
          used[pool][pipe][host] = 0;
          for (int age = 0; age < LAG; age++) recent_free[age][pool][pipe][host] = 0;
        end
      end
    end
    for (int host = 0; host < NUM_HOSTS; host++) begin
      weight[host] = 1;
      rate[host] = 0;
      burst[host] = 0;
      minimum[ENTRIES_POOL][host] = 0;
      minimum[SLOTS_POOL][host] = 0;
      req_rate[host] = 0;
      rwd_rate[host] = 0;
      token_level[host] = 0;
      preferred_pipe[host] = 1'b0;
      granted_total[host] = 0;
      token_floor[host] = 0;
      worst_excess[host] = 0;
    end
    csr_qos_host_cfg = '0;
    csr_qos_load_threshold = '{COUNT_W'(300), COUNT_W'(200), COUNT_W'(100)};
    trk_qos_occupancy = '0;
    mport_qos_queue_count = '0;
    $display("%s: %0d hosts, %0d pipelines, %0d entries, reserves %0d and %0d, seed %0d",
             test_name, NUM_HOSTS, NUM_PIPES, TRK_ENTRIES, RWD_RESERVE, EVICT_RESERVE, seed);

    // Settings are applied under reset so the buckets and minimums start settled
    case (test_name)
      "random": run_random();
      "fairness": run_fairness();
      "pool": run_pool();
      "supply": run_supply();
      "min_limit": run_min_limit();
      "zero_burst": run_zero_burst();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("[%0d] %0d grants in pipe 0, %0d write-backs, %0d from the reserve", cycle,
             grants_by_pipe[0], rwd_grants, reserve_grants);
    $display("[%0d] %0d grants on a minimum alone, %0d double grants, %0d share windows", cycle,
             minimum_grants, double_grants, windows_checked);
    if (windows_checked != 0) begin
      $display("[%0d] worst share: host %0d at %0.1f%% of its weighted share", cycle, worst_host,
               100.0 * worst_share);
    end
    if (grants_by_pipe[0] == 0) fail("no grant was made");
    if (fairness_check && (windows_checked == 0)) fail("no share window was checked");
    if (errors == 0) $display("PASS: %s", test_name);
    else $display("FAIL: %s with %0d errors", test_name, errors);
    $finish;
  end

  // Release reset once the settings are applied
  initial begin
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
  end

  // Stop a run that never finishes
  initial begin
    #(64'd10 * 64'd2000000);
    $display("FAIL: %s cycle limit reached", test_name);
    $finish;
  end

endmodule
