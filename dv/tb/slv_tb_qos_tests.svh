// Top-level tests of QoS arbitration and the load class

class slv_tb_qos_tests extends slv_tb_capacity_tests;

  function new(virtual slv_tb_ctrl_if vif, int num_hosts, int num_mports, int block_shift);
    super.new(vif, num_hosts, num_mports, block_shift);
  endfunction

  // Per-cycle samples of requests accepted and of credits received (accepted plus held)
  int accepted_trace[MAX_HOSTS][$];
  int credit_trace[MAX_HOSTS][$];
  bit sampling = 1'b0;
  int most_outstanding[MAX_HOSTS];

  // Regulated hosts switch their traffic on and off
  bit toggling = 1'b0;
  longint on_cycles[MAX_HOSTS];
  int credit_delay = 16;

  task run_test(string name);
    case (name)
      "qos_weighted_share": test_qos_weighted_share();
      "qos_rate_limit": test_qos_rate_limit();
      "qos_min_reserve": test_qos_min_reserve();
      "qos_min_refused": test_qos_min_refused();
      "load_class_random": test_load_class_random();
      "load_class_held": test_load_class_held();
      default: super.run_test(name);
    endcase
  endtask

  // Sample after every rising edge has been handled
  task start_sampling();
    for (int host = 0; host < MAX_HOSTS; host++) begin
      accepted_trace[host].delete();
      credit_trace[host].delete();
      most_outstanding[host] = 0;
    end
    sampling = 1'b1;
    fork
      while (sampling) begin
        @(negedge vif.clk);
        for (int host = 0; host < num_hosts; host++) begin
          accepted_trace[host].push_back(host_ctl[host].requests_sent);
          credit_trace[host].push_back(host_ctl[host].requests_sent + host_ctl[host].req_credits
                                       + host_ctl[host].rwd_credits);
          if (host_ctl[host].outstanding.size() > most_outstanding[host])
            most_outstanding[host] = host_ctl[host].outstanding.size();
        end
      end
    join_none
  endtask

  task stop_sampling();
    sampling = 1'b0;
    @(negedge vif.clk);
    @(negedge vif.clk);
  endtask

  task set_load_thresholds(input int level0, input int level1, input int level2);
    int value;
    reg_write(REG_LOAD_THRESHOLD0, 32'(level0));
    reg_write(REG_LOAD_THRESHOLD1, 32'(level1));
    reg_write(REG_LOAD_THRESHOLD2, 32'(level2));
    model.load.thresholds = '{level0, level1, level2};
    if ($value$plusargs("load_lag=%d", value)) model.load.lag = value;
    model.load.enabled = 1'b1;
  endtask

  // Rate and burst written with the rate at zero first, so the bucket starts empty
  task set_bucket(input int host, input int rate, input int burst);
    bit [APB_ADDR_W-1:0] base;
    base = REG_QOS_BASE + APB_ADDR_W'(host) * QOS_HOST_STRIDE;
    reg_write(base + QOS_RATE, 32'h0);
    reg_write(base + QOS_BURST, 32'(burst));
    reg_write(base + QOS_RATE, 32'(rate));
  endtask

  task saturate(input int host);
    gens[host].limit = -1;
    host_ctl[host].gen = gens[host];
  endtask

  // Check every window of the samples for 90% of each host's weighted share
  function void check_shares(int hosts[$], int weights[MAX_HOSTS], int window, string what);
    int samples;
    int weight_sum;
    real worst;
    int worst_host;
    int worst_start;
    int worst_got;
    real worst_share;
    int short_windows;
    samples = accepted_trace[hosts[0]].size();
    weight_sum = 0;
    foreach (hosts[i]) weight_sum += weights[hosts[i]];
    worst = 1.0e9;
    worst_host = -1;
    worst_start = 0;
    worst_got = 0;
    worst_share = 0.0;
    short_windows = 0;
    model.bump("share windows checked");
    if (samples <= window) begin
      model.error($sformatf("%0s: %0d cycles sampled, fewer than one window of %0d", what, samples,
                            window));
      return;
    end
    for (int start = 0; start + window < samples; start++) begin
      int total;
      bit short_window;
      total = 0;
      foreach (hosts[i])
        total += accepted_trace[hosts[i]][start + window] - accepted_trace[hosts[i]][start];
      short_window = 1'b0;
      foreach (hosts[i]) begin
        int host;
        int got;
        real share;
        host = hosts[i];
        got = accepted_trace[host][start + window] - accepted_trace[host][start];
        share = real'(total) * real'(weights[host]) / real'(weight_sum);
        if (share > 0.0 && real'(got) / share < worst) begin
          worst = real'(got) / share;
          worst_host = host;
          worst_start = start;
          worst_got = got;
          worst_share = share;
        end
        if (real'(got) < 0.9 * share) short_window = 1'b1;
      end
      if (short_window) short_windows++;
    end
    $display("%0s: %0d windows of %0d cycles, worst host %0d with %0d grants of a weighted share of %0.1f (%0.1f%%) in the window starting %0d cycles into the run",
             what, samples - window, window, worst_host, worst_got, worst_share, 100.0 * worst,
             worst_start);
    notes.push_back($sformatf("%0s: worst host %0d at %0.1f%% of its weighted share, window at sample %0d",
                              what, worst_host, 100.0 * worst, worst_start));
    if (short_windows > 0)
      model.error($sformatf("%0s: in %0d of %0d windows a host got less than 90%% of its weighted share; worst host %0d with %0d grants of %0.1f",
                            what, short_windows, samples - window, worst_host, worst_got,
                            worst_share));
  endfunction

  // Every host saturates both pipelines with unequal weights
  task test_qos_weighted_share();
    int weights[MAX_HOSTS];
    int hosts[$];
    int window;
    longint measure;
    required = '{"read data checked", "write completions checked", "share windows checked",
                 "load classes checked"};
    min_transactions = 20_000;
    window = 8192;
    measure = 5 * 8192;
    setup_private(1, 1'b0, (num_mports >= 4) ? WAYS_4 : WAYS_2, 0, 1'b0, 512);
    set_load_thresholds(16, 64, 160);
    weights = '{1, 2, 3, 4, 1, 3, 2, 4};
    if (num_hosts == 2) weights = '{1, 3, 1, 1, 1, 1, 1, 1};
    for (int host = 0; host < num_hosts; host++) begin
      set_qos(host, weights[host], 0, 16, 0, 0);
      host_ctl[host].quiet();
      gens[host].read_percent = 67;
      hosts.push_back(host);
      saturate(host);
    end
    repeat (3000) @(posedge vif.clk);
    $display("cycle %0d: measuring shares over %0d cycles", cycle, measure);
    start_sampling();
    repeat (measure) @(posedge vif.clk);
    stop_sampling();
    for (int host = 0; host < num_hosts; host++)
      $display("host %0d: weight %0d, %0d requests accepted over %0d cycles, at most %0d tags outstanding",
               host, weights[host], accepted_trace[host][$] - accepted_trace[host][0],
               accepted_trace[host].size(), most_outstanding[host]);
    check_shares(hosts, weights, window, "weighted share");
    stop_generators();
    wait_idle(50_000);
    check_logs();
  endtask

  // Largest excess of credits received over the rate, over every interval of the samples
  function void check_rate(int host, int rate, int burst, bit mixed, string what);
    real level;
    real lowest;
    int lowest_at;
    real excess;
    int from;
    int to;
    real allowed;
    int samples;
    int total;
    real expected;
    samples = credit_trace[host].size();
    lowest = 0.0;
    lowest_at = 0;
    excess = -1.0e9;
    from = 0;
    to = 0;
    for (int index = 0; index < samples; index++) begin
      level = real'(credit_trace[host][index]) - real'(rate) / 256.0 * real'(index);
      if (index == 0 || level < lowest) begin
        lowest = level;
        lowest_at = index;
      end
      if (level - lowest > excess) begin
        excess = level - lowest;
        from = lowest_at;
        to = index;
      end
    end

    // A REQ credit comes back soon after its grant, so an interval may hold the credits of up
    // to credit_delay earlier cycles of grants. An RWD credit comes back only after the line's
    // data has moved, so a host that writes may also see the credits of the RWD lines that
    // were in its port when the interval began.
    allowed = real'(burst) + 1.0 + real'(rate) / 256.0 * real'(credit_delay);
    if (mixed) allowed += real'(RWD_CREDITS);
    total = credit_trace[host][samples-1] - credit_trace[host][0];
    expected = real'(rate) / 256.0 * real'(on_cycles[host]);
    $display("%0s host %0d (%0s): rate %0d/256, burst %0d: %0d grants in %0d cycles (%0d with traffic on, %0.0f at the rate), worst interval cycles %0d to %0d exceeds the rate by %0.2f, allowed %0.2f",
             what, host, mixed ? "reads and writes" : "reads", rate, burst, total, samples,
             on_cycles[host], expected, from, to, excess, allowed);
    model.bump("rate intervals checked");
    if (excess > allowed)
      model.error($sformatf("%0s host %0d: %0d grants between samples %0d and %0d, the rate of %0d/256 allows %0.2f plus a burst of %0d",
                            what, host, credit_trace[host][to] - credit_trace[host][from], from, to,
                            rate, real'(rate) / 256.0 * real'(to - from), burst));
    if (real'(total) < 0.5 * expected)
      model.error($sformatf("%0s host %0d: %0d grants with traffic on for %0d cycles, under half of the %0.0f its rate gives, so the bucket was not what held it back",
                            what, host, total, on_cycles[host], expected));
  endfunction

  // Switch a regulated host's traffic on and off so that its bucket fills between bursts
  task toggle_traffic(input int host);
    longint started;
    on_cycles[host] = 0;
    fork
      while (toggling) begin
        int span;
        span = int'(rng.range(300, 2500));
        host_ctl[host].gen = gens[host];
        started = cycle;
        repeat (span) begin
          @(posedge vif.clk);
          if (!toggling) break;
        end
        on_cycles[host] += cycle - started;
        if (!toggling) break;
        host_ctl[host].gen = null;
        repeat (int'(rng.range(100, 1500))) begin
          @(posedge vif.clk);
          if (!toggling) break;
        end
      end
    join_none
  endtask

  task rate_phase(input int rates[MAX_HOSTS], input int bursts[MAX_HOSTS],
                  input bit [MAX_HOSTS-1:0] mixed, input longint cycles, input string what);
    // Drain first, so that no request granted under the old setting returns its credit late
    for (int host = 0; host < num_hosts; host++) host_ctl[host].gen = null;
    wait_idle(100_000);
    for (int host = 0; host < num_hosts; host++) begin
      set_bucket(host, rates[host], bursts[host]);
      gens[host].read_percent = (rates[host] == 0 || mixed[host]) ? 67 : 100;
    end
    start_sampling();
    toggling = 1'b1;
    for (int host = 0; host < num_hosts; host++) begin
      if (rates[host] != 0) toggle_traffic(host);
      else saturate(host);
    end
    repeat (cycles) @(posedge vif.clk);
    toggling = 1'b0;
    stop_sampling();
    for (int host = 0; host < num_hosts; host++)
      if (rates[host] != 0) check_rate(host, rates[host], bursts[host], mixed[host], what);
  endtask

  // Regulated hosts at several rates and bursts among unregulated ones
  task test_qos_rate_limit();
    int rates[MAX_HOSTS];
    int bursts[MAX_HOSTS];
    bit [MAX_HOSTS-1:0] mixed;
    int value;
    required = '{"read data checked", "write completions checked", "rate intervals checked",
                 "load classes checked"};
    min_transactions = 5_000;
    if ($value$plusargs("credit_delay=%d", value)) credit_delay = value;
    setup_private(1, 1'b0, (num_mports >= 4) ? WAYS_4 : WAYS_2, 0, 1'b0, 512);
    set_load_thresholds(16, 64, 160);
    // Mixed traffic first, so that a host set to reads only has written enough to stay at reads
    for (int host = 0; host < num_hosts; host++) begin
      host_ctl[host].quiet();
      saturate(host);
    end
    repeat (2000) @(posedge vif.clk);

    // Rates in 8.8 fixed point, kept below a fair share of the delivery so the bucket decides
    if (num_hosts >= 8) begin
      rates = '{8, 16, 32, 24, 12, 0, 0, 0};
      bursts = '{1, 4, 16, 2, 32, 16, 16, 16};
      mixed = 8'b0000_1010;
    end else begin
      rates = '{32, 0, 0, 0, 0, 0, 0, 0};
      bursts = '{4, 16, 16, 16, 16, 16, 16, 16};
      mixed = 8'b0000_0000;
    end
    rate_phase(rates, bursts, mixed, 24_000, "first setting");

    if (num_hosts >= 8) begin
      rates = '{32, 0, 4, 20, 0, 28, 0, 0};
      bursts = '{8, 16, 1, 64, 16, 3, 16, 16};
      mixed = 8'b0010_0001;
    end else begin
      rates = '{64, 20, 0, 0, 0, 0, 0, 0};
      bursts = '{16, 2, 16, 16, 16, 16, 16, 16};
      mixed = 8'b0000_0001;
    end
    rate_phase(rates, bursts, mixed, 24_000, "second setting");
    for (int host = 0; host < num_hosts; host++) host_ctl[host].gen = gens[host];
    stop_generators();
    wait_idle(100_000);
    check_logs();
  endtask

  // Entries and slots a host is guaranteed, the smaller of its two minimums
  function int guaranteed(int min_entries[MAX_HOSTS], int min_slots[MAX_HOSTS], int host);
    return (min_entries[host] < min_slots[host]) ? min_entries[host] : min_slots[host];
  endfunction

  function void check_peaks(int first_active, int min_entries[MAX_HOSTS],
                            int min_slots[MAX_HOSTS], string what);
    for (int host = first_active; host < num_hosts; host++) begin
      for (int pipe = 0; pipe < MAX_PIPES; pipe++) begin
        model.bump("minimums checked");
        $display("%0s: host %0d pipeline %0d held up to %0d bursts in memory, minimum %0d entries and %0d slots",
                 what, host, pipe, model.load.host_peak[host][pipe], min_entries[host],
                 min_slots[host]);
        if (model.load.host_peak[host][pipe] < guaranteed(min_entries, min_slots, host))
          model.error($sformatf("%0s: host %0d reached only %0d bursts in memory in pipeline %0d, below its minimum of %0d entries and %0d slots",
                                what, host, model.load.host_peak[host][pipe], pipe,
                                min_entries[host], min_slots[host]));
      end
    end
  endfunction

  task stop_responses(input int host);
    host_ctl[host].ndr_ready_percent = 0;
    host_ctl[host].drs_ready_percent = 0;
  endtask

  // Hosts whose ports stop taking responses, and the minimums of the others
  task test_qos_min_reserve();
    int weights[MAX_HOSTS];
    int min_entries[MAX_HOSTS];
    int min_slots[MAX_HOSTS];
    int hosts[$];
    int stoppers;
    required = '{"read data checked", "write completions checked", "minimums checked",
                 "load classes checked"};
    min_transactions = 400;
    watchdog_cycles = 60_000;
    setup_private(1, 1'b0, (num_mports >= 4) ? WAYS_4 : WAYS_2, 0, 1'b0, 512);
    set_load_thresholds(16, 64, 160);

    // A long memory latency keeps a request in memory for most of the time it holds its entry,
    // so a host's bursts in memory show the entries it holds
    mem_ctl.latency = 500;
    if (num_hosts >= 8) begin
      weights = '{1, 1, 2, 3, 1, 2, 4, 2};
      min_entries = '{0, 4, 6, 8, 8, 4, 12, 6};
      min_slots = '{0, 6, 4, 8, 8, 12, 4, 6};
    end else begin
      weights = '{1, 1, 1, 1, 1, 1, 1, 1};
      min_entries = '{0, 6, 0, 0, 0, 0, 0, 0};
      min_slots = '{0, 8, 0, 0, 0, 0, 0, 0};
    end
    for (int host = 0; host < num_hosts; host++) begin
      set_qos(host, weights[host], 0, 16, min_entries[host], min_slots[host]);
      host_ctl[host].quiet();
    end

    // Host 0 stops taking responses and fills its tags
    stop_responses(0);
    saturate(0);
    repeat (3000) @(posedge vif.clk);
    $display("cycle %0d: host 0 holds %0d requests with its responses stopped", cycle,
             host_ctl[0].outstanding.size());

    // The others keep their weighted share, and reach their minimums
    model.load.clear_peaks();
    for (int host = 1; host < num_hosts; host++) begin
      hosts.push_back(host);
      saturate(host);
    end
    repeat (2000) @(posedge vif.clk);
    if (num_hosts > 2) start_sampling();
    repeat (10_000) @(posedge vif.clk);
    if (num_hosts > 2) begin
      stop_sampling();
      check_shares(hosts, weights, 8192, "share with host 0 stopped");
    end
    check_peaks(1, min_entries, min_slots, "host 0 stopped");

    // Stop half of the hosts so that only the minimums keep the rest going
    if (num_hosts > 2) begin
      stoppers = num_hosts / 2;
      for (int host = 1; host < stoppers; host++) stop_responses(host);
      repeat (4000) @(posedge vif.clk);
      model.load.clear_peaks();
      repeat (6000) @(posedge vif.clk);
      for (int host = 0; host < stoppers; host++)
        $display("cycle %0d: host %0d holds %0d requests with its responses stopped", cycle, host,
                 host_ctl[host].outstanding.size());
      check_peaks(stoppers, min_entries, min_slots, $sformatf("hosts 0 to %0d stopped", stoppers - 1));
    end

    // Let everything drain
    for (int host = 0; host < num_hosts; host++) begin
      host_ctl[host].ndr_ready_percent = -1;
      host_ctl[host].drs_ready_percent = -1;
    end
    stop_generators();
    wait_idle(100_000);
    check_logs();
  endtask

  // One QOS_MIN write, and what the registers must show afterwards
  task min_write(input int host, input int entries, input int slots, input bit refused,
                 input bit [1:0] over, ref int now_entries[MAX_HOSTS], ref int now_slots[MAX_HOSTS]);
    bit [APB_ADDR_W-1:0] addr;
    bit [31:0] word;
    bit [15:0] value;
    int seen;
    int first_event;
    addr = REG_QOS_BASE + APB_ADDR_W'(host) * QOS_HOST_STRIDE + QOS_MIN;
    value = {8'(slots), 8'(entries)};
    reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_QOS_REFUSED));
    first_event = events.size();
    reg_write(addr, 32'(value));
    if (!refused) begin
      now_entries[host] = entries;
      now_slots[host] = slots;
    end
    reg_read(addr, word);
    model.bump("directed checks");
    if (word != {16'h0, 8'(now_slots[host]), 8'(now_entries[host])})
      model.error($sformatf("QOS_MIN of host %0d reads 0x%04h after a write of 0x%04h that should be %0s, expected 0x%04h",
                            host, word, value, refused ? "refused" : "accepted",
                            {8'(now_slots[host]), 8'(now_entries[host])}));
    reg_read(REG_IRQ_STATUS, word);
    if (word[IRQ_QOS_REFUSED] != refused)
      model.error($sformatf("IRQ_STATUS.QOS_REFUSED is %0d after a QOS_MIN write of 0x%04h to host %0d that should be %0s",
                            word[IRQ_QOS_REFUSED], value, host, refused ? "refused" : "accepted"));
    drain_events();
    seen = 0;
    for (int index = first_event; index < events.size(); index++) begin
      if (events[index].code != EVENT_CODE_QOS_REFUSED) continue;
      seen++;
      if (events[index].host != host || events[index].info != {6'h0, over, value})
        model.error($sformatf("QOS_REFUSED event names host %0d with info 0x%05h, expected host %0d and 0x%05h",
                              events[index].host, events[index].info, host, {6'h0, over, value}));
    end
    if (seen != int'(refused))
      model.error($sformatf("%0d QOS_REFUSED events after a QOS_MIN write of 0x%04h to host %0d, expected %0d",
                            seen, value, host, int'(refused)));
  endtask

  // Minimums whose sums pass a pool after its reserves are refused
  task test_qos_min_refused();
    int entries;
    int entry_limit;
    int slot_limit;
    int now_entries[MAX_HOSTS];
    int now_slots[MAX_HOSTS];
    int last;
    required = '{"directed checks"};
    min_transactions = 0;
    wait_init();
    entries = (num_hosts >= 8) ? 256 : 64;
    entry_limit = entries / 2 - 2 - ((num_hosts >= 8) ? 8 : 4);
    slot_limit = entries / 2 - ((num_hosts >= 8) ? 8 : 4);
    $display("minimum sums allowed: %0d entries and %0d slots per pipeline", entry_limit, slot_limit);
    foreach (now_entries[host]) begin
      now_entries[host] = 0;
      now_slots[host] = 0;
    end
    last = num_hosts - 1;

    // Fill both pools exactly to their limits
    for (int host = 0; host < num_hosts; host++) begin
      int share_entries;
      int share_slots;
      share_entries = entry_limit / num_hosts + ((host == 0) ? entry_limit % num_hosts : 0);
      share_slots = slot_limit / num_hosts + ((host == 0) ? slot_limit % num_hosts : 0);
      min_write(host, share_entries, share_slots, 1'b0, 2'b00, now_entries, now_slots);
    end

    // One more entry, one more slot, or both
    min_write(last, now_entries[last] + 1, now_slots[last], 1'b1, 2'b01, now_entries, now_slots);
    min_write(last, now_entries[last], now_slots[last] + 1, 1'b1, 2'b10, now_entries, now_slots);
    min_write(last, now_entries[last] + 3, now_slots[last] + 2, 1'b1, 2'b11, now_entries,
              now_slots);
    min_write(last, 255, 255, 1'b1, 2'b11, now_entries, now_slots);

    // Lower one host, then raise another by the same amount
    min_write(0, now_entries[0] - 2, now_slots[0] - 3, 1'b0, 2'b00, now_entries, now_slots);
    min_write(last, now_entries[last] + 3, now_slots[last], 1'b1, 2'b01, now_entries, now_slots);
    min_write(last, now_entries[last] + 2, now_slots[last] + 3, 1'b0, 2'b00, now_entries,
              now_slots);

    // A write that lowers a field is accepted while the other stays at its limit
    min_write(last, now_entries[last] - 1, now_slots[last], 1'b0, 2'b00, now_entries, now_slots);

    // One host may take a whole pool once the others give theirs back
    for (int host = 0; host < num_hosts; host++)
      min_write(host, 0, 0, 1'b0, 2'b00, now_entries, now_slots);
    min_write(0, entry_limit, slot_limit, 1'b0, 2'b00, now_entries, now_slots);
    if (num_hosts > 1) min_write(1, 0, 1, 1'b1, 2'b10, now_entries, now_slots);
    if (num_hosts > 1) min_write(1, 1, 0, 1'b1, 2'b01, now_entries, now_slots);
    min_write(0, 0, 0, 1'b0, 2'b00, now_entries, now_slots);
    check_logs();
  endtask

  // Traffic that comes and goes, so that every load class appears
  task test_load_class_random();
    required = '{"read data checked", "write completions checked", "load classes checked",
                 "load class 0 seen", "load class 1 seen", "load class 2 seen",
                 "load class 3 seen"};
    min_transactions = 8_000;
    setup_private(1, 1'b1, WAYS_1, 0, 1'b0, 256);
    if (num_hosts >= 8) set_load_thresholds(12, 60, 150);
    else set_load_thresholds(4, 16, 40);
    for (int host = 0; host < num_hosts; host++) gens[host].limit = -1;
    for (int round = 0; round < 12; round++) begin
      int active;
      active = int'(rng.range(1, num_hosts));
      for (int host = 0; host < num_hosts; host++) begin
        host_ctl[host].gen = (host < active || rng.percent(30)) ? gens[host] : null;
        host_ctl[host].max_outstanding = int'(rng.range(4, NUM_TAGS));
        host_ctl[host].ready_percent = int'(rng.range(40, 100));
      end
      repeat (int'(rng.range(1500, 4000))) @(posedge vif.clk);
      for (int host = 0; host < num_hosts; host++) host_ctl[host].gen = null;
      repeat (int'(rng.range(50, 600))) @(posedge vif.clk);
    end
    for (int host = 0; host < num_hosts; host++) host_ctl[host].gen = gens[host];
    stop_generators();
    wait_idle(100_000);
    for (int level = 0; level < 4; level++)
      model.count[$sformatf("load class %0d seen", level)] = model.load.checked[level];
    check_logs();
  endtask

  // A response held by the link leaves with the load class of the cycle it leaves in
  task test_load_class_held();
    slv_model_txn held;
    slv_model_txn txn;
    required = '{"read data checked", "load classes checked", "directed checks"};
    min_transactions = 200;
    watchdog_cycles = 60_000;
    setup_private(1, 1'b0, (num_mports >= 4) ? WAYS_4 : WAYS_2, 0, 1'b0, 256);
    set_load_thresholds(8, 24, 300);
    for (int host = 0; host < num_hosts; host++) host_ctl[host].quiet();

    // Held while the device is idle, sent while it is busy
    stop_responses(0);
    held = host_ctl[0].send(1'b0, REQ_RDNC, HPA_LINE_W'(line_addr(hpa_block(0, 0), 5)));
    repeat (600) @(posedge vif.clk);
    for (int host = 1; host < num_hosts; host++) saturate(host);
    repeat (3000) @(posedge vif.clk);
    $display("cycle %0d: %0d tracker bursts in memory, releasing host 0's response", cycle,
             model.load.in_flight);
    host_ctl[0].ndr_ready_percent = 100;
    host_ctl[0].drs_ready_percent = 100;
    wait_txn(held, 5_000);
    model.bump("directed checks");
    $display("response held from an idle device and sent at cycle %0d with %0d bursts in memory: load class %0d",
             held.resp_cycle, model.load.in_flight, held.resp_load_class);

    // Held while the device is busy, sent once it is idle
    stop_responses(0);
    held = host_ctl[0].send(1'b0, REQ_RDNC, HPA_LINE_W'(line_addr(hpa_block(0, 0), 9)));
    repeat (1000) @(posedge vif.clk);
    for (int host = 1; host < num_hosts; host++) begin
      gens[host].limit = gens[host].reads_issued + gens[host].writes_issued;
    end
    started_idle_wait(0);
    repeat (500) @(posedge vif.clk);
    $display("cycle %0d: other hosts idle, %0d requests outstanding, releasing host 0's response",
             cycle, model.load.outstanding);
    host_ctl[0].ndr_ready_percent = 100;
    host_ctl[0].drs_ready_percent = 100;
    wait_txn(held, 5_000);
    model.bump("directed checks");
    $display("response held from a busy device and sent at cycle %0d with %0d requests outstanding: load class %0d",
             held.resp_cycle, model.load.outstanding, held.resp_load_class);

    // Idle reads see class 0
    repeat (200) @(posedge vif.clk);
    for (int index = 0; index < 4; index++) do_request(1, 1'b0, REQ_RDNC,
                                                       line_addr(hpa_block(1, 0), index), '0, txn);
    check_logs();
  endtask

  // Wait until every host other than the one named has nothing outstanding
  task started_idle_wait(input int except);
    longint started;
    bit busy;
    started = cycle;
    do begin
      repeat (16) @(posedge vif.clk);
      busy = 1'b0;
      for (int host = 0; host < num_hosts; host++)
        if (host != except && !host_ctl[host].idle()) busy = 1'b1;
      if (cycle - started > 50_000) fail_now("other hosts still busy 50000 cycles after traffic stopped");
    end while (busy);
  endtask

endclass
