// Top-level tests of random port resets

class slv_tb_reset_tests extends slv_tb_lane_tests;
  typedef enum int {
    AT_RANDOM,
    AFTER_REQUEST,
    AFTER_FILL,
    ON_IDLE_PORT
  } trigger_e;

  typedef enum int {
    FROM_LINK,
    FROM_REGISTER,
    FROM_BOTH
  } source_e;

  typedef struct {
    int host;
    longint start;
    longint finish;
  } reset_t;

  typedef struct {
    int host;
    longint line;
    longint cycle;
  } snoop_t;

  int reset_hosts;
  bit traffic_done;
  int share[MAX_HOSTS];
  bit resetting[MAX_HOSTS];
  bit paused[MAX_HOSTS];
  int saved_limit[MAX_HOSTS];
  int saved_private[MAX_HOSTS];
  bit [MAX_HOSTS-1:0] register_resets;
  bit register_busy;
  int scanned[MAX_HOSTS];

  // Record of the run
  reset_t resets[$];
  int open_reset[MAX_HOSTS];
  snoop_t snoop_log[$];
  int snoops_logged[MAX_HOSTS];
  int snoop_counts[MAX_HOSTS][longint];

  // One host's coherent lines, by device line: the first cycle of any coherent message and the
  // cycles of its RdS and RdE
  longint first_asked[longint];
  longint named_cycles[longint][$];

  function new(virtual slv_tb_ctrl_if vif, int num_hosts, int num_mports, int block_shift);
    super.new(vif, num_hosts, num_mports, block_shift);
    traffic_done = 1'b0;
    register_resets = '0;
    register_busy = 1'b0;
    foreach (resetting[host]) begin
      resetting[host] = 1'b0;
      paused[host] = 1'b0;
      open_reset[host] = -1;
      snoops_logged[host] = 0;
      scanned[host] = 0;
    end
  endfunction

  task run_test(string name);
    case (name)
      "coherent_port_reset_random": test_coherent_port_reset_random();
      default: super.run_test(name);
    endcase
  endtask

  function string trigger_name(trigger_e trigger, int delay);
    case (trigger)
      AFTER_REQUEST: return $sformatf("%0d cycles after an RdS or RdE", delay + 1);
      AFTER_FILL: return $sformatf("%0d cycles after a fill", delay + 1);
      ON_IDLE_PORT: return "on an idle port";
      default: return "at random";
    endcase
  endfunction

  function string source_name(source_e source);
    case (source)
      FROM_REGISTER: return "PORT_RESET";
      FROM_BOTH: return "the link and PORT_RESET";
      default: return "the link";
    endcase
  endfunction

  // Device line of a host's shared-coherent line, and the other way round
  function longint device_of(int host, longint line);
    return caches[host].device_line(line);
  endfunction

  function longint host_line_of(int host, longint dpa_line);
    longint mask;
    mask = (longint'(1) << lines_shift) - 1;
    return shared_line(host, int'(dpa_line >> lines_shift) - shared_base, dpa_line & mask);
  endfunction

  // Stop a host's new coherent and private requests, keeping its forced WrBacks
  function void pause(int host);
    if (paused[host]) return;
    paused[host] = 1'b1;
    saved_limit[host] = caches[host].limit;
    saved_private[host] = caches[host].private_percent;
    caches[host].limit = caches[host].issued;
    caches[host].private_percent = 0;
  endfunction

  function void resume(int host);
    if (!paused[host]) return;
    paused[host] = 1'b0;
    if (traffic_done) return;
    caches[host].limit = saved_limit[host];
    caches[host].private_percent = saved_private[host];
  endfunction

  // Note BIInvs as they reach the hosts, and the edges of each port's reset active. The falling
  // edge is used because cycle then already holds the number that the host model gives the next
  // rising edge, where it sees the change, so starts and ends compare with its own cycles.
  task watch_ports();
    bit active_before[MAX_HOSTS];
    foreach (active_before[host]) active_before[host] = 1'b0;
    forever begin
      @(negedge vif.clk);
      for (int host = 0; host < reset_hosts; host++) begin
        bit active;
        active = vif.port_reset_active[host];
        if (active && !active_before[host]) begin
          resets.push_back('{host: host, start: cycle, finish: -1});
          open_reset[host] = resets.size() - 1;
        end else if (!active && active_before[host] && open_reset[host] >= 0) begin
          resets[open_reset[host]].finish = cycle;
          open_reset[host] = -1;
        end
        active_before[host] = active;
        if (caches[host].snoops_seen != snoops_logged[host]) log_snoops(host);
      end
    end
  endtask

  function void log_snoops(int host);
    snoops_logged[host] = caches[host].snoops_seen;
    foreach (caches[host].snoops[line]) begin
      int known;
      known = snoop_counts[host].exists(line) ? snoop_counts[host][line] : 0;
      if (caches[host].snoops[line] == known) continue;
      snoop_counts[host][line] = caches[host].snoops[line];
      snoop_log.push_back('{host: host, line: device_of(host, line),
                            cycle: caches[host].last_snoop_cycle[line]});
    end
  endfunction

  // Write the reset request bits of PORT_RESET, one writer at a time
  task write_register_resets();
    while (register_busy) @(posedge vif.clk);
    register_busy = 1'b1;
    reg_write(REG_PORT_RESET, 32'(register_resets));
    register_busy = 1'b0;
  endtask

  // Wait for an RdS or RdE of the host to transfer; false if none came
  task wait_request(input int host, output bit seen);
    longint armed;
    armed = cycle;
    seen = 1'b0;
    while (!seen && !traffic_done && cycle - armed < 4_000) begin
      @(negedge vif.clk);
      foreach (host_ctl[host].outstanding[tag]) begin
        slv_model_txn txn;
        txn = host_ctl[host].outstanding[tag];
        if (txn.coherent && !txn.rwd && txn.opcode != REQ_RDNC && txn.issue_cycle >= armed)
          seen = 1'b1;
      end
    end
  endtask

  task wait_fill(input int host, output bit seen);
    longint armed;
    int fills;
    armed = cycle;
    fills = caches[host].fills;
    seen = 1'b0;
    while (!seen && !traffic_done && cycle - armed < 4_000) begin
      @(negedge vif.clk);
      seen = caches[host].fills != fills;
    end
  endtask

  task wait_idle_port(input int host);
    longint started;
    pause(host);
    started = cycle;
    while ((!host_ctl[host].idle() || caches[host].busy()) && cycle - started < 5_000)
      @(negedge vif.clk);
    if (!host_ctl[host].idle() || caches[host].busy())
      $display("cycle %0d: host %0d still busy after 5000 cycles, reset anyway", cycle, host);
    else model.bump("resets of an idle port");
    repeat (int'(rng.range(0, 30))) @(negedge vif.clk);
  endtask

  // After the reset: credits home, then reads that reuse tags the reset abandoned
  task check_port_back(input int host, input longint start);
    longint started;
    int tags[$];
    started = cycle;
    while ((host_ctl[host].req_credits != REQ_CREDITS || host_ctl[host].rwd_credits != RWD_CREDITS
            || host_ctl[host].birsp_credits != BIRSP_CREDITS) && cycle - started < 200)
      @(negedge vif.clk);
    model.bump("credit returns checked");
    if (host_ctl[host].req_credits != REQ_CREDITS || host_ctl[host].rwd_credits != RWD_CREDITS
        || host_ctl[host].birsp_credits != BIRSP_CREDITS)
      model.error($sformatf("host %0d holds %0d REQ, %0d RWD and %0d BIRSP credits 200 cycles after its port reset",
                            host, host_ctl[host].req_credits, host_ctl[host].rwd_credits,
                            host_ctl[host].birsp_credits));

    for (int index = scanned[host]; index < host_ctl[host].finished.size(); index++) begin
      slv_model_txn txn;
      txn = host_ctl[host].finished[index];
      if (txn.abandoned && txn.issue_cycle < start && tags.size() < 3) tags.push_back(int'(txn.tag));
    end
    scanned[host] = host_ctl[host].finished.size();
    while (tags.size() < 2) tags.push_back(int'(rng.below(NUM_TAGS)));
    foreach (tags[i]) begin
      slv_model_txn txn;
      longint line;
      line = gens[host].good_lines[rng.below(gens[host].good_lines.size())];
      txn = host_ctl[host].send(1'b0, REQ_RDNC, HPA_LINE_W'(line));
      txn.want_tag = tags[i];
      wait_txn(txn, 20_000);
      model.bump("tags reused after a reset");
      if (!txn.done || !txn.resp_drs)
        model.error($sformatf("host %0d: RdNC with tag %0d, reused after the port reset, answered with %0s",
                              host, tags[i], txn.done ? status_name(txn.resp_status) : "nothing"));
    end
  endtask

  // One port reset, or two at once, from a random moment or right after a request or fill
  task reset_ports(input int first, input int second, input trigger_e trigger,
                   input source_e first_source, input source_e second_source, input int delay,
                   input int length);
    int hosts[$];
    source_e sources[$];
    bit [MAX_HOSTS-1:0] register_bits;
    bit both;
    bit seen;
    longint requested;
    longint held;
    longint starts[$];
    string text;
    hosts.push_back(first);
    sources.push_back(first_source);
    if (second >= 0) begin
      hosts.push_back(second);
      sources.push_back(second_source);
      model.bump("resets of two hosts at once");
    end
    register_bits = '0;
    both = 1'b0;
    foreach (hosts[i]) if (sources[i] != FROM_LINK) register_bits[hosts[i]] = 1'b1;

    // Wait for the moment
    seen = 1'b1;
    case (trigger)
      AFTER_REQUEST: wait_request(first, seen);
      AFTER_FILL: wait_fill(first, seen);
      ON_IDLE_PORT: foreach (hosts[i]) wait_idle_port(hosts[i]);
      default: @(negedge vif.clk);
    endcase
    if (seen && trigger == AFTER_REQUEST) model.bump("resets after a request");
    if (seen && trigger == AFTER_FILL) model.bump("resets after a fill");
    repeat (delay) @(negedge vif.clk);

    // Raise the link requests in this cycle, then PORT_RESET's by one write. The host model is
    // told of a link request too, because a request of one cycle has fallen again by the edge
    // where the model first sees reset active, with ready already low.
    requested = cycle;
    foreach (hosts[i]) begin
      if (sources[i] == FROM_REGISTER) continue;
      vif.port_reset_req[hosts[i]] <= 1'b1;
      host_ctl[hosts[i]].reset_requested = 1'b1;
    end
    @(negedge vif.clk);
    foreach (hosts[i]) begin
      if (sources[i] == FROM_REGISTER) continue;
      model.bump("reset entries checked");
      if (!vif.port_reset_active[hosts[i]])
        model.error($sformatf("host %0d: port reset active did not rise in the cycle after the link request",
                              hosts[i]));
    end
    if (register_bits != 0) begin
      register_resets |= register_bits;
      write_register_resets();
      foreach (hosts[i]) if (sources[i] == FROM_REGISTER) host_ctl[hosts[i]].reset_requested = 1'b1;
      model.bump("resets from the register");
      repeat (2) @(negedge vif.clk);
      foreach (hosts[i]) begin
        if (sources[i] != FROM_REGISTER) continue;
        model.bump("reset entries checked");
        if (!vif.port_reset_active[hosts[i]])
          model.error($sformatf("host %0d: port reset active is low two cycles after the PORT_RESET write",
                                hosts[i]));
      end
    end
    foreach (hosts[i]) begin
      pause(hosts[i]);
      starts.push_back(open_reset[hosts[i]] >= 0 ? resets[open_reset[hosts[i]]].start : cycle);
    end

    // Hold the requests, then drop them, the link's first
    while (cycle - requested < longint'(length)) @(negedge vif.clk);
    held = cycle - requested;
    foreach (hosts[i]) if (sources[i] != FROM_REGISTER) vif.port_reset_req[hosts[i]] <= 1'b0;
    if (register_bits != 0) begin
      foreach (sources[i]) if (sources[i] == FROM_BOTH) both = 1'b1;
      if (both) repeat (int'(rng.range(0, 20))) @(negedge vif.clk);
      register_resets &= ~register_bits;
      write_register_resets();
    end

    // Wait for the ports to leave reset
    foreach (hosts[i]) begin
      longint started;
      started = cycle;
      while (vif.port_reset_active[hosts[i]] || host_ctl[hosts[i]].in_reset) begin
        @(negedge vif.clk);
        if (cycle - started > 100_000)
          fail_now($sformatf("host port %0d stayed in reset for 100000 cycles after its requests fell",
                             hosts[i]));
      end
    end
    text = "";
    foreach (hosts[i]) begin
      if (i > 0) text = {text, " and "};
      text = {text, $sformatf("host %0d from %0s", hosts[i], source_name(sources[i]))};
    end
    $display("cycle %0d: reset of %0s done, requested %0s and held for %0d cycles, active from cycle %0d",
             cycle, text, trigger_name(trigger, delay), held, starts[0]);

    foreach (hosts[i]) begin
      check_port_back(hosts[i], starts[i]);
      model.bump("port resets checked");
      resume(hosts[i]);
      resetting[hosts[i]] = 1'b0;
    end
  endtask

  // Start resets of random hosts at random times until the traffic ends
  task schedule_resets();
    while (!traffic_done) begin
      int free[$];
      int first;
      int second;
      int roll;
      trigger_e trigger;
      source_e sources[2];
      int delay;
      int length;
      repeat (int'(rng.range(50, 1200))) @(posedge vif.clk);
      if (traffic_done) break;
      for (int host = 0; host < reset_hosts; host++) if (!resetting[host]) free.push_back(host);
      if (free.size() == 0) continue;
      first = free[rng.below(free.size())];
      second = -1;
      if (free.size() > 1 && rng.percent(35)) begin
        do second = free[rng.below(free.size())]; while (second == first);
      end
      roll = int'(rng.below(100));
      trigger = (roll < 30) ? AT_RANDOM : (roll < 60) ? AFTER_REQUEST : (roll < 80) ? AFTER_FILL
                                                                        : ON_IDLE_PORT;
      foreach (sources[i]) begin
        roll = int'(rng.below(100));
        sources[i] = (roll < 55) ? FROM_LINK : (roll < 90) ? FROM_REGISTER : FROM_BOTH;
      end
      delay = (trigger == AFTER_REQUEST) ? int'(rng.range(0, 12))
            : (trigger == AFTER_FILL) ? int'(rng.range(0, 3)) : 0;
      length = (trigger == ON_IDLE_PORT && rng.percent(50)) ? 1 : int'(rng.range(1, 40));
      resetting[first] = 1'b1;
      if (second >= 0) resetting[second] = 1'b1;
      begin
        automatic int first_host = first;
        automatic int second_host = second;
        automatic trigger_e when = trigger;
        automatic source_e first_source = sources[0];
        automatic source_e second_source = sources[1];
        automatic int wait_cycles = delay;
        automatic int held = length;
        fork
          reset_ports(first_host, second_host, when, first_source, second_source, wait_cycles, held);
        join_none
      end
    end
  endtask

  function void host_history(int host);
    first_asked.delete();
    named_cycles.delete();
    foreach (host_ctl[host].finished[i]) begin
      slv_model_txn txn;
      longint dpa_line;
      txn = host_ctl[host].finished[i];
      if (!txn.coherent || !txn.issued) continue;
      dpa_line = device_of(host, longint'(txn.addr));
      if (!first_asked.exists(dpa_line) || txn.issue_cycle < first_asked[dpa_line])
        first_asked[dpa_line] = txn.issue_cycle;
      if (!txn.rwd && txn.opcode != REQ_RDNC) named_cycles[dpa_line].push_back(txn.issue_cycle);
    end
    foreach (named_cycles[line]) named_cycles[line].sort();
  endfunction

  function longint named_after(longint line, longint from);
    if (!named_cycles.exists(line)) return -1;
    foreach (named_cycles[line][i]) if (named_cycles[line][i] >= from) return named_cycles[line][i];
    return -1;
  endfunction

  // Every line a host asked for before a reset draws no BIInv from the reset's start until the
  // host asks for it again with RdS or RdE after the reset
  function void audit_reset_windows();
    for (int host = 0; host < reset_hosts; host++) begin
      host_history(host);
      foreach (resets[r]) begin
        longint window_end;
        if (resets[r].host != host) continue;
        if (resets[r].finish < 0) begin
          model.error($sformatf("host %0d: the port reset from cycle %0d never ended", host,
                                resets[r].start));
          continue;
        end
        foreach (first_asked[line]) begin
          if (first_asked[line] >= resets[r].start) continue;
          window_end = named_after(line, resets[r].finish);
          model.bump("lines audited after a reset");
          foreach (snoop_log[s]) begin
            if (snoop_log[s].host != host || snoop_log[s].line != line) continue;
            if (snoop_log[s].cycle < resets[r].start) continue;
            if (window_end >= 0 && snoop_log[s].cycle > window_end) continue;
            model.error($sformatf("host %0d: BIInv at cycle %0d for line 0x%0h, which it asked for before its port reset of cycles %0d to %0d and %0s",
                                  host, snoop_log[s].cycle, host_line_of(host, line), resets[r].start,
                                  resets[r].finish,
                                  (window_end < 0) ? "never asked for again"
                                  : $sformatf("next asked for with RdS or RdE at cycle %0d", window_end)));
          end
        end
      end
    end
  endfunction

  // One answer for every request accepted outside a reset, none for a request a reset cut off
  function void audit_responses();
    for (int host = 0; host < reset_hosts; host++) begin
      foreach (host_ctl[host].finished[i]) begin
        slv_model_txn txn;
        longint cut;
        txn = host_ctl[host].finished[i];
        model.bump("responses accounted");
        cut = -1;
        foreach (resets[r])
          if (resets[r].host == host && resets[r].start > txn.issue_cycle
              && (cut < 0 || resets[r].start < cut))
            cut = resets[r].start;
        if (!txn.issued || txn.done == txn.abandoned)
          model.error($sformatf("%0s issued at cycle %0d: issued %0d, answered %0d, abandoned %0d",
                                txn.describe(), txn.issue_cycle, txn.issued, txn.done,
                                txn.abandoned));
        else if (txn.done && cut >= 0 && txn.resp_cycle >= cut)
          model.error($sformatf("%0s issued at cycle %0d answered at cycle %0d, after the port reset of cycle %0d",
                                txn.describe(), txn.issue_cycle, txn.resp_cycle, cut));
        else if (txn.abandoned && cut < 0)
          model.error($sformatf("%0s issued at cycle %0d abandoned without a port reset after it",
                                txn.describe(), txn.issue_cycle));
      end
    end
  endfunction

  // Another host takes each line that a reset host asked for only before its last reset, and
  // the reset host must get no BIInv for it
  task take_stale_lines();
    int candidates[longint][$];
    int lost;
    lost = 0;
    for (int host = 0; host < reset_hosts; host++) begin
      reset_t last;
      last.start = -1;
      foreach (resets[r]) if (resets[r].host == host) last = resets[r];
      if (last.start < 0) continue;
      host_history(host);
      foreach (first_asked[line])
        if (first_asked[line] < last.start && named_after(line, last.finish) < 0)
          candidates[line].push_back(host);
    end
    $display("cycle %0d: taking %0d lines that reset hosts asked for only before their last reset",
             cycle, candidates.size());
    foreach (candidates[line]) begin
      int taker;
      int others[$];
      int prior[$];
      longint taker_line;
      slv_model_txn txn;
      for (int host = 0; host < reset_hosts; host++) begin
        bit listed;
        listed = 1'b0;
        foreach (candidates[line][i]) if (candidates[line][i] == host) listed = 1'b1;
        if (!listed) others.push_back(host);
      end
      if (others.size() > 0) begin
        taker = others[rng.below(others.size())];
      end else begin
        int pick;
        pick = int'(rng.below(candidates[line].size()));
        taker = candidates[line][pick];
        candidates[line].delete(pick);
        lost++;
      end
      foreach (candidates[line][i])
        prior.push_back(caches[candidates[line][i]].snoops_of(host_line_of(candidates[line][i], line)));

      // The taker gives up an owned copy first, then asks for the line with RdE
      taker_line = host_line_of(taker, line);
      if (caches[taker].state_of(taker_line) == COPY_MODIFIED
          || caches[taker].state_of(taker_line) == COPY_EXCLUSIVE) begin
        txn = caches[taker].write_back(taker_line);
        wait_txn(txn, 20_000);
      end
      txn = caches[taker].request(taker_line, int'(REQ_RDE));
      wait_txn(txn, 20_000);
      wait_quiet(20_000, "RdE of a line held before a reset");
      if (!txn.done || !txn.resp_drs)
        model.error($sformatf("host %0d: RdE of line 0x%0h after the resets was not answered with data",
                              taker, taker_line));
      foreach (candidates[line][i]) begin
        int host;
        host = candidates[line][i];
        model.bump("lines taken after the last reset");
        if (caches[host].snoops_of(host_line_of(host, line)) != prior[i])
          model.error($sformatf("host %0d received a BIInv for line 0x%0h, which it asked for only before its last port reset, when host %0d took it with RdE",
                                host, host_line_of(host, line), taker));
      end
    end
    if (lost > 0)
      notes.push_back($sformatf("%0d lines were asked for before the last reset of every host, so one host of each took the line unaudited",
                                lost));
  endtask

  // Coherent traffic among a few hosts while random port resets come and go
  task test_coherent_port_reset_random();
    int per_host;
    int value;
    longint offsets[$];
    int indexes[$];
    longint started;
    bit busy;
    required = '{"coherent fills checked", "read data checked", "BISNP checked",
                 "back-invalidates answered", "requests abandoned", "port resets checked",
                 "resets after a request", "resets after a fill", "resets of an idle port",
                 "resets from the register", "resets of two hosts at once", "reset entries checked",
                 "credit returns checked", "tags reused after a reset", "responses accounted",
                 "lines audited after a reset", "lines taken after the last reset"};
    reset_hosts = (num_hosts >= 4) ? 4 : num_hosts;
    per_host = (reset_hosts >= 4) ? 500 : 4000;
    if ($value$plusargs("requests=%d", value)) per_host = value;
    min_transactions = reset_hosts * per_host / 2;
    setup_coherent(2, 8'((1 << reset_hosts) - 1), 1'b1);
    shake_hosts();

    // Six hot lines in both blocks, and cooler ones
    for (int index = 0; index < 6; index++) begin
      indexes.push_back(index % 2);
      offsets.push_back(longint'(index) / 2);
    end
    while (offsets.size() < 24) begin
      int index;
      longint offset;
      bit used;
      index = int'(rng.below(2));
      offset = longint'(rng.range(4, (1 << lines_shift) - 1));
      used = 1'b0;
      foreach (offsets[i]) if (offsets[i] == offset && indexes[i] == index) used = 1'b1;
      if (used) continue;
      indexes.push_back(index);
      offsets.push_back(offset);
    end
    for (int host = 0; host < reset_hosts; host++) begin
      foreach (offsets[i]) begin
        caches[host].lines.push_back(shared_line(host, indexes[i], offsets[i]));
        if (i < 6) caches[host].lines.push_back(shared_line(host, indexes[i], offsets[i]));
      end
      caches[host].private_percent = 10;
      caches[host].max_reads = int'(rng.range(2, 10));
      caches[host].limit = caches[host].issued + per_host;
      share[host] = caches[host].limit;
      gens[host].limit = -1;
      host_ctl[host].keep_finished = 1'b1;
    end
    $display("cycle %0d: %0d hosts on %0d shared lines, %0d coherent requests each, port resets at random",
             cycle, reset_hosts, offsets.size(), per_host);

    // Traffic and resets together
    fork
      watch_ports();
      schedule_resets();
    join_none
    started = cycle;
    do begin
      repeat (64) @(posedge vif.clk);
      drain_events();
      drain_records();
      busy = 1'b0;
      for (int host = 0; host < reset_hosts; host++) if (caches[host].issued < share[host]) busy = 1'b1;
      if (cycle - started > 3_000_000)
        fail_now($sformatf("coherent traffic did not finish in 3000000 cycles%0s", cache_text()));
    end while (busy);

    // Stop the traffic and let every reset finish
    traffic_done = 1'b1;
    for (int host = 0; host < reset_hosts; host++) begin
      caches[host].limit = caches[host].issued;
      caches[host].private_percent = 0;
    end
    $display("cycle %0d: traffic done after %0d port resets, waiting for the last ones", cycle,
             resets.size());
    started = cycle;
    do begin
      repeat (16) @(posedge vif.clk);
      drain_events();
      busy = 1'b0;
      for (int host = 0; host < reset_hosts; host++) if (resetting[host]) busy = 1'b1;
      if (cycle - started > 200_000) fail_now("port resets still running 200000 cycles after the traffic");
    end while (busy);
    wait_quiet(50_000, "after the resets");
    audit_responses();

    // Take the lines left from before each host's last reset, then audit every reset
    take_stale_lines();
    wait_quiet(20_000, "after the stale lines");
    repeat (20) @(posedge vif.clk);
    audit_reset_windows();
    model.bump("directed checks");
    if (resets.size() < 10) model.error($sformatf("only %0d port resets in the run", resets.size()));
    for (int host = 0; host < reset_hosts; host++) check_credits(host);
    notes.push_back($sformatf("%0d port resets, %0d BIInvs to the reset hosts", resets.size(),
                              snoop_log.size()));
    record_cache_counts();
    check_logs();
  endtask
endclass
