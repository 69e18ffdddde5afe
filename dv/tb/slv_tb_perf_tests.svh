// Top-level tests of coherent lookup throughput

// Filter lookups per pipeline, written by slv_tb_lookup_monitor in each slv_sf
class slv_tb_lookup_counts;
  static bit bound[2];
  static longint window_start = -1;
  static longint window_end = -1;
  static int lookups[2];
  static int rds_hits[2];
  static int rds_other[2];
  static int unused[2];
  static int evictions[2];

  static function void open(longint start, longint length);
    window_start = start;
    window_end = start + length;
    lookups = '{0, 0};
    rds_hits = '{0, 0};
    rds_other = '{0, 0};
    unused = '{0, 0};
  endfunction
endclass

// Caching host that reads its shared lines again with RdS, each after a silent drop
class slv_tb_hit_gen extends slv_tb_cache;
  int pipe[longint];
  int next_index;
  bit looping;
  longint window_start;
  longint window_end;
  int sent[2];
  int misses;

  function new(int host, longint seed);
    super.new(host, seed);
    next_index = 0;
    looping = 1'b0;
    window_start = -1;
    window_end = -1;
    sent = '{0, 0};
    misses = 0;
  endfunction

  function void add_line(longint line, int line_pipe);
    lines.push_back(line);
    pipe[line] = line_pipe;
  endfunction

  virtual function slv_model_txn next(int host, bit rwd);
    if (rwd || request_queue.size() > 0 || !looping) return super.next(host, rwd);
    if (reading.size() >= max_reads) return null;

    // Take the next line in turn that is held and idle
    for (int attempt = 0; attempt < lines.size(); attempt++) begin
      longint line;
      line = lines[next_index];
      next_index = (next_index + 1) % lines.size();
      if (line_busy(line)) continue;
      if (state_of(line) != COPY_SHARED) begin
        misses++;
        continue;
      end
      drop(line);
      issued++;
      reading[line] = make_read(line, REQ_RDS);
      return reading[line];
    end
    return null;
  endfunction

  // Count the reads sent inside the window, by pipeline
  virtual function void finished(slv_model_txn txn);
    longint line;
    line = longint'(txn.addr);
    if (txn.coherent && !txn.rwd && txn.issued && txn.resp_drs && pipe.exists(line)
        && txn.issue_cycle >= window_start && txn.issue_cycle < window_end)
      sent[pipe[line]]++;
    super.finished(txn);
  endfunction
endclass

