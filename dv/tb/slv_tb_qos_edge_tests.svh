// Top-level tests of the QoS registers at their edge values

class slv_tb_qos_edge_tests extends slv_tb_qos_min_tests;

  function new(virtual slv_tb_ctrl_if vif, int num_hosts, int num_mports, int block_shift);
    super.new(vif, num_hosts, num_mports, block_shift);
  endfunction

  task run_test(string name);
    case (name)
      "qos_bucket_edges": test_qos_bucket_edges();
      default: super.run_test(name);
    endcase
  endtask

  // Answer bound of each request of a watched host, from its transfer
  bit answer_watching = 1'b0;
  bit answer_watched[MAX_HOSTS];
  int token_cycles[MAX_HOSTS];
  int round_cycles[MAX_HOSTS];
  int path_cycles;
  int answer_horizon;
  longint answer_from;
  int ahead_at[int unsigned];
  bit late_flagged[int unsigned];
  int sent_seen[MAX_HOSTS];
  int bound_checked[MAX_HOSTS];
  int bound_late[MAX_HOSTS];
  longint bound_worst[MAX_HOSTS];
  longint bound_worst_limit[MAX_HOSTS];
  int bucket_weights[MAX_HOSTS];
  int tracker_entries;
  string part_name;
  int part_first_error;

  // A DRS line takes two beats of the host's DRS channel, so a host that only reads is
  // answered at most half a line a cycle
  localparam int READ_REACH = 128;

  function int burst_taken(int burst);
    return (burst == 0) ? 1 : burst;
  endfunction

  function int cycles_per_token(int rate);
    return (rate == 0) ? 1 : (256 + rate - 1) / rate;
  endfunction

  // One arbitration round of every host, one grant a cycle. As in the minimum tests, a grant
  // may wait for the credit of every other host (two weights) and one turn of each.
  function int round_of_hosts(int host);
    int total;
    total = 1;
    for (int other = 0; other < num_hosts; other++)
      if (other != host) total += 2 * ((bucket_weights[other] == 0) ? 1 : bucket_weights[other]) + 1;
    return total;
  endfunction

  // A request waits for the tokens of the requests its host sent before it to its pipeline and
  // still had outstanding, and for its own. The specification does not order grants between a
  // host's two pipelines, so the other pipeline is allowed one token before each of these. Each
  // token may be followed by one round of every host and the two beats of a DRS line at the
  // port. After its grant the request needs the 14-cycle idle added latency and the memory
  // latency, and may wait on one memory port's data bus behind every tracker entry, two beats
  // each.
  function longint answer_bound(int host, slv_model_txn txn);
    int ahead;
    if (answer_horizon > 0) return answer_horizon;
    ahead = ahead_at.exists(txn.id) ? ahead_at[txn.id] : NUM_TAGS;
    return 2 * longint'(ahead + 1) * longint'(token_cycles[host] + round_cycles[host] + 2)
           + longint'(path_cycles);
  endfunction

  // Waits count from the transfer, or from the end of a hold that the test places on every pool
  function longint answer_start(slv_model_txn txn);
    return (txn.issue_cycle > answer_from) ? txn.issue_cycle : answer_from;
  endfunction

  function void note_late(int host, slv_model_txn txn, string how);
    string basis;
    bound_late[host]++;
    if (bound_late[host] > 3) return;
    if (answer_horizon > 0) basis = "the watchdog's horizon";
    else
      basis = $sformatf("%0d cycles a token, round %0d, path %0d", token_cycles[host],
                        round_cycles[host], path_cycles);
    model.error($sformatf("%0s: %0s, transferred at cycle %0d with %0d requests of its host ahead in its pipeline, %0s, bound %0d cycles (%0s)",
                          part_name, txn.describe(), txn.issue_cycle,
                          ahead_at.exists(txn.id) ? ahead_at[txn.id] : -1, how,
                          answer_bound(host, txn), basis));
  endfunction

  // Note how many requests of its host each new request finds outstanding in its pipeline
  function void note_transfers(int host);
    if (host_ctl[host].requests_sent == sent_seen[host]) return;
    sent_seen[host] = host_ctl[host].requests_sent;
    foreach (host_ctl[host].outstanding[tag]) begin
      slv_model_txn txn;
      int ahead;
      txn = host_ctl[host].outstanding[tag];
      if (ahead_at.exists(txn.id)) continue;
      if (!txn.decoded) model.error($sformatf("%0s: %0s was not decoded", part_name, txn.describe()));
      ahead = 0;
      foreach (host_ctl[host].outstanding[other])
        if (other != tag && host_ctl[host].outstanding[other].issue_cycle <= txn.issue_cycle
            && pipe_of(longint'(host_ctl[host].outstanding[other].addr))
               == pipe_of(longint'(txn.addr)))
          ahead++;
      ahead_at[txn.id] = ahead;
    end
  endfunction

  // Check each finished request against its bound
  function void check_answers(int host);
    while (host_ctl[host].finished.size() > 0) begin
      slv_model_txn txn;
      longint waited;
      longint bound;
      txn = host_ctl[host].finished.pop_front();
      if (!txn.done) begin
        model.error($sformatf("%0s: %0s was abandoned", part_name, txn.describe()));
        continue;
      end
      waited = txn.resp_cycle - answer_start(txn);
      bound = answer_bound(host, txn);
      model.bump("answer bounds checked");
      bound_checked[host]++;
      if (waited > bound_worst[host]) begin
        bound_worst[host] = waited;
        bound_worst_limit[host] = bound;
      end
      if (waited > bound && !late_flagged.exists(txn.id))
        note_late(host, txn, $sformatf("answered %0d cycles later", waited));
      late_flagged.delete(txn.id);
      ahead_at.delete(txn.id);
    end
  endfunction

  // Whether every request still outstanding is past its bound
  function bit all_late(int host);
    foreach (host_ctl[host].outstanding[tag]) begin
      slv_model_txn txn;
      txn = host_ctl[host].outstanding[tag];
      if (cycle - answer_start(txn) <= answer_bound(host, txn)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Flag requests still unanswered past their bound
  function void check_pending(int host);
    foreach (host_ctl[host].outstanding[tag]) begin
      slv_model_txn txn;
      txn = host_ctl[host].outstanding[tag];
      if (late_flagged.exists(txn.id) || !ahead_at.exists(txn.id)) continue;
      if (cycle - answer_start(txn) > answer_bound(host, txn)) begin
        late_flagged[txn.id] = 1'b1;
        note_late(host, txn, $sformatf("still unanswered at cycle %0d", cycle));
      end
    end
  endfunction

  // Watch the answers of the hosts named, every cycle
  task start_answer_watch(input int hosts[$]);
    ahead_at.delete();
    late_flagged.delete();
    answer_from = 0;
    answer_horizon = 0;
    for (int host = 0; host < MAX_HOSTS; host++) answer_watched[host] = 1'b0;
    foreach (hosts[i]) begin
      int host;
      host = hosts[i];
      answer_watched[host] = 1'b1;
      host_ctl[host].finished.delete();
      host_ctl[host].keep_finished = 1'b1;
      sent_seen[host] = host_ctl[host].requests_sent;
      bound_checked[host] = 0;
      bound_late[host] = 0;
      bound_worst[host] = 0;
      bound_worst_limit[host] = 0;
    end
    answer_watching = 1'b1;
    fork
      while (answer_watching) begin
        @(negedge vif.clk);
        for (int host = 0; host < num_hosts; host++) begin
          if (!answer_watched[host]) continue;
          note_transfers(host);
          check_answers(host);
          if (cycle % 64 == 0) check_pending(host);
        end
      end
    join_none
  endtask

  // Let the watched hosts drain. A host whose requests are all past their bound is made
  // unregulated, so that the parts after it can still run.
  task finish_answer_watch();
    longint started;
    bit busy;
    bit stuck;
    started = cycle;
    do begin
      repeat (16) @(posedge vif.clk);
      busy = 1'b0;
      stuck = 1'b0;
      for (int host = 0; host < num_hosts; host++) begin
        if (!answer_watched[host] || host_ctl[host].idle()) continue;
        busy = 1'b1;
        if (host_ctl[host].req_queue.size() == 0 && host_ctl[host].rwd_queue.size() == 0
            && all_late(host))
          stuck = 1'b1;
      end
    end while (busy && !stuck && cycle - started < 30_000);
    @(negedge vif.clk);
    for (int host = 0; host < num_hosts; host++) begin
      if (!answer_watched[host]) continue;
      check_pending(host);
      check_answers(host);
    end
    if (busy) begin
      for (int host = 0; host < num_hosts; host++) begin
        if (!answer_watched[host] || host_ctl[host].idle()) continue;
        model.error($sformatf("%0s: host %0d still has %0d requests unanswered at cycle %0d; making it unregulated",
                              part_name, host, host_ctl[host].outstanding.size(), cycle));
        write_bucket(host, 0, 16);
      end
      wait_idle(15_000);
      @(negedge vif.clk);
      for (int host = 0; host < num_hosts; host++) if (answer_watched[host]) check_answers(host);
    end
    answer_watching = 1'b0;
    for (int host = 0; host < num_hosts; host++) begin
      if (!answer_watched[host]) continue;
      host_ctl[host].keep_finished = 1'b0;
      $display("%0s, host %0d: %0d answers checked, longest wait %0d cycles against a bound of %0d, %0d past their bound",
               part_name, host, bound_checked[host], bound_worst[host], bound_worst_limit[host],
               bound_late[host]);
      notes.push_back($sformatf("%0s, host %0d: %0d answers, longest wait %0d cycles (bound %0d), %0d late",
                                part_name, host, bound_checked[host], bound_worst[host],
                                bound_worst_limit[host], bound_late[host]));
    end
  endtask

  // Check that QOS_RATE and QOS_BURST read what was written
  task read_bucket(input int host, input int rate, input int burst);
    bit [APB_ADDR_W-1:0] base;
    bit [31:0] word;
    base = REG_QOS_BASE + APB_ADDR_W'(host) * QOS_HOST_STRIDE;
    reg_read(base + QOS_RATE, word);
    model.bump("directed checks");
    if (word != 32'(rate))
      model.error($sformatf("QOS_RATE of host %0d reads 0x%0h after a write of 0x%0h", host, word, rate));
    reg_read(base + QOS_BURST, word);
    if (word != 32'(burst))
      model.error($sformatf("QOS_BURST of host %0d reads 0x%0h after a write of 0x%0h", host, word,
                            burst));
  endtask

  // Rate and burst written in this order, and read back
  task write_bucket(input int host, input int rate, input int burst);
    bit [APB_ADDR_W-1:0] base;
    base = REG_QOS_BASE + APB_ADDR_W'(host) * QOS_HOST_STRIDE;
    reg_write(base + QOS_RATE, 32'(rate));
    reg_write(base + QOS_BURST, 32'(burst));
    read_bucket(host, rate, burst);
  endtask

  // Write one QoS register of a host and read it back
  task write_field(input int host, input bit [APB_ADDR_W-1:0] field, input int value,
                   input string name);
    bit [APB_ADDR_W-1:0] addr;
    bit [31:0] word;
    addr = REG_QOS_BASE + APB_ADDR_W'(host) * QOS_HOST_STRIDE + field;
    reg_write(addr, 32'(value));
    reg_read(addr, word);
    model.bump("directed checks");
    if (word != 32'(value))
      model.error($sformatf("%0s of host %0d reads 0x%0h after a write of 0x%0h", name, host, word,
                            value));
    $display("cycle %0d: %0s of host %0d written with 0x%0h", cycle, name, host, value);
  endtask

  // Empty the bucket through set_bucket, then read both registers back
  task empty_bucket(input int host, input int rate, input int burst);
    set_bucket(host, rate, burst);
    read_bucket(host, rate, burst);
  endtask

  // Name each part and count its errors
  function void start_part(string name);
    part_name = name;
    part_first_error = model.errors;
    $display("cycle %0d: part %0s", cycle, name);
  endfunction

  function void end_part();
    $display("cycle %0d: part %0s done with %0d errors", cycle, part_name,
             model.errors - part_first_error);
    notes.push_back($sformatf("part %0s: %0d errors", part_name, model.errors - part_first_error));
  endfunction

  // The floor of check_rate asks for half of the rate while traffic is on. A rate above the
  // half line a cycle that a reading host is answered at is held to half of that reach here
  // instead, and the floor of check_rate is left out.
  function void check_rate_at_reach(int host, int rate, int burst, string what);
    longint counted;
    int total;
    real floor;
    if (rate <= READ_REACH) begin
      check_rate(host, rate, burst, 1'b0, what);
      return;
    end
    counted = on_cycles[host];
    on_cycles[host] = 0;
    check_rate(host, rate, burst, 1'b0, what);
    total = credit_trace[host][credit_trace[host].size() - 1] - credit_trace[host][0];
    floor = 0.5 * real'(READ_REACH) / 256.0 * real'(counted);
    $display("%0s host %0d: rate %0d/256 lies above the %0d/256 that a reading host is answered at, %0d grants in %0d cycles with traffic on, floor %0.0f",
             what, host, rate, READ_REACH, total, counted, floor);
    model.bump("directed checks");
    if (real'(total) < floor)
      model.error($sformatf("%0s host %0d: %0d grants with traffic on for %0d cycles, under half of the %0d/256 a reading host is answered at",
                            what, host, total, counted, READ_REACH));
  endfunction

  // Switch a host's traffic on and off with spans of its own
  task pulse_traffic(input int host, input int on_low, input int on_high, input int off_low,
                     input int off_high);
    longint started;
    on_cycles[host] = 0;
    fork
      while (toggling) begin
        host_ctl[host].gen = gens[host];
        started = cycle;
        repeat (int'(rng.range(on_low, on_high))) begin
          @(posedge vif.clk);
          if (!toggling) break;
        end
        on_cycles[host] += cycle - started;
        host_ctl[host].gen = null;
        if (!toggling) break;
        repeat (int'(rng.range(off_low, off_high))) begin
          @(posedge vif.clk);
          if (!toggling) break;
        end
      end
    join_none
  endtask

  // Regulated hosts at one rate with one burst each, reading with their traffic switched on
  // and off so that their buckets fill between bursts
  task sweep_phase(input int rate, input int bursts[$], input longint cycles);
    int hosts[$];
    string what;
    foreach (bursts[index]) begin
      hosts.push_back(index);
      empty_bucket(index, rate, bursts[index]);
      gens[index].read_percent = 100;
      gens[index].limit = -1;
      token_cycles[index] = cycles_per_token(rate);
      round_cycles[index] = round_of_hosts(index);

      // A slow host keeps few requests, so that they drain in its off spans and the bucket
      // can fill
      host_ctl[index].max_outstanding = (rate < 16) ? 4 : NUM_TAGS;
    end
    start_answer_watch(hosts);
    start_sampling();
    toggling = 1'b1;
    foreach (hosts[index]) begin
      if (rate < 16) pulse_traffic(index, 1500, 3500, 1800, 3500);
      else pulse_traffic(index, 300, 2500, 100, 1500);
    end
    repeat (cycles) @(posedge vif.clk);
    toggling = 1'b0;
    stop_sampling();
    foreach (hosts[index]) begin
      what = $sformatf("rate 0x%0h, QOS_BURST 0x%0h", rate, bursts[index]);
      check_rate_at_reach(index, rate, burst_taken(bursts[index]), what);
    end
    finish_answer_watch();
    foreach (hosts[index]) begin
      write_bucket(index, 0, 16);
      host_ctl[index].max_outstanding = NUM_TAGS;
    end
  endtask

  // QOS_RATE of 1 and 0xFFFF, each with QOS_BURST 0, 1, 2 and 0xFFFF
  task part_sweep();
    int rates[2] = '{1, 'hFFFF};
    int bursts[4] = '{0, 1, 2, 'hFFFF};
    int group;
    group = (num_hosts >= 4) ? 4 : num_hosts;
    foreach (rates[r]) begin
      for (int first = 0; first < 4; first += group) begin
        int chosen[$];
        for (int index = 0; index < group; index++) chosen.push_back(bursts[first + index]);
        start_part($sformatf("rate 0x%0h, bursts 0x%0h to 0x%0h", rates[r], bursts[first],
                             bursts[first + group - 1]));
        sweep_phase(rates[r], chosen, (rates[r] < 16) ? 24_000 : 6_000);
        end_part();
      end
    end
  endtask

  // QOS_BURST lowered to 0 while host 0's bucket is full and its requests wait, held back by
  // pools that the other hosts fill with reads that memory keeps
  task part_lower();
    int rate;
    int burst;
    int hosts[$];
    int bursts_before;
    longint started;
    longint measure;
    rate = 16;
    burst = 64;
    measure = 3000;
    start_part("QOS_BURST lowered to 0 with a full bucket");
    empty_bucket(0, rate, burst);
    token_cycles[0] = cycles_per_token(rate);
    round_cycles[0] = round_of_hosts(0);

    // Fill both pools, with every host's lines alternating between the pipelines so that
    // neither pipeline's requests take all of a port's credits while the other has room
    alternate_pipes();
    mem_ctl.hold('1);
    for (int host = 1; host < num_hosts; host++) begin
      gens[host].read_percent = 100;
      saturate(host);
    end
    wait_in_flight_steady("filling the pools");
    $display("cycle %0d: %0d reads held in memory, %0d requests outstanding", cycle,
             model.load.in_flight, model.load.outstanding);

    // Host 0's requests wait while its bucket fills
    hosts.push_back(0);
    start_answer_watch(hosts);
    answer_from = 64'h7fff_ffff_ffff_ffff;
    bursts_before = int'(model.load.host_bursts[0]);
    gens[0].read_percent = 100;
    saturate(0);
    started = cycle;
    while (host_ctl[0].outstanding.size() < REQ_CREDITS) begin
      @(posedge vif.clk);
      if (cycle - started > 2000) begin
        model.error($sformatf("%0s: host 0 transferred only %0d requests in 2000 cycles",
                              part_name, host_ctl[0].outstanding.size()));
        break;
      end
    end
    repeat (burst * cycles_per_token(rate) + 64) @(posedge vif.clk);
    $display("cycle %0d: host 0 has %0d requests outstanding and sent %0d bursts to memory since it began, bucket full at %0d tokens",
             cycle, host_ctl[0].outstanding.size(),
             int'(model.load.host_bursts[0]) - bursts_before, burst);
    model.bump("directed checks");
    if (int'(model.load.host_bursts[0]) - bursts_before > 0)
      model.error($sformatf("%0s: host 0 reached memory %0d times while the pools were to be full, so its requests were not held back",
                            part_name, int'(model.load.host_bursts[0]) - bursts_before));

    // Lower the burst, then let memory answer with only host 0 sending
    write_field(0, QOS_BURST, 0, "QOS_BURST");
    repeat (16) @(posedge vif.clk);
    for (int host = 1; host < num_hosts; host++) host_ctl[host].gen = null;
    start_sampling();
    answer_from = cycle;
    mem_ctl.release_at('1, cycle);
    repeat (measure) @(posedge vif.clk);
    stop_sampling();
    on_cycles[0] = measure;
    check_rate(0, rate, burst_taken(0), 1'b0, "QOS_BURST lowered from 64 to 0");
    host_ctl[0].gen = null;
    finish_answer_watch();
    wait_idle(50_000);
    write_bucket(0, 0, 16);
    for (int host = 0; host < num_hosts; host++) gens[host].alternate_pipes = 1'b0;
    end_part();
  endtask

  // QOS_RATE written 0 and back while host 0's requests wait for tokens
  task pause_case(input int rate, input int burst, input int pause);
    int hosts[$];
    int credits_start;
    int credits_before;
    int bursts_before;
    int granted;
    longint started;
    real allowed;
    longint measure;
    measure = 4000;
    start_part($sformatf("QOS_RATE %0d written 0 for %0d cycles, QOS_BURST 0x%0h", rate, pause,
                         burst));
    empty_bucket(0, rate, burst);
    token_cycles[0] = cycles_per_token(rate);
    round_cycles[0] = round_of_hosts(0);
    hosts.push_back(0);
    start_answer_watch(hosts);
    credits_start = host_ctl[0].requests_sent + host_ctl[0].req_credits + host_ctl[0].rwd_credits;
    bursts_before = int'(model.load.host_bursts[0]);
    gens[0].read_percent = 100;
    saturate(0);
    repeat (1500) @(posedge vif.clk);
    $display("cycle %0d: host 0 has %0d requests outstanding", cycle, host_ctl[0].outstanding.size());
    model.bump("directed checks");
    if (host_ctl[0].outstanding.size() < REQ_CREDITS)
      model.error($sformatf("%0s: host 0 has only %0d requests outstanding, so none wait for tokens",
                            part_name, host_ctl[0].outstanding.size()));

    // Unregulated for a while, so the waiting requests must go faster than the rate allows
    credits_before = host_ctl[0].requests_sent + host_ctl[0].req_credits + host_ctl[0].rwd_credits;
    write_field(0, QOS_RATE, 0, "QOS_RATE");
    if (pause > 0) begin
      repeat (pause) @(posedge vif.clk);
      granted = host_ctl[0].requests_sent + host_ctl[0].req_credits + host_ctl[0].rwd_credits
                - credits_before;
      allowed = real'(rate) / 256.0 * real'(pause + credit_delay) + real'(burst_taken(burst)) + 1.0;
      $display("cycle %0d: %0d grants in %0d cycles unregulated, the rate of %0d/256 would allow %0.2f",
               cycle, granted, pause, rate, allowed);
      model.bump("directed checks");
      if (real'(granted) <= allowed)
        model.error($sformatf("%0s: %0d grants in %0d cycles with QOS_RATE 0, no more than the rate of %0d/256 allows (%0.2f), so the host stayed regulated",
                              part_name, granted, pause, rate, allowed));
    end
    write_field(0, QOS_RATE, rate, "QOS_RATE");

    // Regulated again. Sample once the reads granted so far have reached memory, because
    // those of the unregulated span can reach it late, behind earlier reads of their lines.
    granted = host_ctl[0].requests_sent + host_ctl[0].req_credits + host_ctl[0].rwd_credits
              - credits_start;
    started = cycle;
    while (int'(model.load.host_bursts[0]) - bursts_before < granted && cycle - started < 3000)
      @(posedge vif.clk);
    $display("cycle %0d: %0d reads granted before the rate came back reached memory %0d cycles after it",
             cycle, granted, cycle - started);
    start_sampling();
    repeat (measure) @(posedge vif.clk);
    stop_sampling();
    on_cycles[0] = measure;
    check_rate(0, rate, burst_taken(burst), 1'b0, part_name);
    host_ctl[0].gen = null;
    finish_answer_watch();
    write_bucket(0, 0, 16);
    end_part();
  endtask

  // Rate written 0 at once and for a while, at bursts of 4 and 0
  task part_pause();
    pause_case(8, 4, 0);
    pause_case(8, 4, 600);
    pause_case(8, 0, 600);
  endtask

  // QOS_WEIGHT 0 on a regulated host among unregulated hosts that saturate both pipelines
  // and fill both pools. With a minimum above what it holds, the host is eligible whenever it
  // has a request waiting, so its answers keep the bound from its rate. Without one it waits for
  // entries that the others free, and the documents give no shorter bound than that it is not
  // shut out, so its answers are held to the watchdog's horizon.
  task weight_case(input int rate, input int burst, input int minimum, input longint measure);
    int hosts[$];
    start_part($sformatf("QOS_WEIGHT 0, QOS_RATE %0d, QOS_BURST %0d, QOS_MIN %0d entries and slots, beside saturating hosts",
                         rate, burst, minimum));
    for (int host = 1; host < num_hosts; host++) begin
      set_qos(host, bucket_weights[host], 0, 16, 0, 0);
      gens[host].read_percent = 67;
      saturate(host);
    end
    write_field(0, QOS_WEIGHT, 0, "QOS_WEIGHT");
    write_field(0, QOS_MIN, (minimum << 8) | minimum, "QOS_MIN");
    empty_bucket(0, rate, burst);
    token_cycles[0] = cycles_per_token(rate);
    round_cycles[0] = round_of_hosts(0);
    gens[0].read_percent = 100;
    gens[0].limit = -1;
    repeat (2000) @(posedge vif.clk);
    hosts.push_back(0);
    start_answer_watch(hosts);
    if (minimum == 0) answer_horizon = watchdog_cycles;
    model.load.clear_peaks();
    start_sampling();
    toggling = 1'b1;
    toggle_traffic(0);
    repeat (measure) @(posedge vif.clk);
    toggling = 1'b0;
    stop_sampling();
    host_ctl[0].gen = null;
    for (int pipe = 0; pipe < MAX_PIPES; pipe++)
      $display("%0s: host 0 held up to %0d bursts in memory in pipeline %0d", part_name,
               model.load.host_peak[0][pipe], pipe);

    // The device is busy, so a grant can reach memory later than on an idle device. Allow the
    // path of the answer bound instead of the 14-cycle idle added latency.
    path_delay = path_cycles;
    check_rate(0, rate, burst_taken(burst), 1'b0, part_name);
    path_delay = 14;
    for (int host = 1; host < num_hosts; host++) host_ctl[host].gen = null;
    finish_answer_watch();
    wait_idle(100_000);
    write_bucket(0, 0, 16);
    write_field(0, QOS_MIN, 0, "QOS_MIN");
    end_part();
  endtask

  // Run weight 0 with and without a minimum
  task part_weight();
    if (num_hosts >= 8) bucket_weights = '{0, 1, 2, 3, 4, 1, 3, 2};
    else bucket_weights = '{0, 3, 1, 1, 1, 1, 1, 1};
    weight_case(16, 4, 16, 16_000);
    weight_case(8, 0, 16, 16_000);
    weight_case(8, 0, 0, 16_000);
    for (int host = 0; host < num_hosts; host++) bucket_weights[host] = 1;
    for (int host = 0; host < num_hosts; host++) set_qos(host, 1, 0, 16, 0, 0);
  endtask

  // A lone request in one pipeline, sent while its host keeps the other pipeline's queue
  // stocked, at QOS_BURST 0 so that the two pipelines contend for every token
  bit stock_other;

  task lone_case(input int rate, input int pipe);
    slv_model_txn lone;
    longint started;
    int hosts[$];
    start_part($sformatf("QOS_RATE %0d, QOS_BURST 0, one request in pipeline %0d beside a stocked pipeline %0d",
                         rate, pipe, 1 - pipe));
    empty_bucket(0, rate, 0);
    token_cycles[0] = cycles_per_token(rate);
    round_cycles[0] = round_of_hosts(0);
    hosts.push_back(0);
    start_answer_watch(hosts);
    stock_other = 1'b1;
    fork
      while (stock_other) begin
        while (host_ctl[0].req_queue.size() < REQ_CREDITS)
          void'(host_ctl[0].send(1'b0, REQ_RDNC, HPA_LINE_W'(line_in_pipe(1 - pipe))));
        @(posedge vif.clk);
      end
    join_none
    repeat (4 * token_cycles[0] + 100) @(posedge vif.clk);
    // Send the lone request ahead of the stocked ones still queued at the host
    lone = host_ctl[0].send(1'b0, REQ_RDNC, HPA_LINE_W'(line_in_pipe(pipe)));
    host_ctl[0].req_queue.push_front(host_ctl[0].req_queue.pop_back());
    started = cycle;
    while (!lone.done && cycle - started < 20 * token_cycles[0] + 2000) @(posedge vif.clk);
    $display("cycle %0d: the request of pipeline %0d, transferred at cycle %0d, %0s", cycle, pipe,
             lone.issue_cycle, lone.done ? $sformatf("answered at cycle %0d", lone.resp_cycle)
             : "still unanswered");
    stock_other = 1'b0;
    @(posedge vif.clk);
    host_ctl[0].req_queue.delete();
    finish_answer_watch();
    write_bucket(0, 0, 16);
    end_part();
  endtask

  // Try both pipelines at a middle and the lowest rate
  task part_pipes();
    lone_case(16, 1);
    lone_case(16, 0);
    lone_case(1, 1);
    lone_case(1, 0);
  endtask

  // Edges of the per-host QoS registers: every answer against the reference model, the grants
  // of each regulated host against rate x T + burst + 1, and each answer of a regulated host
  // within a bound from its rate
  task test_qos_bucket_edges();
    string parts;
    bit [31:0] word;
    required = '{"read data checked", "write completions checked", "rate intervals checked",
                 "memory rate intervals checked", "answer bounds checked", "directed checks"};
    min_transactions = 2_000;
    if (!$value$plusargs("parts=%s", parts)) parts = "sweep,lower,pause,weight,pipes";
    setup_private(1, 1'b0, (num_mports >= 4) ? WAYS_4 : WAYS_2, 0, 1'b0, 512);
    reg_read(REG_PARAM_POOLS, word);
    tracker_entries = int'(word[15:0]);
    mem_ctl.quiet();
    path_cycles = 14 + mem_ctl.latency + 2 * tracker_entries;
    for (int host = 0; host < num_hosts; host++) begin
      host_ctl[host].quiet();
      bucket_weights[host] = 1;
    end
    $display("parts %0s, memory latency %0d cycles, %0d tracker entries, answer path bound %0d cycles",
             parts, mem_ctl.latency, tracker_entries, path_cycles);

    // Mixed traffic first, so that a host set to reads only has written enough to stay at reads
    for (int host = 0; host < num_hosts; host++) saturate(host);
    repeat (1500) @(posedge vif.clk);
    for (int host = 0; host < num_hosts; host++) host_ctl[host].gen = null;
    wait_idle(50_000);

    if (has_part(parts, "sweep")) part_sweep();
    if (has_part(parts, "lower")) part_lower();
    if (has_part(parts, "pause")) part_pause();
    if (has_part(parts, "weight")) part_weight();
    if (has_part(parts, "pipes")) part_pipes();
    wait_idle(100_000);
    check_logs();
  endtask

  // Whether a comma-separated list names a part
  function bit has_part(string parts, string name);
    int start;
    start = 0;
    for (int index = 0; index <= parts.len(); index++) begin
      if (index == parts.len() || parts[index] == ",") begin
        if (parts.substr(start, index - 1) == name) return 1'b1;
        start = index + 1;
      end
    end
    return 1'b0;
  endfunction

endclass
