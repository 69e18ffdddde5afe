// Top-level tests of QoS arbitration and the load class

class slv_tb_qos_tests extends slv_tb_capacity_tests;

  function new(virtual slv_tb_ctrl_if vif, int num_hosts, int num_mports, int block_shift);
    super.new(vif, num_hosts, num_mports, block_shift);
  endfunction

  // Per-cycle samples of requests accepted, of those by pipeline, of credits received
  // (accepted plus held) and of bursts sent to memory
  int accepted_trace[MAX_HOSTS][$];
  int sent_trace[MAX_HOSTS][MAX_PIPES][$];
  int credit_trace[MAX_HOSTS][$];
  int burst_trace[MAX_HOSTS][$];
  bit sampling = 1'b0;
  int most_outstanding[MAX_HOSTS];

  // Regulated hosts switch their traffic on and off
  bit toggling = 1'b0;
  longint on_cycles[MAX_HOSTS];
  int credit_delay = 16;
  int path_delay = 14;

  task run_test(string name);
    case (name)
      "qos_weighted_share": test_qos_weighted_share();
      "qos_rate_limit": test_qos_rate_limit();
      "qos_min_reserve": test_qos_min_reserve();
      "qos_min_refused": test_qos_min_refused();
      "qos_min_within_share": test_qos_min_within_share();
      "qos_min_light_host": test_qos_min_light_host();
      "qos_min_unused": test_qos_min_unused();
      "load_class_random": test_load_class_random();
      "load_class_held": test_load_class_held();
      "load_class_stalled": test_load_class_stalled();
      "qos_rate_interval": test_qos_rate_interval();
      "qos_burst_zero": test_qos_burst_zero();
      default: super.run_test(name);
    endcase
  endtask

  // Sample after every rising edge has been handled
  task start_sampling();
    for (int host = 0; host < MAX_HOSTS; host++) begin
      accepted_trace[host].delete();
      foreach (sent_trace[host][pipe]) sent_trace[host][pipe].delete();
      credit_trace[host].delete();
      burst_trace[host].delete();
      most_outstanding[host] = 0;
      host_ctl[host].pipe_lines_shift = lines_shift;
    end
    sampling = 1'b1;
    fork
      while (sampling) begin
        @(negedge vif.clk);
        for (int host = 0; host < num_hosts; host++) begin
          accepted_trace[host].push_back(host_ctl[host].requests_sent);
          foreach (sent_trace[host][pipe])
            sent_trace[host][pipe].push_back(host_ctl[host].sent_in_pipe[pipe]);
          burst_trace[host].push_back(int'(model.load.host_bursts[host]));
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

  // A weight of 0 counts as 1
  function int weight_of(int weights[MAX_HOSTS], int host);
    return (weights[host] == 0) ? 1 : weights[host];
  endfunction

  // A host's grants in a pipeline can be no more than its requests for it, so the share tests
  // alternate every host's lines between the pipelines to keep both of its queues busy
  function void alternate_pipes();
    for (int host = 0; host < num_hosts; host++) begin
      gens[host].alternate_pipes = 1'b1;
      gens[host].pipe_lines_shift = lines_shift;
    end
  endfunction

  // Check every window of the samples for 90% of each host's weighted share of each pipeline.
  // A request counts for the pipeline of its line when the host transfers it. The count of a
  // window differs from the pipeline's grants only by the change of the host's queue for that
  // pipeline, at most REQ_CREDITS + RWD_CREDITS.
  function void check_shares(int hosts[$], int weights[MAX_HOSTS], int window, string what);
    int samples;
    int weight_sum;
    samples = sent_trace[hosts[0]][0].size();
    weight_sum = 0;
    foreach (hosts[i]) weight_sum += weight_of(weights, hosts[i]);
    model.bump("share windows checked");
    if (samples <= window) begin
      model.error($sformatf("%0s: %0d cycles sampled, fewer than one window of %0d", what, samples,
                            window));
      return;
    end
    for (int pipe = 0; pipe < MAX_PIPES; pipe++) begin
      real worst;
      int worst_host;
      int worst_start;
      int worst_got;
      real worst_share;
      int short_windows;
      int fewest_total;
      worst = 1.0e9;
      worst_host = -1;
      worst_start = 0;
      worst_got = 0;
      worst_share = 0.0;
      short_windows = 0;
      fewest_total = -1;
      for (int start = 0; start + window < samples; start++) begin
        int total;
        bit short_window;
        total = 0;
        foreach (hosts[i])
          total += sent_trace[hosts[i]][pipe][start + window] - sent_trace[hosts[i]][pipe][start];
        if (fewest_total < 0 || total < fewest_total) fewest_total = total;
        short_window = 1'b0;
        foreach (hosts[i]) begin
          int host;
          int got;
          real share;
          host = hosts[i];
          got = sent_trace[host][pipe][start + window] - sent_trace[host][pipe][start];
          share = real'(total) * real'(weight_of(weights, host)) / real'(weight_sum);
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
      $display("%0s, pipeline %0d: %0d windows of %0d cycles with at least %0d requests, worst host %0d with %0d requests of a weighted share of %0.1f (%0.1f%%) in the window starting %0d cycles into the run, %0d windows short",
               what, pipe, samples - window, window, fewest_total, worst_host, worst_got,
               worst_share, 100.0 * worst, worst_start, short_windows);
      notes.push_back($sformatf("%0s, pipeline %0d: worst host %0d at %0.1f%% of its weighted share, window at sample %0d",
                                what, pipe, worst_host, 100.0 * worst, worst_start));
      if (short_windows > 0)
        model.error($sformatf("%0s, pipeline %0d: in %0d of %0d windows a host got less than 90%% of its weighted share; worst host %0d with %0d requests of %0.1f",
                              what, pipe, short_windows, samples - window, worst_host, worst_got,
                              worst_share));
    end
  endfunction

  // Pools of one pipeline less their reserves, from the Register reference
  function int pool_entries();
    return (num_hosts >= 8) ? 118 : 26;
  endfunction

  function int pool_slots();
    return (num_hosts >= 8) ? 120 : 28;
  endfunction

  // Largest sums of minimums that the Register reference accepts, one below each pool less its
  // reserves
  function int min_entries_limit();
    return pool_entries() - 1;
  endfunction

  function int min_slots_limit();
    return pool_slots() - 1;
  endfunction

  // Sort saturating hosts by whether their minimums lie within their weighted share of each pool
  function void split_by_minimum(int hosts[$], int weights[MAX_HOSTS], int min_entries[MAX_HOSTS],
                                 int min_slots[MAX_HOSTS], ref int fitting[$], ref int exceeding[$]);
    int weight_sum;
    fitting.delete();
    exceeding.delete();
    weight_sum = 0;
    foreach (hosts[i]) weight_sum += weight_of(weights, hosts[i]);
    foreach (hosts[i]) begin
      int host;
      real share_entries;
      real share_slots;
      host = hosts[i];
      share_entries = real'(pool_entries()) * real'(weight_of(weights, host)) / real'(weight_sum);
      share_slots = real'(pool_slots()) * real'(weight_of(weights, host)) / real'(weight_sum);
      $display("host %0d: weight %0d of %0d, minimum %0d entries and %0d slots, weighted share %0.1f entries and %0.1f slots",
               host, weights[host], weight_sum, min_entries[host], min_slots[host], share_entries,
               share_slots);
      if (real'(min_entries[host]) > share_entries || real'(min_slots[host]) > share_slots)
        exceeding.push_back(host);
      else fitting.push_back(host);
    end
  endfunction

  function void report_accepted(int weights[MAX_HOSTS]);
    for (int host = 0; host < num_hosts; host++)
      $display("host %0d: weight %0d, %0d requests accepted over %0d cycles (%0d and %0d in pipelines 0 and 1), at most %0d tags outstanding",
               host, weights[host], accepted_trace[host][$] - accepted_trace[host][0],
               accepted_trace[host].size(), sent_trace[host][0][$] - sent_trace[host][0][0],
               sent_trace[host][1][$] - sent_trace[host][1][0], most_outstanding[host]);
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
    alternate_pipes();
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
    report_accepted(weights);
    check_shares(hosts, weights, window, "weighted share");
    stop_generators();
    wait_idle(50_000);
    check_logs();
  endtask

  // Largest excess of a count over the rate, over every interval of the samples
  function real worst_excess(int trace[$], int rate, output int from, output int to);
    real level;
    real lowest;
    int lowest_at;
    real excess;
    lowest = 0.0;
    lowest_at = 0;
    excess = -1.0e9;
    from = 0;
    to = 0;
    for (int index = 0; index < trace.size(); index++) begin
      level = real'(trace[index]) - real'(rate) / 256.0 * real'(index);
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
    return excess;
  endfunction

  // Grants of a regulated host, seen as credits at its port and as bursts at the memory ports
  function void check_rate(int host, int rate, int burst, bit mixed, string what);
    real excess;
    int from;
    int to;
    real allowed;
    int samples;
    int total;
    real expected;
    samples = credit_trace[host].size();

    // A REQ credit comes back soon after its grant, so an interval may hold the credits of up
    // to credit_delay earlier cycles of grants. An RWD credit comes back only after the line's
    // data has moved, so a host that writes may also see the credits of the RWD lines that
    // were in its port when the interval began.
    excess = worst_excess(credit_trace[host], rate, from, to);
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

    // Every grant of a private line sends one burst to memory, after a delay that differs
    // between requests. Allow the tokens of path_delay cycles, the idle added latency target,
    // so that grants made just before an interval may reach memory inside it.
    excess = worst_excess(burst_trace[host], rate, from, to);
    allowed = real'(burst) + 1.0 + real'(rate) / 256.0 * real'(path_delay);
    $display("%0s host %0d at the memory ports: %0d bursts in %0d cycles, worst interval cycles %0d to %0d holds %0d bursts and exceeds the rate by %0.2f, allowed %0.2f",
             what, host, burst_trace[host][samples-1] - burst_trace[host][0], samples, from, to,
             burst_trace[host][to] - burst_trace[host][from], excess, allowed);
    model.bump("memory rate intervals checked");
    if (excess > allowed)
      model.error($sformatf("%0s host %0d: %0d bursts reach memory between samples %0d and %0d, the rate of %0d/256 allows %0.2f plus a burst of %0d, one token and %0d cycles of path delay",
                            what, host, burst_trace[host][to] - burst_trace[host][from], from, to,
                            rate, real'(rate) / 256.0 * real'(to - from), burst, path_delay));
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
                 "memory rate intervals checked", "load classes checked"};
    min_transactions = 5_000;
    if ($value$plusargs("credit_delay=%d", value)) credit_delay = value;
    if ($value$plusargs("path_delay=%d", value)) path_delay = value;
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
    int fitting[$];
    int exceeding[$];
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
    alternate_pipes();

    // Host 0 stops taking responses and fills its tags
    stop_responses(0);
    saturate(0);
    repeat (3000) @(posedge vif.clk);
    $display("cycle %0d: host 0 holds %0d requests with its responses stopped", cycle,
             host_ctl[0].outstanding.size());

    // The others reach their minimums. Those whose minimums lie within their weighted share
    // keep 90% of that share, counted among their own weights.
    model.load.clear_peaks();
    for (int host = 1; host < num_hosts; host++) begin
      hosts.push_back(host);
      saturate(host);
    end
    split_by_minimum(hosts, weights, min_entries, min_slots, fitting, exceeding);
    foreach (exceeding[i]) $display("host %0d: minimum above its weighted share", exceeding[i]);
    repeat (2000) @(posedge vif.clk);
    if (fitting.size() > 1) start_sampling();
    repeat (10_000) @(posedge vif.clk);
    if (fitting.size() > 1) begin
      stop_sampling();
      report_accepted(weights);
      check_shares(fitting, weights, 8192, "share with host 0 stopped");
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

  // Minimums within every host's weighted share of both pools, every host saturating
  task test_qos_min_within_share();
    int weights[MAX_HOSTS];
    int min_entries[MAX_HOSTS];
    int min_slots[MAX_HOSTS];
    int hosts[$];
    int fitting[$];
    int exceeding[$];
    required = '{"read data checked", "write completions checked", "share windows checked",
                 "minimums checked", "load classes checked"};
    min_transactions = (num_hosts >= 8) ? 10_000 : 4_000;
    setup_private(1, 1'b0, (num_mports >= 4) ? WAYS_4 : WAYS_2, 0, 1'b0, 512);
    set_load_thresholds(16, 64, 160);

    // A longer memory latency keeps both pools full, so the minimums take effect, and keeps a
    // request in memory for most of the time it holds its entry
    mem_ctl.latency = 200;
    if (num_hosts >= 8) begin
      weights = '{1, 2, 3, 4, 1, 3, 2, 4};
      min_entries = '{4, 8, 12, 16, 4, 12, 8, 16};
      min_slots = '{5, 10, 15, 20, 5, 15, 10, 20};
    end else begin
      weights = '{1, 3, 1, 1, 1, 1, 1, 1};
      min_entries = '{5, 18, 0, 0, 0, 0, 0, 0};
      min_slots = '{6, 20, 0, 0, 0, 0, 0, 0};
    end
    for (int host = 0; host < num_hosts; host++) begin
      set_qos(host, weights[host], 0, 16, min_entries[host], min_slots[host]);
      host_ctl[host].quiet();
      gens[host].read_percent = 67;
      hosts.push_back(host);
    end
    split_by_minimum(hosts, weights, min_entries, min_slots, fitting, exceeding);
    if (exceeding.size() > 0) fail_now("a minimum of this test lies above its host's weighted share");
    alternate_pipes();

    // Every host saturates, and the shares are measured once the pools have filled
    model.load.clear_peaks();
    foreach (hosts[i]) saturate(hosts[i]);
    repeat (3000) @(posedge vif.clk);
    $display("cycle %0d: measuring shares over %0d cycles", cycle, 4 * 8192);
    start_sampling();
    repeat (4 * 8192) @(posedge vif.clk);
    stop_sampling();
    report_accepted(weights);
    check_shares(hosts, weights, 8192, "share with minimums set");
    check_peaks(0, min_entries, min_slots, "minimums within shares");
    stop_generators();
    wait_idle(100_000);
    check_logs();
  endtask

  // An earlier request of the host to the same line that was still unanswered at the transfer
  function bit behind_same_line(int host, slv_model_txn txn);
    foreach (host_ctl[host].outstanding[tag]) begin
      slv_model_txn other;
      other = host_ctl[host].outstanding[tag];
      if (other != txn && other.addr == txn.addr && other.issue_cycle < txn.issue_cycle) return 1'b1;
    end
    foreach (host_ctl[host].finished[i]) begin
      slv_model_txn other;
      other = host_ctl[host].finished[i];
      if (other.addr == txn.addr && other.issue_cycle < txn.issue_cycle
          && other.resp_cycle >= txn.issue_cycle)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // A light host below its minimum beside saturating hosts that fill both pools. The host is
  // eligible whenever it has a request waiting, so each of its requests must reach memory
  // within one arbitration round of every host (a grant a cycle) and the 14 cycles of the
  // idle added latency, which covers the path from the port to memory. A request that waits
  // for an earlier one to its line is left out, because requests to a line take effect in
  // allocation order.
  task test_qos_min_light_host();
    int weights[MAX_HOSTS];
    int light;
    int minimum;
    int most_outstanding_light;
    int weight_sum;
    int bound;
    int checked;
    int late;
    int worst;
    int same_line;
    longint delay_sum;
    longint measure;
    bit matched[int unsigned];
    required = '{"read data checked", "write completions checked", "load classes checked",
                 "light host requests checked"};
    min_transactions = (num_hosts >= 8) ? 4_000 : 1_000;
    watchdog_cycles = 60_000;
    setup_private(1, 1'b0, (num_mports >= 4) ? WAYS_4 : WAYS_2, 0, 1'b0, 512);
    set_load_thresholds(16, 64, 160);
    mem_ctl.latency = 500;
    mem_ctl.quiet();
    light = 0;
    most_outstanding_light = 4;
    if (num_hosts >= 8) begin
      weights = '{1, 2, 3, 4, 1, 3, 2, 4};
      minimum = 8;
    end else begin
      weights = '{1, 3, 1, 1, 1, 1, 1, 1};
      minimum = 6;
    end
    weight_sum = 0;
    for (int host = 0; host < num_hosts; host++) begin
      weight_sum += weight_of(weights, host);
      set_qos(host, weights[host], 0, 16, (host == light) ? minimum : 0,
              (host == light) ? minimum : 0);
      host_ctl[host].quiet();
      gens[host].read_percent = 67;
    end
    bound = weight_sum + 14;

    // The others fill both pools
    for (int host = 0; host < num_hosts; host++) if (host != light) saturate(host);
    repeat (3000) @(posedge vif.clk);

    // The light host reads with fewer requests outstanding than its minimum, so it holds fewer
    // entries and slots than its minimum in each pipeline
    measure = 20_000;
    $display("cycle %0d: host %0d reads with at most %0d requests outstanding and a minimum of %0d entries and slots, bound %0d cycles from transfer to memory",
             cycle, light, most_outstanding_light, minimum, bound);
    model.load.watched.delete();
    model.load.watch_host = light;
    gens[light].read_percent = 100;
    host_ctl[light].max_outstanding = most_outstanding_light;
    host_ctl[light].keep_finished = 1'b1;
    saturate(light);
    checked = 0;
    same_line = 0;
    late = 0;
    worst = 0;
    delay_sum = 0;
    repeat (measure) begin
      @(negedge vif.clk);
      while (model.load.watched.size() > 0) begin
        slv_model_load::burst_t sent;
        slv_model_txn found;
        sent = model.load.watched.pop_front();
        found = null;
        foreach (host_ctl[light].outstanding[tag]) begin
          slv_model_txn txn;
          txn = host_ctl[light].outstanding[tag];
          if (txn.decoded && txn.port == sent.port && txn.mem_line == (sent.addr >> LINE_SHIFT)
              && !matched.exists(txn.id) && (found == null || txn.issue_cycle < found.issue_cycle))
            found = txn;
        end
        if (found == null) begin
          model.error($sformatf("burst of host %0d to port %0d address 0x%0h at cycle %0d matches no outstanding request",
                                light, sent.port, sent.addr, sent.cycle));
          continue;
        end
        matched[found.id] = 1'b1;
        if (behind_same_line(light, found)) begin
          same_line++;
          continue;
        end
        checked++;
        model.bump("light host requests checked");
        delay_sum += sent.cycle - found.issue_cycle;
        if (sent.cycle - found.issue_cycle > worst) worst = int'(sent.cycle - found.issue_cycle);
        if (sent.cycle - found.issue_cycle > bound) begin
          late++;
          if (late <= 4)
            $display("host %0d tag %0d transferred at cycle %0d reached memory at cycle %0d, %0d cycles later",
                     light, found.tag, found.issue_cycle, sent.cycle, sent.cycle - found.issue_cycle);
        end
      end
    end
    model.load.watch_host = -1;

    // A request still waiting for memory counts as late once it is past the bound
    foreach (host_ctl[light].outstanding[tag]) begin
      slv_model_txn txn;
      txn = host_ctl[light].outstanding[tag];
      if (txn.decoded && !matched.exists(txn.id) && txn.issue_cycle >= cycle - measure
          && cycle - txn.issue_cycle > bound && !behind_same_line(light, txn))
        late++;
    end
    host_ctl[light].keep_finished = 1'b0;
    $display("host %0d: %0d requests reached memory, %0.1f cycles after their transfer on average, at most %0d, %0d later than %0d cycles, %0d more left out behind an earlier request to their line",
             light, checked, (checked > 0) ? real'(delay_sum) / real'(checked) : 0.0, worst, late,
             bound, same_line);
    notes.push_back($sformatf("light host: %0d requests, at most %0d cycles from transfer to memory, bound %0d",
                              checked, worst, bound));
    if (checked < 100)
      model.error($sformatf("host %0d sent only %0d requests to memory in %0d cycles", light,
                            checked, measure));
    if (late > 0)
      model.error($sformatf("%0d requests of host %0d, which held fewer entries than its minimum, took more than %0d cycles from transfer to memory; worst %0d",
                            late, light, bound, worst));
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

  // Minimums whose sums pass their limits are refused
  task test_qos_min_refused();
    int entry_limit;
    int slot_limit;
    int now_entries[MAX_HOSTS];
    int now_slots[MAX_HOSTS];
    int last;
    required = '{"directed checks"};
    min_transactions = 0;
    wait_init();
    entry_limit = min_entries_limit();
    slot_limit = min_slots_limit();
    $display("minimum sums allowed: %0d entries and %0d slots per pipeline", entry_limit, slot_limit);
    foreach (now_entries[host]) begin
      now_entries[host] = 0;
      now_slots[host] = 0;
    end
    last = num_hosts - 1;

    // Fill both limits exactly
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

    // Give one host a whole limit once the others give theirs back
    for (int host = 0; host < num_hosts; host++)
      min_write(host, 0, 0, 1'b0, 2'b00, now_entries, now_slots);
    min_write(0, entry_limit, slot_limit, 1'b0, 2'b00, now_entries, now_slots);
    if (num_hosts > 1) min_write(1, 0, 1, 1'b1, 2'b10, now_entries, now_slots);
    if (num_hosts > 1) min_write(1, 1, 0, 1'b1, 2'b01, now_entries, now_slots);
    min_write(0, 0, 0, 1'b0, 2'b00, now_entries, now_slots);
    check_logs();
  endtask

  // Read one line of host 0 outside every decoder range and time its NDR
  task unmapped_read(input longint offset, input int bound, input string what);
    slv_model_txn txn;
    longint waited;
    txn = host_ctl[0].send(1'b0, REQ_RDNC, HPA_LINE_W'(line_addr(hpa_block(0, 0), offset)));
    wait_txn(txn, 3_000);
    waited = txn.resp_cycle - txn.issue_cycle;
    $display("cycle %0d: %0s, pipeline %0d, answered %0d cycles after its transfer (bound %0d)",
             cycle, what, pipe_of(offset), waited, bound);
    expect_status(txn, STATUS_DECODE_ERR, what);
    if (waited > bound)
      model.error($sformatf("%0s: NDR %0d cycles after the transfer, bound %0d", what, waited,
                            bound));
  endtask

  // Sum of one field of QOS_MIN over every host, as the registers read
  task read_min_sum(input bit slots, output int total);
    bit [31:0] word;
    total = 0;
    for (int host = 0; host < num_hosts; host++) begin
      reg_read(REG_QOS_BASE + APB_ADDR_W'(host) * QOS_HOST_STRIDE + QOS_MIN, word);
      total += slots ? int'(word[15:8]) : int'(word[7:0]);
    end
  endtask

  // A host without a minimum beside minimums that fill one pool of an idle device
  task test_qos_min_unused();
    string pool;
    bit slots;
    int limit;
    int bound;
    int wanted[MAX_HOSTS];
    int now_entries[MAX_HOSTS];
    int now_slots[MAX_HOSTS];
    int total;
    int held;
    int last;
    required = '{"directed checks"};
    min_transactions = 4;
    if (!$value$plusargs("pool=%s", pool)) pool = "entries";
    if (pool != "entries" && pool != "slots")
      fail_now($sformatf("+pool=%0s is neither entries nor slots", pool));
    slots = (pool == "slots");
    limit = slots ? min_slots_limit() : min_entries_limit();
    wait_init();

    // Leave host 0 without a minimum and give the others the pool less its reserves
    foreach (wanted[host]) begin
      wanted[host] = 0;
      now_entries[host] = 0;
      now_slots[host] = 0;
    end
    last = num_hosts - 1;
    if (num_hosts >= 8) begin
      for (int host = 1; host < last; host++) wanted[host] = 16;
      wanted[last] = (slots ? pool_slots() : pool_entries()) - 16 * (last - 1);
    end else begin
      wanted[last] = slots ? pool_slots() : pool_entries();
    end

    // Bound the answer by one round of every host at weight 1, one grant a cycle, and the
    // 14-cycle idle added latency target
    bound = num_hosts + 14;

    // Write the minimums, refusing any that takes the sum past its limit
    $display("cycle %0d: %0s minimums summing to %0d, limit %0d", cycle, pool,
             slots ? pool_slots() : pool_entries(), limit);
    total = 0;
    for (int host = 1; host < num_hosts; host++) begin
      bit refused;
      refused = (total + wanted[host] > limit);
      if (!refused) total += wanted[host];
      min_write(host, slots ? 0 : wanted[host], slots ? wanted[host] : 0, refused,
                refused ? (slots ? 2'b10 : 2'b01) : 2'b00, now_entries, now_slots);
    end
    read_min_sum(slots, held);
    $display("cycle %0d: %0d %0s held by minimums", cycle, held, pool);
    unmapped_read(3, bound, "read after minimums up to the pool less its reserves");
    unmapped_read(1, bound, "read in the other pipeline after the same minimums");

    // Raise the last host's minimum to reach the limit exactly
    min_write(last, slots ? 0 : now_entries[last] + limit - total,
              slots ? now_slots[last] + limit - total : 0, 1'b0, 2'b00, now_entries, now_slots);
    read_min_sum(slots, held);
    $display("cycle %0d: %0d %0s held by minimums", cycle, held, pool);
    unmapped_read(3, bound, "read with the minimums at their limit");
    unmapped_read(1, bound, "read in the other pipeline with the minimums at their limit");
    check_logs();
  endtask

  // Traffic that comes and goes, so that every load class appears
  task test_load_class_random();
    required = '{"read data checked", "write completions checked", "load classes checked",
                 "load class 0 seen", "load class 1 seen", "load class 2 seen",
                 "load class 3 seen", "offered NDR classes checked",
                 "offered DRS beat 0 classes checked", "offered DRS beat 1 classes checked"};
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

  // A response held by the link keeps the load class of its first offer
  task test_load_class_held();
    slv_model_txn held;
    slv_model_txn txn;
    required = '{"read data checked", "load classes checked", "directed checks",
                 "offered NDR classes checked", "offered DRS beat 0 classes checked",
                 "offered DRS beat 1 classes checked"};
    min_transactions = 200;
    watchdog_cycles = 60_000;
    setup_private(1, 1'b0, (num_mports >= 4) ? WAYS_4 : WAYS_2, 0, 1'b0, 256);
    set_load_thresholds(8, 24, 300);
    for (int host = 0; host < num_hosts; host++) host_ctl[host].quiet();
    host_ctl[0].keep_beats = 1'b1;
    host_ctl[0].beats.delete();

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
    show_beats(held, "read held from an idle device");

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
    show_beats(held, "read held from a busy device");
    host_ctl[0].keep_beats = 1'b0;

    // Idle reads see class 0
    repeat (200) @(posedge vif.clk);
    for (int index = 0; index < 4; index++) do_request(1, 1'b0, REQ_RDNC,
                                                       line_addr(hpa_block(1, 0), index), '0, txn);
    check_logs();
  endtask

  // Both beats of a held read, each with the class of its own offer
  function void show_beats(slv_model_txn txn, string what);
    slv_tb_host_ctl::beat_t first;
    slv_tb_host_ctl::beat_t second;
    model.bump("directed checks");
    first = find_beat(txn, 1'b1, 1'b0, {what, ", beat 0"});
    second = find_beat(txn, 1'b1, 1'b1, {what, ", beat 1"});
    $display("%0s: beat 0 offered at cycle %0d and sent at %0d in class %0d, beat 1 offered at cycle %0d and sent at %0d in class %0d, %0d bursts in memory and %0d requests outstanding now",
             what, first.offer_cycle, first.cycle, first.load_class, second.offer_cycle,
             second.cycle, second.load_class, model.load.in_flight, model.load.outstanding);
  endfunction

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

  // Bounds of the occupancy after each cycle, sampled once the cycle's events are in the model
  int occupancy_low[longint];
  int occupancy_high[longint];
  bit watching_load;

  task watch_load();
    occupancy_low.delete();
    occupancy_high.delete();
    watching_load = 1'b1;
    fork
      while (watching_load) begin
        @(negedge vif.clk);
        occupancy_low[cycle - 1] = model.load.low_now();
        occupancy_high[cycle - 1] = model.load.high_now();
      end
    join_none
  endtask

  // Classes the thresholds allow for the cycles from first to last
  function void class_bounds(longint first, longint last, output int low_class,
                             output int high_class);
    int low;
    int high;
    low = 1 << 20;
    high = 0;
    for (longint at = first; at <= last; at++) begin
      if (!occupancy_low.exists(at)) begin
        model.error($sformatf("no occupancy sample for cycle %0d", at));
        continue;
      end
      if (occupancy_low[at] < low) low = occupancy_low[at];
      if (occupancy_high[at] > high) high = occupancy_high[at];
    end
    low_class = model.load.class_of(low);
    high_class = model.load.class_of(high);
  endfunction

  task wait_offered(input int host, input bit drs, input string what);
    longint started;
    started = cycle;
    while (drs ? !host_ctl[host].drs_offered : !host_ctl[host].ndr_offered) begin
      @(posedge vif.clk);
      if (cycle - started > 20_000) fail_now($sformatf("%0s was never offered", what));
    end
    $display("cycle %0d: %0s offered, link ready held low", cycle, what);
  endtask

  task wait_in_flight(input int bursts, input string what);
    longint started;
    started = cycle;
    while (model.load.in_flight != bursts) begin
      @(posedge vif.clk);
      if (cycle - started > 20_000)
        fail_now($sformatf("%0s: %0d bursts in memory, expected %0d", what, model.load.in_flight,
                           bursts));
    end
  endtask

  // Wait until the bursts in memory have not changed for a while. Reads beyond what a memory
  // port takes wait in its queue, where they count for the load class as well.
  task wait_in_flight_steady(input string what);
    longint started;
    longint since;
    int last;
    started = cycle;
    since = cycle;
    last = model.load.in_flight;
    while (cycle - since < 32 || last == 0) begin
      @(posedge vif.clk);
      if (model.load.in_flight != last) begin
        last = model.load.in_flight;
        since = cycle;
      end
      if (cycle - started > 20_000) fail_now($sformatf("%0s: memory never settled", what));
    end
  endtask

  // Check one held message: its class is that of its first offer, and the load had changed class
  // by the time it transferred
  function void check_held(slv_tb_host_ctl::beat_t beat, string what, int want_offer,
                            int want_sent);
    int low_class;
    int high_class;
    int sent_low;
    int sent_high;
    model.bump("held classes checked");
    class_bounds(beat.offer_cycle - model.load.lag - 1, beat.offer_cycle, low_class, high_class);
    class_bounds(beat.cycle - model.load.lag - 1, beat.cycle, sent_low, sent_high);
    $display("%0s: offered at cycle %0d in class %0d..%0d, sent at cycle %0d in class %0d..%0d, carries class %0d",
             what, beat.offer_cycle, low_class, high_class, beat.cycle, sent_low, sent_high,
             beat.load_class);
    if (low_class != want_offer || high_class != want_offer || sent_low != want_sent
        || sent_high != want_sent)
      model.error($sformatf("%0s: the load was not as the test set it up (class %0d..%0d at the offer, %0d..%0d at the transfer, wanted %0d and %0d)",
                            what, low_class, high_class, sent_low, sent_high, want_offer, want_sent));
    if (beat.cycle - beat.offer_cycle < 16)
      model.error($sformatf("%0s: held only %0d cycles", what, beat.cycle - beat.offer_cycle));
    if (beat.load_class != want_offer)
      model.error($sformatf("%0s: offered at cycle %0d in load class %0d and sent at cycle %0d, carries class %0d",
                            what, beat.offer_cycle, want_offer, beat.cycle, beat.load_class));
  endfunction

  // Transfer of a message's response, the first with its tag after the message was sent
  function slv_tb_host_ctl::beat_t find_beat(slv_model_txn txn, bit drs, bit last, string what);
    foreach (host_ctl[txn.host].beats[i]) begin
      if (host_ctl[txn.host].beats[i].drs == drs && host_ctl[txn.host].beats[i].tag == int'(txn.tag)
          && host_ctl[txn.host].beats[i].last == last
          && host_ctl[txn.host].beats[i].offer_cycle > txn.issue_cycle)
        return host_ctl[txn.host].beats[i];
    end
    model.error($sformatf("%0s: no transfer recorded", what));
    return '{drs: drs, tag: int'(txn.tag), last: last, offer_cycle: 0, cycle: 0, load_class: -1};
  endfunction

  // Responses that the link holds while the load class changes keep the class of their first offer
  task test_load_class_stalled();
    slv_model_txn read_low;
    slv_model_txn write_low;
    slv_model_txn refused_high;
    slv_model_txn loads[$];
    int bursts;
    int loaders;
    required = '{"read data checked", "write completions checked", "load classes checked",
                 "held classes checked", "offered NDR classes checked",
                 "offered DRS beat 0 classes checked", "offered DRS beat 1 classes checked"};
    min_transactions = 30;
    watchdog_cycles = 60_000;
    setup_private(1, 1'b0, (num_mports >= 4) ? WAYS_4 : WAYS_2, 0, 1'b0, 256);
    mem_ctl.quiet();
    for (int host = 0; host < num_hosts; host++) host_ctl[host].quiet();

    // Margins of a few entries either side of each load, because a response may still hold its
    // entry while it is offered
    if (num_hosts >= 8) begin
      set_load_thresholds(16, 48, 400);
      bursts = 64;
    end else begin
      set_load_thresholds(8, 24, 200);
      bursts = 32;
    end
    loaders = num_hosts - 1;
    watch_load();
    host_ctl[0].keep_beats = 1'b1;
    host_ctl[0].beats.delete();

    // Offer a DRS and an NDR from an idle device
    stop_responses(0);
    read_low = host_ctl[0].send(1'b0, REQ_RDNC, HPA_LINE_W'(line_addr(hpa_block(0, 0), 5)));
    write_low = host_ctl[0].send(1'b1, RWD_WRNC, HPA_LINE_W'(line_addr(hpa_block(0, 0), 6)),
                                 rng.line());
    wait_offered(0, 1'b1, "host 0 DRS beat 0 from an idle device");
    wait_offered(0, 1'b0, "host 0 NDR from an idle device");
    repeat (16) @(posedge vif.clk);

    // Load the device with reads that memory keeps
    mem_ctl.hold('1);
    for (int index = 0; index < bursts; index++) begin
      int host;
      host = 1 + index % loaders;
      loads.push_back(host_ctl[host].send(1'b0, REQ_RDNC,
                                          HPA_LINE_W'(line_addr(hpa_block(host, 0), 16 + index))));
    end
    foreach (loads[i]) while (!loads[i].issued) @(posedge vif.clk);
    wait_in_flight_steady("loading");
    $display("cycle %0d: %0d reads held in memory, %0d requests outstanding", cycle,
             model.load.in_flight, model.load.outstanding);

    // Send the NDR and DRS beat 0, hold beat 1, then offer a refusal under load
    host_ctl[0].drs_hold_last = 1'b1;
    host_ctl[0].ndr_ready_percent = 100;
    host_ctl[0].drs_ready_percent = 100;
    wait_txn(write_low, 5_000);
    while (read_low.first_beat_cycle == 0) @(posedge vif.clk);
    host_ctl[0].ndr_ready_percent = 0;
    repeat (2) @(posedge vif.clk);
    refused_high = host_ctl[0].send(1'b1, RWD_WRNC, HPA_LINE_W'(line_addr(hpa_block(0, 1), 7)),
                                    rng.line());
    wait_offered(0, 1'b0, "host 0 NDR from a loaded device");
    repeat (24) @(posedge vif.clk);

    // Let memory answer and the load drain, then release host 0
    mem_ctl.release_at('1, cycle);
    foreach (loads[i]) wait_txn(loads[i], 20_000);
    wait_in_flight(0, "draining");
    repeat (24) @(posedge vif.clk);
    $display("cycle %0d: load drained, %0d requests outstanding, releasing host 0", cycle,
             model.load.outstanding);
    host_ctl[0].drs_hold_last = 1'b0;
    host_ctl[0].ndr_ready_percent = 100;
    wait_txn(read_low, 5_000);
    wait_txn(refused_high, 5_000);
    expect_status(write_low, STATUS_OK, "write held from an idle device");
    model.bump("directed checks");
    if (!read_low.resp_drs || read_low.resp_poison)
      model.error($sformatf("%0s: read held across a load change not answered with clean DRS",
                            read_low.describe()));
    expect_status(refused_high, STATUS_DECODE_ERR, "write outside every range held from a loaded device");

    // Each held message against the class of the cycles around its first offer
    check_held(find_beat(write_low, 1'b0, 1'b1, "NDR held from idle"),
               "NDR held from an idle device into load", 0, 2);
    check_held(find_beat(read_low, 1'b1, 1'b0, "DRS beat 0 held from idle"),
               "DRS beat 0 held from an idle device into load", 0, 2);
    check_held(find_beat(read_low, 1'b1, 1'b1, "DRS beat 1 held under load"),
               "DRS beat 1 held from a loaded device until idle", 2, 0);
    check_held(find_beat(refused_high, 1'b0, 1'b1, "NDR held under load"),
               "NDR held from a loaded device until idle", 2, 0);
    watching_load = 1'b0;
    host_ctl[0].keep_beats = 1'b0;

    // Idle reads see class 0
    repeat (100) @(posedge vif.clk);
    for (int index = 0; index < 4; index++) begin
      slv_model_txn txn;
      do_request(0, 1'b0, REQ_RDNC, line_addr(hpa_block(0, 0), 40 + index), '0, txn);
      model.bump("directed checks");
      if (txn.resp_load_class != 0)
        model.error($sformatf("%0s: idle read carries load class %0d", txn.describe(),
                              txn.resp_load_class));
    end
    check_logs();
  endtask

  // Keep host 0's REQ queue topped up with reads of one pipeline, or of both in turn
  bit interval_feed;

  function longint line_in_pipe(int pipe);
    longint offset;
    offset = longint'(rng.below(1 << lines_shift));
    if (pipe_of(offset) != pipe) offset ^= 1;
    return line_addr(hpa_block(0, 0), offset);
  endfunction

  task feed_pipes(input bit both);
    int pipe;
    pipe = 0;
    interval_feed = 1'b1;
    fork
      while (interval_feed) begin
        while (host_ctl[0].req_queue.size() < 16) begin
          void'(host_ctl[0].send(1'b0, REQ_RDNC, HPA_LINE_W'(line_in_pipe(pipe))));
          if (both) pipe = 1 - pipe;
        end
        @(posedge vif.clk);
      end
    join_none
  endtask

  // A regulated host with a burst of one is granted once every ceil(256 / rate) cycles
  task test_qos_rate_interval();
    int rates[$] = '{33, 100, 255, 3, 64};
    required = '{"read data checked", "grant intervals checked"};
    min_transactions = 500;
    setup_private(1, 1'b0, (num_mports >= 4) ? WAYS_4 : WAYS_2, 0, 1'b0, 512);
    mem_ctl.quiet();
    host_ctl[0].quiet();

    // A short memory latency keeps the reads of one pipeline within its entries at every rate
    mem_ctl.latency = 16;
    foreach (rates[r]) begin
      for (int both = 0; both < 2; both++) begin
        int expected;
        int grants;
        int wrong;
        int shortest;
        int longest;
        longint started;
        longint strobes[$];
        expected = (256 + rates[r] - 1) / rates[r];
        grants = (expected > 20) ? 40 : 120;
        set_bucket(0, rates[r], 1);
        feed_pipes(both[0]);

        // Measure once the credits granted at the port's opening are spent
        repeat (REQ_CREDITS * expected + 64) @(posedge vif.clk);
        host_ctl[0].credit_log[slv_tb_host_ctl::CREDIT_REQ].delete();
        host_ctl[0].log_credits = 1'b1;
        started = cycle;
        while (host_ctl[0].credit_log[slv_tb_host_ctl::CREDIT_REQ].size() < grants + 1) begin
          @(posedge vif.clk);
          if (cycle - started > longint'(grants + 8) * expected + 1000)
            fail_now($sformatf("rate %0d/256: %0d grants in %0d cycles", rates[r],
                               host_ctl[0].credit_log[slv_tb_host_ctl::CREDIT_REQ].size(),
                               cycle - started));
        end
        host_ctl[0].log_credits = 1'b0;
        strobes = host_ctl[0].credit_log[slv_tb_host_ctl::CREDIT_REQ];
        interval_feed = 1'b0;
        @(posedge vif.clk);
        host_ctl[0].req_queue.delete();
        wait_idle(50_000);

        // Every interval between REQ credit returns at the port is one grant interval
        wrong = 0;
        shortest = 1 << 30;
        longest = 0;
        for (int index = 1; index < strobes.size(); index++) begin
          int interval;
          interval = int'(strobes[index] - strobes[index - 1]);
          if (interval < shortest) shortest = interval;
          if (interval > longest) longest = interval;
          if (interval != expected) begin
            if (wrong < 4)
              $display("rate %0d/256: grant interval of %0d cycles ending at cycle %0d", rates[r],
                       interval, strobes[index]);
            wrong++;
          end
        end
        model.bump("grant intervals checked");
        $display("rate %0d/256, burst 1, %0s: %0d grant intervals from cycle %0d, %0d to %0d cycles, %0.3f on average, expected %0d",
                 rates[r], both ? "both pipelines" : "one pipeline", strobes.size() - 1,
                 strobes[0], shortest, longest,
                 real'(strobes[strobes.size() - 1] - strobes[0]) / real'(strobes.size() - 1),
                 expected);
        notes.push_back($sformatf("rate %0d/256 %0s: grant intervals %0d to %0d cycles, expected %0d",
                                  rates[r], both ? "both pipelines" : "one pipeline", shortest,
                                  longest, expected));
        if (wrong > 0)
          model.error($sformatf("rate %0d/256, burst 1, %0s: %0d of %0d grant intervals differ from %0d cycles (%0d to %0d)",
                                rates[r], both ? "both pipelines" : "one pipeline", wrong,
                                strobes.size() - 1, expected, shortest, longest));
      end
    end
    set_bucket(0, 0, 16);
    check_logs();
  endtask

  // Keep one host's queues topped up. Reads of its own lines alternate between the pipelines.
  // Mixed traffic also sends two reads outside its ranges for every read of its own, and
  // writes to the upper half of its block, so that no response channel runs full at one grant
  // a cycle.
  bit zero_feed;

  function longint own_line_in_pipe(int host, int pipe, bit upper);
    longint offset;
    offset = longint'(rng.below(1 << (lines_shift - 1)));
    if (upper) offset += longint'(1) << (lines_shift - 1);
    if (pipe_of(offset) != pipe) offset ^= 1;
    return line_addr(hpa_block(host, 0), offset);
  endfunction

  task feed_burst_zero(input int host, input bit mixed);
    int read_pipe;
    int write_pipe;
    int sent;
    read_pipe = 0;
    write_pipe = 0;
    sent = 0;
    zero_feed = 1'b1;
    fork
      while (zero_feed) begin
        while (host_ctl[host].req_queue.size() < 16) begin
          longint addr;
          if (mixed && sent % 3 != 0) begin
            addr = line_addr(hpa_block(host, 3), longint'(rng.below(64)));
          end else begin
            addr = own_line_in_pipe(host, read_pipe, 1'b0);
            read_pipe = 1 - read_pipe;
          end
          void'(host_ctl[host].send(1'b0, REQ_RDNC, HPA_LINE_W'(addr)));
          sent++;
        end
        while (mixed && host_ctl[host].rwd_queue.size() < 8) begin
          void'(host_ctl[host].send(1'b1, RWD_WRNC,
                                    HPA_LINE_W'(own_line_in_pipe(host, write_pipe, 1'b1)),
                                    rng.line()));
          write_pipe = 1 - write_pipe;
        end
        @(posedge vif.clk);
      end
    join_none
  endtask

  // Grants over the samples against one every ceil(256 / rate) cycles. A span of N cycles
  // holds N / interval such grants to within one. The credits lag the grants, a REQ credit by
  // up to credit_delay cycles and an RWD credit until its line's data has moved, so at either
  // end of the samples up to credit_delay / interval grants, and for mixed traffic the
  // RWD_CREDITS lines of the port, may be counted on the wrong side.
  function void check_grant_rate(int host, int rate, bit mixed, string what);
    int interval;
    int samples;
    int granted;
    real expected;
    real tolerance;
    interval = (256 + rate - 1) / rate;
    samples = credit_trace[host].size();
    granted = credit_trace[host][samples - 1] - credit_trace[host][0];
    expected = real'(samples - 1) / real'(interval);
    tolerance = 1.0 + real'(credit_delay) / real'(interval);
    if (mixed) tolerance += real'(RWD_CREDITS);
    $display("%0s host %0d: %0d grants in %0d cycles, one every %0d cycles gives %0.1f, tolerance %0.2f",
             what, host, granted, samples - 1, interval, expected, tolerance);
    notes.push_back($sformatf("%0s: %0d grants against %0.1f (tolerance %0.2f)", what, granted,
                              expected, tolerance));
    model.bump("grant rates checked");
    if (real'(granted) < expected - tolerance || real'(granted) > expected + tolerance)
      model.error($sformatf("%0s host %0d: %0d grants in %0d cycles, a burst of 1 gives one every %0d cycles, %0.1f within %0.2f",
                            what, host, granted, samples - 1, interval, expected, tolerance));
  endfunction

  // Every interval between REQ credit returns of a host that sends only reads
  function void check_grant_intervals(int host, int rate, longint strobes[$], string what);
    int interval;
    int wrong;
    int shortest;
    int longest;
    interval = (256 + rate - 1) / rate;
    wrong = 0;
    shortest = 1 << 30;
    longest = 0;
    model.bump("grant intervals checked");
    if (strobes.size() < 2) begin
      model.error($sformatf("%0s host %0d: %0d REQ credits returned, no interval to check", what,
                            host, strobes.size()));
      return;
    end
    for (int index = 1; index < strobes.size(); index++) begin
      int gap;
      gap = int'(strobes[index] - strobes[index - 1]);
      if (gap < shortest) shortest = gap;
      if (gap > longest) longest = gap;
      if (gap != interval) begin
        if (wrong < 4)
          $display("%0s host %0d: grant interval of %0d cycles ending at cycle %0d", what, host,
                   gap, strobes[index]);
        wrong++;
      end
    end
    $display("%0s host %0d: %0d grant intervals of %0d to %0d cycles, expected %0d", what, host,
             strobes.size() - 1, shortest, longest, interval);
    if (wrong > 0)
      model.error($sformatf("%0s host %0d: %0d of %0d grant intervals differ from %0d cycles (%0d to %0d)",
                            what, host, wrong, strobes.size() - 1, interval, shortest, longest));
  endfunction

  // One rate with QOS_BURST at 0, the host saturating from an empty bucket
  task burst_zero_phase(input int host, input int rate, input bit mixed, input int window);
    bit [APB_ADDR_W-1:0] base;
    bit [31:0] word;
    int interval;
    longint strobes[$];
    string what;
    base = REG_QOS_BASE + APB_ADDR_W'(host) * QOS_HOST_STRIDE;
    interval = (256 + rate - 1) / rate;
    what = $sformatf("burst 0 at rate %0d/256", rate);
    set_bucket(host, rate, 0);
    reg_read(base + QOS_BURST, word);
    model.bump("directed checks");
    if (word != 32'h0)
      model.error($sformatf("%0s: QOS_BURST of host %0d reads 0x%0h", what, host, word));
    $display("cycle %0d: %0s, host %0d saturating with %0s", cycle, what, host,
             mixed ? "reads and writes" : "reads");
    feed_burst_zero(host, mixed);

    // Measure once the credits of the port's queues are spent
    repeat ((REQ_CREDITS + RWD_CREDITS) * interval + 64) @(posedge vif.clk);
    host_ctl[host].credit_log[slv_tb_host_ctl::CREDIT_REQ].delete();
    host_ctl[host].log_credits = !mixed;
    start_sampling();
    repeat (window) @(posedge vif.clk);
    stop_sampling();
    host_ctl[host].log_credits = 1'b0;
    strobes = host_ctl[host].credit_log[slv_tb_host_ctl::CREDIT_REQ];

    // Drain before the checks, so that every response has been compared
    zero_feed = 1'b0;
    @(posedge vif.clk);
    host_ctl[host].req_queue.delete();
    host_ctl[host].rwd_queue.delete();
    wait_idle(50_000);
    on_cycles[host] = credit_trace[host].size();
    check_rate(host, rate, 1, mixed, what);
    check_grant_rate(host, rate, mixed, what);
    if (!mixed) check_grant_intervals(host, rate, strobes, what);
  endtask

  // A regulated host with QOS_BURST at 0: a read on the idle device, then saturating traffic
  task test_qos_burst_zero();
    int host;
    int rates[$] = '{5, 64, 256, 384};
    bit [APB_ADDR_W-1:0] base;
    bit [31:0] word;
    slv_model_txn txn;
    int bound;
    longint waited;
    required = '{"directed checks", "refusals checked", "read data checked",
                 "write completions checked", "rate intervals checked",
                 "memory rate intervals checked", "grant rates checked",
                 "grant intervals checked"};
    min_transactions = 5_000;

    // Host 2, or the last host of a smaller build
    host = (num_hosts > 2) ? 2 : num_hosts - 1;
    base = REG_QOS_BASE + APB_ADDR_W'(host) * QOS_HOST_STRIDE;
    wait_init();
    for (int index = 0; index < num_hosts; index++) host_ctl[index].quiet();

    // Burst 0, then rate 5, both read back
    reg_write(base + QOS_BURST, 32'h0);
    reg_write(base + QOS_RATE, 32'd5);
    reg_read(base + QOS_BURST, word);
    model.bump("directed checks");
    if (word != 32'h0)
      model.error($sformatf("QOS_BURST of host %0d reads 0x%0h after a write of 0", host, word));
    reg_read(base + QOS_RATE, word);
    model.bump("directed checks");
    if (word != 32'd5)
      model.error($sformatf("QOS_RATE of host %0d reads 0x%0h after a write of 5", host, word));

    // One read outside every range. The bound adds the cycles of one token to the round of every
    // host and the 14-cycle idle added latency target of the other idle-device bounds. A read
    // that is never answered is left to the watchdog.
    bound = (256 + 5 - 1) / 5 + num_hosts + 14;
    txn = host_ctl[host].send(1'b0, REQ_RDNC, HPA_LINE_W'(line_addr(hpa_block(host, 3), 0)));
    $display("cycle %0d: host %0d reads outside its ranges at rate 5/256 and burst 0, bound %0d cycles",
             cycle, host, bound);
    wait_txn(txn, longint'(watchdog_cycles) + 1000);
    waited = txn.resp_cycle - txn.issue_cycle;
    $display("cycle %0d: host %0d answered %0d cycles after the transfer", cycle, host, waited);
    expect_status(txn, STATUS_DECODE_ERR, "read outside every range at burst 0");
    notes.push_back($sformatf("read at burst 0 and rate 5/256 answered after %0d cycles, bound %0d",
                              waited, bound));
    if (waited > bound)
      model.error($sformatf("host %0d at burst 0 and rate 5/256: NDR %0d cycles after the transfer, bound %0d",
                            host, waited, bound));

    // Saturating traffic from an empty bucket. From a rate of 256, reads of its own lines alone
    // would fill the host's DRS channel at one grant every two cycles, so the host also reads
    // outside its ranges and writes, and can then offer more than one request a cycle.
    setup_private(1, 1'b0, (num_mports >= 4) ? WAYS_4 : WAYS_2, 0, 1'b0, 512);
    mem_ctl.quiet();
    mem_ctl.latency = 16;
    foreach (rates[index]) burst_zero_phase(host, rates[index], rates[index] >= 256, 8192);
    set_bucket(host, 0, 16);
    check_logs();
  endtask

endclass