class slv_tb_perf_tests extends slv_tb_port_tests;
  slv_tb_hit_gen hits[MAX_HOSTS];

  function new(virtual slv_tb_ctrl_if vif, int num_hosts, int num_mports, int block_shift);
    super.new(vif, num_hosts, num_mports, block_shift);
  endfunction

  task run_test(string name);
    case (name)
      "coherent_hit_rate": test_coherent_hit_rate();
      "coherent_private_mix": test_coherent_private_mix();
      "coherent_hit_rate_4way": test_coherent_hit_rate(num_mports, 0);
      "coherent_private_split": test_coherent_private_split();
      default: super.run_test(name);
    endcase
  endtask

  // Give each looping host its own lines, half in each pipeline, each held shared by that host
  // and by its sharer. A pipeline of 0 or 1 takes every line instead.
  task warm_hits(input int hosts[$], input int sharers[$], input int per_host,
                 input int only_pipe = -1);
    slv_model_txn txns[$];
    longint offset;
    foreach (hosts[i]) begin
      int host;
      host = hosts[i];
      hits[host] = new(host, seed);
      hits[host].private_gen = caches[host].private_gen;
      hits[host].max_reads = per_host;
      caches[host] = hits[host];
      host_ctl[host].cache = hits[host];
      host_ctl[host].gen = hits[host];
    end

    // Lines at consecutive offsets sit in different sets, so no set fills
    offset = 0;
    foreach (hosts[i]) begin
      int taken[2];
      int quota[2];
      taken = '{0, 0};
      quota = '{per_host / 2, per_host / 2};
      if (only_pipe >= 0) begin
        quota[only_pipe] = per_host;
        quota[1 - only_pipe] = 0;
      end
      while (taken[0] + taken[1] < per_host) begin
        int line_pipe;
        line_pipe = pipe_of(offset);
        if (taken[line_pipe] < quota[line_pipe]) begin
          hits[hosts[i]].add_line(shared_line(hosts[i], 0, offset), line_pipe);
          txns.push_back(caches[hosts[i]].request(shared_line(hosts[i], 0, offset), REQ_RDS));
          txns.push_back(caches[sharers[i]].request(shared_line(sharers[i], 0, offset), REQ_RDS));
          taken[line_pipe]++;
        end
        offset++;
      end
    end
    wait_all(txns, 200_000);
    wait_quiet(20_000, "warm-up");
    foreach (txns[i]) begin
      model.bump("directed checks");
      if (!txns[i].resp_drs) model.error($sformatf("%0s: warm-up RdS got no data", txns[i].describe()));
    end
    $display("cycle %0d: %0d lines held shared, %0d per looping host", cycle, txns.size() / 2,
             per_host);
  endtask

  // Open a measurement window on the looping hosts, then run it
  task hit_window(input int hosts[$], input longint settle, input longint window,
                  output int sent[2], output int snoops);
    int snoops_start;
    longint started;
    bit busy;
    snoops_start = 0;
    foreach (hosts[i]) begin
      hits[hosts[i]].window_start = cycle + settle;
      hits[hosts[i]].window_end = cycle + settle + window;
      hits[hosts[i]].sent = '{0, 0};
      hits[hosts[i]].looping = 1'b1;
    end
    slv_tb_lookup_counts::open(cycle + settle, window);
    repeat (settle) @(posedge vif.clk);
    for (int host = 0; host < num_hosts; host++) snoops_start += caches[host].snoops_seen;
    repeat (window) @(posedge vif.clk);
    snoops = -snoops_start;
    for (int host = 0; host < num_hosts; host++) snoops += caches[host].snoops_seen;
    foreach (hosts[i]) hits[hosts[i]].looping = 1'b0;

    // Let the looping hosts finish their reads, which may end after the window
    started = cycle;
    do begin
      repeat (8) @(posedge vif.clk);
      busy = 1'b0;
      foreach (hosts[i]) if (host_busy(hosts[i])) busy = 1'b1;
      if (cycle - started > 50_000) fail_now($sformatf("looping hosts still busy%0s", cache_text()));
    end while (busy);
    sent = '{0, 0};
    foreach (hosts[i]) begin
      sent[0] += hits[hosts[i]].sent[0];
      sent[1] += hits[hosts[i]].sent[1];
    end
  endtask

  // RdS hits from every host: each pipeline accepts one coherent request every two cycles
  task test_coherent_hit_rate(input int shared_ways = 0, input int shared_granule = -1);
    int hosts[$];
    int sharers[$];
    int sent[2];
    int snoops;
    int misses;
    longint window;
    required = '{"coherent fills checked", "directed checks", "hit rate measured"};
    window = 10_000;
    min_transactions = int'(window) / 4;
    setup_coherent(1, 8'((1 << num_hosts) - 1), 1'b0, shared_ways, shared_granule);
    for (int host = 0; host < num_hosts; host++) begin
      hosts.push_back(host);
      sharers.push_back((host + 1) % num_hosts);
    end
    warm_hits(hosts, sharers, (num_hosts >= 8) ? 32 : 64);
    hit_window(hosts, 2_000, window, sent, snoops);

    // Count the hits where the filter takes the lookup, not where the host sends the read,
    // because the backlog queued ahead of the filter differs at the window's two edges. A
    // pipeline at exactly one lookup every two cycles takes window / 2 of them.
    misses = 0;
    foreach (hosts[i]) misses += hits[hosts[i]].misses;
    for (int pipe = 0; pipe < 2; pipe++) begin
      int accepted;
      real rate;
      model.bump("directed checks");
      if (!slv_tb_lookup_counts::bound[pipe]) begin
        model.error($sformatf("no lookup monitor is bound in pipeline %0d, so its hits cannot be counted",
                              pipe));
        continue;
      end
      accepted = slv_tb_lookup_counts::rds_hits[pipe];
      rate = real'(accepted) / real'(window);
      $display("coherent RdS hits, pipeline %0d: %0d accepted by the filter in %0d cycles, %0.3f per cycle (target at least 0.5)",
               pipe, accepted, window, rate);
      $display("  pipeline %0d: %0d lookups in all, %0d read slots unused, %0d RdS not hits, %0d hit reads sent by hosts",
               pipe, slv_tb_lookup_counts::lookups[pipe], slv_tb_lookup_counts::unused[pipe],
               slv_tb_lookup_counts::rds_other[pipe], sent[pipe]);
      notes.push_back($sformatf("pipeline %0d: %0.3f RdS hits accepted by the filter per cycle, target 0.5 (%0d reads sent by hosts in the window)",
                                pipe, rate, sent[pipe]));
      if (2 * accepted < window)
        model.error($sformatf("pipeline %0d accepted %0.3f coherent RdS hits per cycle, below the target of 0.5",
                              pipe, rate));
      if (slv_tb_lookup_counts::rds_other[pipe] != 0)
        model.error($sformatf("pipeline %0d: %0d RdS lookups in the window had an outcome other than SF_PROCEED",
                              pipe, slv_tb_lookup_counts::rds_other[pipe]));
    end
    model.bump("directed checks");
    if (snoops != 0) model.error($sformatf("%0d BIInvs during a window of RdS hits on shared lines", snoops));
    if (misses != 0) model.error($sformatf("%0d lines were found not held during the window", misses));
    model.bump("hit rate measured");
    check_logs();
  endtask

  // Log each private host's chances to issue, draws taken and read latency over a window
  int issue_chances_start[MAX_HOSTS];
  int issues_drawn_start[MAX_HOSTS];
  int reads_start[MAX_HOSTS];
  longint read_latency_start[MAX_HOSTS];

  function void issue_start(int hosts[$]);
    foreach (hosts[i]) begin
      issue_chances_start[hosts[i]] = host_ctl[hosts[i]].issue_chances;
      issues_drawn_start[hosts[i]] = host_ctl[hosts[i]].issues_drawn;
      reads_start[hosts[i]] = host_ctl[hosts[i]].reads_done;
      read_latency_start[hosts[i]] = host_ctl[hosts[i]].read_latency_sum;
    end
  endfunction

  function void issue_report(int hosts[$], string when);
    foreach (hosts[i]) begin
      int host;
      int reads;
      host = hosts[i];
      reads = host_ctl[host].reads_done - reads_start[host];
      $display("host %0d %0s: %0d chances to issue, %0d issued by the draw, %0d reads at %0.2f cycles mean latency",
               host, when, host_ctl[host].issue_chances - issue_chances_start[host],
               host_ctl[host].issues_drawn - issues_drawn_start[host], reads,
               real'(host_ctl[host].read_latency_sum - read_latency_start[host]) /
               real'((reads > 0) ? reads : 1));
    end
  endfunction

  // Private delivery of some hosts, alone and beside coherent RdS hits of the others
  task test_coherent_private_mix();
    int private_hosts[$];
    int hit_hosts[$];
    int sharers[$];
    int accepted[2];
    int snoops;
    int lines_start;
    int issue_percent;
    int value;
    longint settle;
    longint window;
    real alone;
    real mixed;
    real coherent;
    required = '{"coherent fills checked", "directed checks", "read data checked",
                 "write completions checked", "private delivery compared"};
    settle = 3_000;
    window = 12_000;
    min_transactions = int'(window) / 4;
    issue_percent = 12;
    if ($value$plusargs("private_issue=%d", value)) issue_percent = value;
    setup_coherent(1, 8'((1 << num_hosts) - 1), 1'b1);
    for (int host = 0; host < num_hosts; host++) begin
      if (host < num_hosts / 2) private_hosts.push_back(host);
      else hit_hosts.push_back(host);
    end
    foreach (hit_hosts[i]) sharers.push_back(private_hosts[i % private_hosts.size()]);
    warm_hits(hit_hosts, sharers, (num_hosts >= 8) ? 32 : 64);

    // Keep the private traffic below the memory ports' rate, so that the coherent reads fit
    // beside it and the comparison shows the pipelines rather than memory sharing.
    foreach (private_hosts[i]) begin
      int host;
      host = private_hosts[i];
      caches[host].private_percent = 100;
      gens[host].limit = -1;
      host_ctl[host].issue_percent = issue_percent;
    end
    repeat (settle) @(posedge vif.clk);
    lines_start = 0;
    foreach (private_hosts[i]) lines_start -= host_ctl[private_hosts[i]].lines_delivered;
    issue_start(private_hosts);
    repeat (window) @(posedge vif.clk);
    foreach (private_hosts[i]) lines_start += host_ctl[private_hosts[i]].lines_delivered;
    issue_report(private_hosts, "alone");
    alone = real'(lines_start) / real'(window);
    $display("cycle %0d: private delivery of %0d hosts alone: %0.3f lines per cycle", cycle,
             private_hosts.size(), alone);

    // The same private traffic with the other hosts looping on RdS hits
    fork
      hit_window(hit_hosts, settle, window, accepted, snoops);
      begin
        repeat (settle) @(posedge vif.clk);
        lines_start = 0;
        foreach (private_hosts[i]) lines_start -= host_ctl[private_hosts[i]].lines_delivered;
        issue_start(private_hosts);
        repeat (window) @(posedge vif.clk);
        foreach (private_hosts[i]) lines_start += host_ctl[private_hosts[i]].lines_delivered;
        issue_report(private_hosts, "beside coherent traffic");
        mixed = real'(lines_start) / real'(window);
      end
    join
    coherent = real'(accepted[0] + accepted[1]) / real'(window);
    $display("private delivery of %0d hosts beside coherent traffic: %0.3f lines per cycle (alone %0.3f, at least %0.3f needed)",
             private_hosts.size(), mixed, alone, 0.97 * alone);
    $display("coherent RdS hits of %0d hosts meanwhile: %0.3f and %0.3f per cycle in pipelines 0 and 1",
             hit_hosts.size(), real'(accepted[0]) / real'(window), real'(accepted[1]) / real'(window));
    notes.push_back($sformatf("private delivery %0.3f lines per cycle alone, %0.3f beside %0.3f coherent reads per cycle",
                              alone, mixed, coherent));

    // The interface specification gives no figure for mixed traffic, so the private hosts must
    // keep their own rate within 3 percent.
    model.bump("directed checks");
    if (mixed < 0.97 * alone)
      model.error($sformatf("private delivery fell from %0.3f to %0.3f lines per cycle beside coherent traffic",
                            alone, mixed));
    if (snoops != 0) model.error($sformatf("%0d BIInvs during a window of RdS hits on shared lines", snoops));
    for (int pipe = 0; pipe < 2; pipe++) begin
      if (16 * accepted[pipe] < window)
        model.error($sformatf("pipeline %0d took %0d coherent reads, too few to load its filter",
                              pipe, accepted[pipe]));
    end
    model.bump("private delivery compared");

    // Stop the private hosts and drain
    foreach (private_hosts[i]) begin
      gens[private_hosts[i]].limit = gens[private_hosts[i]].reads_issued
          + gens[private_hosts[i]].writes_issued;
      host_ctl[private_hosts[i]].issue_percent = 100;
    end
    wait_quiet(50_000, "drain");
    check_logs();
  endtask

  function int private_lines(int hosts[$]);
    int total;
    total = 0;
    foreach (hosts[i]) total += host_ctl[hosts[i]].lines_delivered;
    return total;
  endfunction

  // Count private delivery in equal slices of a window, after the settle cycles
  task private_slices(input int hosts[$], input longint settle, input int slices,
                      input longint slice, output real rates[$]);
    int start;
    repeat (settle) @(posedge vif.clk);
    rates.delete();
    for (int index = 0; index < slices; index++) begin
      start = private_lines(hosts);
      repeat (slice) @(posedge vif.clk);
      rates.push_back(real'(private_lines(hosts) - start) / real'(slice));
    end
  endtask

  // Mean of the slice rates and its standard error
  function void slice_stats(real rates[$], output real mean, output real error);
    real sum;
    real squares;
    sum = 0.0;
    foreach (rates[i]) sum += rates[i];
    mean = sum / real'(rates.size());
    squares = 0.0;
    foreach (rates[i]) squares += (rates[i] - mean) * (rates[i] - mean);
    error = $sqrt(squares / real'(rates.size() - 1) / real'(rates.size()));
  endfunction

  // Private delivery in pipeline 0 alone, then beside RdS hits that use pipeline 1 only
  task test_coherent_private_split();
    int private_hosts[$];
    int hit_hosts[$];
    int sharers[$];
    int accepted[2];
    int snoops;
    int misses;
    int issue_percent;
    int value;
    int slices;
    longint settle;
    longint slice;
    longint window;
    longint mask;
    real alone_rates[$];
    real mixed_rates[$];
    real alone;
    real mixed;
    real alone_error;
    real mixed_error;
    real ratio;
    real ratio_error;
    required = '{"coherent fills checked", "directed checks", "read data checked",
                 "write completions checked", "private delivery compared"};

    // Use longer slices in the reduced build, whose one private host delivers a quarter of
    // the lines.
    settle = 3_000;
    slices = 12;
    slice = (num_hosts >= 8) ? 8_000 : 128_000;
    window = slices * slice;
    min_transactions = int'(window) / 8;
    issue_percent = 8;
    if ($value$plusargs("private_issue=%d", value)) issue_percent = value;
    setup_coherent(1, 8'((1 << num_hosts) - 1), 1'b1, num_mports, 0);
    for (int host = 0; host < num_hosts; host++) begin
      if (host < num_hosts / 2) private_hosts.push_back(host);
      else hit_hosts.push_back(host);
    end
    foreach (hit_hosts[i]) sharers.push_back(private_hosts[i % private_hosts.size()]);
    warm_hits(hit_hosts, sharers, (num_hosts >= 8) ? 32 : 64, 1);

    // Keep every private line in pipeline 0
    mask = (longint'(1) << lines_shift) - 1;
    foreach (private_hosts[i]) begin
      int host;
      longint kept[$];
      host = private_hosts[i];
      foreach (gens[host].good_lines[j])
        if (pipe_of(gens[host].good_lines[j] & mask) == 0) kept.push_back(gens[host].good_lines[j]);
      $display("host %0d: %0d of %0d private lines in pipeline 0", host, kept.size(),
               gens[host].good_lines.size());
      if (kept.size() == 0) fail_now($sformatf("host %0d has no private line in pipeline 0", host));
      gens[host].good_lines = kept;
      caches[host].private_percent = 100;
      gens[host].limit = -1;
      host_ctl[host].issue_percent = issue_percent;
    end

    // Measure the private traffic alone
    private_slices(private_hosts, settle, slices, slice, alone_rates);
    slice_stats(alone_rates, alone, alone_error);
    $display("cycle %0d: private delivery of %0d hosts alone: %0.4f lines per cycle over %0d cycles, standard error %0.4f",
             cycle, private_hosts.size(), alone, window, alone_error);

    // Measure it again beside the looping hosts
    fork
      hit_window(hit_hosts, settle, window, accepted, snoops);
      private_slices(private_hosts, settle, slices, slice, mixed_rates);
    join
    slice_stats(mixed_rates, mixed, mixed_error);
    misses = 0;
    foreach (hit_hosts[i]) misses += hits[hit_hosts[i]].misses;
    ratio = mixed / alone;
    ratio_error = ratio * $sqrt((alone_error / alone) ** 2 + (mixed_error / mixed) ** 2);
    $display("private delivery of %0d hosts beside coherent traffic: %0.4f lines per cycle over %0d cycles, standard error %0.4f",
             private_hosts.size(), mixed, window, mixed_error);
    $display("private delivery beside the hits is %0.2f%% of that alone, standard error %0.2f%% (at least 97%% needed)",
             100.0 * ratio, 100.0 * ratio_error);
    $display("coherent RdS hits of %0d hosts meanwhile: %0.3f and %0.3f per cycle in pipelines 0 and 1",
             hit_hosts.size(), real'(accepted[0]) / real'(window), real'(accepted[1]) / real'(window));
    notes.push_back($sformatf("private delivery in pipeline 0 %0.4f lines per cycle alone, %0.4f beside %0.3f RdS hits per cycle in pipeline 1 (%0.2f%%, standard error %0.2f%%)",
                              alone, mixed, real'(accepted[1]) / real'(window), 100.0 * ratio,
                              100.0 * ratio_error));

    // A ratio whose standard error exceeds a third of the 3 percent margin cannot tell a pass
    // from a fail, so it fails too.
    model.bump("directed checks");
    if (mixed < 0.97 * alone)
      model.error($sformatf("private delivery in pipeline 0 fell from %0.4f to %0.4f lines per cycle beside RdS hits in pipeline 1",
                            alone, mixed));
    if (ratio_error > 0.01)
      model.error($sformatf("standard error of the delivery ratio is %0.2f%%, too large for a 3%% margin",
                            100.0 * ratio_error));
    if (snoops != 0) model.error($sformatf("%0d BIInvs during a window of RdS hits on shared lines", snoops));
    if (misses != 0) model.error($sformatf("%0d lines were found not held during the window", misses));
    if (16 * accepted[1] < window)
      model.error($sformatf("pipeline 1 took %0d coherent reads, too few to load its filter", accepted[1]));
    model.bump("private delivery compared");

    // Stop the private hosts and drain
    foreach (private_hosts[i]) begin
      gens[private_hosts[i]].limit = gens[private_hosts[i]].reads_issued
          + gens[private_hosts[i]].writes_issued;
      host_ctl[private_hosts[i]].issue_percent = 100;
    end
    wait_quiet(50_000, "drain");
    check_logs();
  endtask

endclass
