// Top-level tests of event bursts at one pipeline

// Reads and writes of one pipeline's lines from every host
class slv_tb_storm_gen extends slv_tb_gen;
  slv_tb_rng rng;
  longint hot_lines[$];
  longint cool_lines[$];
  longint own_lines[$];
  int hot_percent;
  int own_percent;
  int read_percent;
  bit running;
  int reads_issued;
  int writes_issued;

  function new(longint seed, int host);
    rng = new(seed, 500 + host);
    hot_percent = 40;
    own_percent = 25;
    read_percent = 50;
    running = 1'b0;
    reads_issued = 0;
    writes_issued = 0;
  endfunction

  function void clear_lines();
    hot_lines.delete();
    cool_lines.delete();
    own_lines.delete();
  endfunction

  virtual function slv_model_txn next(int host, bit rwd);
    slv_model_txn txn;
    int unsigned roll;
    if (!running) return null;
    if (rwd ? rng.percent(read_percent) : !rng.percent(read_percent)) return null;
    txn = new();
    txn.host = host;
    txn.rwd = rwd;
    txn.opcode = rwd ? 3'(RWD_WRNC) : 3'(REQ_RDNC);
    roll = rng.below(100);
    if (roll < hot_percent) txn.addr = HPA_LINE_W'(hot_lines[rng.below(hot_lines.size())]);
    else if (roll < hot_percent + own_percent)
      txn.addr = HPA_LINE_W'(own_lines[rng.below(own_lines.size())]);
    else txn.addr = HPA_LINE_W'(cool_lines[rng.below(cool_lines.size())]);
    if (rwd) begin
      txn.data = rng.line();
      writes_issued++;
    end else begin
      reads_issued++;
    end
    return txn;
  endfunction
endclass

class slv_tb_lane_tests extends slv_tb_edge_tests;
  longint burst_offsets[2][MAX_MPORTS][$];
  int burst_next[2][MAX_MPORTS];
  longint spare_offsets[$];

  function new(virtual slv_tb_ctrl_if vif, int num_hosts, int num_mports, int block_shift);
    super.new(vif, num_hosts, num_mports, block_shift);
  endfunction

  task run_test(string name);
    case (name)
      "drs_take_burst": test_drs_take_burst();
      "completion_storm": test_completion_storm();
      default: super.run_test(name);
    endcase
  endtask

  function bit [MAX_MPORTS-1:0] every_port();
    return MAX_MPORTS'((1 << num_mports) - 1);
  endfunction

  function int mem_reads_waiting();
    int total;
    total = 0;
    for (int port = 0; port < num_mports; port++) total += mem_ctl.reads_waiting[port];
    return total;
  endfunction

  // Coherent reads of one pipeline by every host, handed to every host port in the same cycle
  task test_drs_take_burst();
    localparam int LINES_PER_HOST = 4;
    localparam int ROUNDS_PER_PIPE = 2;
    int rounds;
    int full_bursts;
    required = '{"coherent fills checked", "coherent RdNC data checked", "BISNP checked",
                 "back-invalidates answered", "write-backs accepted", "stores", "directed checks"};
    min_transactions = 200;
    setup_coherent(2, 8'((1 << num_hosts) - 1), 1'b0, (num_mports >= 4) ? 4 : 2, 0);
    for (int host = 0; host < num_hosts; host++) host_ctl[host].quiet();
    mem_ctl.quiet();
    mem_ctl.latency = 16;

    // Lines of block 0 by pipeline and port, and spare lines of block 1
    for (longint offset = 0; offset < (longint'(1) << lines_shift); offset++) begin
      int port;
      longint channel_addr;
      model.map.to_channel(shared_device_line(0, offset), port, channel_addr);
      burst_offsets[pipe_of(offset)][port].push_back(offset);
    end
    for (int index = 0; index < 2 * NUM_TAGS; index++) spare_offsets.push_back(longint'(index));

    rounds = 0;
    full_bursts = 0;
    for (int pipe = 0; pipe < 2; pipe++) begin
      for (int round = 0; round < ROUNDS_PER_PIPE; round++) begin
        bit full;
        burst_round(pipe, LINES_PER_HOST, full);
        if (full) full_bursts++;
        rounds++;
      end
    end
    $display("%0d of %0d rounds had every host port accept a DRS line of the burst in one cycle",
             full_bursts, rounds);
    notes.push_back($sformatf("%0d of %0d rounds with all %0d host ports accepting a DRS line of one pipeline in one cycle",
                              full_bursts, rounds, num_hosts));
    check_logs();
  endtask

  // One round: returns whether every host port accepted a burst line in one cycle
  task burst_round(input int pipe, input int lines_per_host, output bit full);
    int count;
    longint line_offset[$];
    int reader[$];
    int writer[$];
    int last_reader[$];
    slv_line_t value[$];
    slv_model_txn first_read[$];
    slv_model_txn write_intent[$];
    slv_model_txn last_read[$];
    slv_model_txn write_back[$];
    slv_model_txn spend[$];
    slv_model_txn txn;
    int snoops_before[$];
    bit snoop_reported[$];
    bit handled[$];
    int hosts_at[longint];
    longint release_cycle;
    longint credit_cycle;
    longint started;
    int r_ports;
    int best;
    longint best_cycle;
    string histogram;
    bit busy;
    int late_snoops;
    count = num_hosts * lines_per_host;

    // Fresh lines spread over every port, one reader each
    for (int index = 0; index < count; index++) begin
      int port;
      port = index % num_mports;
      line_offset.push_back(next_line(burst_offsets[pipe][port], burst_next[pipe][port]));
      reader.push_back(index / lines_per_host);
      writer.push_back((index / lines_per_host + 1) % num_hosts);
      last_reader.push_back((index / lines_per_host + 2) % num_hosts);
    end

    // Give each line a value of its own: the reader takes it, stores and writes it back
    foreach (line_offset[i])
      write_intent.push_back(caches[reader[i]].request(shared_line(reader[i], 0, line_offset[i]),
                                                       REQ_RDE));
    wait_all(write_intent, 20_000);
    foreach (line_offset[i]) begin
      longint line;
      line = shared_line(reader[i], 0, line_offset[i]);
      if (caches[reader[i]].state_of(line) == COPY_INVALID)
        fail_now($sformatf("host %0d lost line 0x%0h before its first store", reader[i], line));
      caches[reader[i]].store(line);
      value.push_back(cached_data(reader[i], 0, line_offset[i]));
      write_back.push_back(caches[reader[i]].write_back(line));
    end
    wait_all(write_back, 20_000);
    wait_quiet(20_000, "line values");
    write_intent.delete();
    write_back.delete();

    // Hold the link's DRS grants and spend every DRS credit the device still holds
    for (int host = 0; host < num_hosts; host++)
      host_ctl[host].link_hold_until[slv_tb_host_ctl::LINK_DRS] = 64'h7fff_ffff_ffff_ffff;
    repeat (40) @(posedge vif.clk);
    for (int host = 0; host < num_hosts; host++) begin
      for (int index = 0; index < host_ctl[host].device_credits[slv_tb_host_ctl::LINK_DRS]; index++)
        spend.push_back(caches[host].request(shared_line(host, 1, spare_offsets[host * 16 + index]),
                                             REQ_RDNC));
    end
    wait_all(spend, 20_000);
    wait_quiet(20_000, "DRS credits spent");
    for (int host = 0; host < num_hosts; host++) begin
      if (host_ctl[host].device_credits[slv_tb_host_ctl::LINK_DRS] != 0)
        fail_now($sformatf("the device still holds %0d DRS credits of host %0d",
                           host_ctl[host].device_credits[slv_tb_host_ctl::LINK_DRS], host));
    end

    // Hold read data at memory and send the coherent reads, RdS and RdE in turn
    mem_ctl.hold(every_port());
    foreach (line_offset[i]) begin
      longint line;
      line = shared_line(reader[i], 0, line_offset[i]);
      snoops_before.push_back(caches[reader[i]].snoops_of(line));
      snoop_reported.push_back(1'b0);
      handled.push_back(1'b0);
      first_read.push_back(caches[reader[i]].request(line, (i % 2 == 0) ? REQ_RDS : REQ_RDE));
    end
    started = cycle;
    while (mem_reads_waiting() < count) begin
      @(posedge vif.clk);
      if (cycle - started > 5_000)
        fail_now($sformatf("only %0d of %0d coherent reads reached memory", mem_reads_waiting(),
                           count));
    end
    $display("cycle %0d: pipeline %0d, %0d coherent reads held at memory", cycle, pipe, count);

    // Queue an RdE and then an RdS of each line from two other hosts behind the read
    foreach (line_offset[i])
      write_intent.push_back(caches[writer[i]].request(shared_line(writer[i], 0, line_offset[i]),
                                                       REQ_RDE));
    foreach (write_intent[i]) wait_issued(write_intent[i], 5_000);
    repeat (30) @(posedge vif.clk);
    foreach (line_offset[i])
      last_read.push_back(caches[last_reader[i]].request(shared_line(last_reader[i], 0,
                                                                     line_offset[i]), REQ_RDS));
    repeat (60) @(posedge vif.clk);

    // Release read data on every port in one cycle and wait for it to reach the buffer
    release_cycle = cycle + 20;
    mem_ctl.release_at(every_port(), release_cycle);
    started = cycle;
    while (mem_reads_waiting() > 0 || bursts_in_memory() > 0) begin
      @(posedge vif.clk);
      if (cycle - started > 5_000) fail_now("held coherent reads did not leave memory");
    end
    r_ports = 0;
    for (int port = 0; port < num_mports; port++)
      if (mem_ctl.first_r_done_cycle[port] == release_cycle) r_ports++;
    model.bump("directed checks");
    if (r_ports != num_mports)
      model.error($sformatf("%0d of %0d memory ports gave their last R beat in release cycle %0d",
                            r_ports, num_mports, release_cycle));
    mem_ctl.release_at(every_port(), 0);
    repeat (20) @(posedge vif.clk);

    // Grant DRS credits to every host in one cycle. The memory ports return only one line each
    // every two cycles, so the lines wait in the device for these credits to line the hosts up.
    credit_cycle = cycle + 4;
    for (int host = 0; host < num_hosts; host++)
      host_ctl[host].link_hold_until[slv_tb_host_ctl::LINK_DRS] = credit_cycle;

    // Watch for BIInvs ahead of the data, and let each writer store and write back
    started = cycle;
    do begin
      @(posedge vif.clk);
      busy = 1'b0;
      foreach (line_offset[i]) begin
        longint line;
        line = shared_line(reader[i], 0, line_offset[i]);
        if (!first_read[i].done) begin
          busy = 1'b1;
          if (!snoop_reported[i] && caches[reader[i]].snoops_of(line) > snoops_before[i]) begin
            snoop_reported[i] = 1'b1;
            model.error($sformatf("host %0d received BIInv for line 0x%0h at cycle %0d before the data of its %0s",
                                  reader[i], line, cycle, first_read[i].describe()));
          end
        end
        if (!write_intent[i].done || !last_read[i].done) busy = 1'b1;
        if (write_intent[i].done && !handled[i]) begin
          longint writer_line;
          handled[i] = 1'b1;
          writer_line = shared_line(writer[i], 0, line_offset[i]);
          if (caches[writer[i]].state_of(writer_line) == COPY_EXCLUSIVE) begin
            caches[writer[i]].store(writer_line);
            write_back.push_back(caches[writer[i]].write_back(writer_line));
          end
        end
      end
      if (cycle - started > 20_000) fail_now("the burst's requests were not all answered");
    end while (busy);
    wait_quiet(20_000, "burst round");

    // Every read answered once, each later request after the earlier read's data
    foreach (line_offset[i]) begin
      expect_data(first_read[i], value[i], "coherent read of the burst");
      model.bump("directed checks");
      if (!write_intent[i].resp_drs || !last_read[i].resp_drs)
        model.error($sformatf("line offset %0d: later requests answered with %0s and %0s, expected DRS",
                              line_offset[i], write_intent[i].resp_drs ? "DRS" : "NDR",
                              last_read[i].resp_drs ? "DRS" : "NDR"));
      if (write_intent[i].resp_cycle <= first_read[i].resp_cycle)
        model.error($sformatf("%0s completed at cycle %0d, not after the data of the earlier %0s at cycle %0d",
                              write_intent[i].describe(), write_intent[i].resp_cycle,
                              first_read[i].describe(), first_read[i].resp_cycle));
      if (last_read[i].resp_cycle <= first_read[i].resp_cycle)
        model.error($sformatf("%0s completed at cycle %0d, not after the data of the earlier %0s at cycle %0d",
                              last_read[i].describe(), last_read[i].resp_cycle,
                              first_read[i].describe(), first_read[i].resp_cycle));
    end

    // Count the BIInvs that reached a reader after its data
    late_snoops = 0;
    foreach (line_offset[i])
      if (caches[reader[i]].snoops_of(shared_line(reader[i], 0, line_offset[i])) > snoops_before[i])
        late_snoops++;
    $display("cycle %0d: pipeline %0d, %0d of %0d readers received BIInv for their line after its data",
             cycle, pipe, late_snoops, count);

    // Count the host ports that accepted a burst line in each cycle
    foreach (first_read[i]) begin
      longint at;
      at = first_read[i].first_beat_cycle;
      hosts_at[at] = hosts_at.exists(at) ? hosts_at[at] + 1 : 1;
    end
    best = 0;
    best_cycle = -1;
    histogram = "";
    foreach (hosts_at[at]) begin
      histogram = {histogram, $sformatf(" %0d:%0d", at - credit_cycle, hosts_at[at])};
      if (hosts_at[at] > best) begin
        best = hosts_at[at];
        best_cycle = at;
      end
    end
    $display("cycle %0d: pipeline %0d, host ports accepting a burst line by cycle after the credits:%0s",
             cycle, pipe, histogram);
    model.bump("directed checks");
    full = (best == num_hosts);
    if (!full)
      model.error($sformatf("pipeline %0d: at most %0d of %0d host ports accepted a DRS line of the burst in one cycle (cycles after the credits:%0s)",
                            pipe, best, num_hosts, histogram));
  endtask

  task wait_issued(input slv_model_txn txn, input longint limit);
    longint started;
    started = cycle;
    while (!txn.issued) begin
      @(posedge vif.clk);
      if (cycle - started > limit)
        fail_now($sformatf("%0s was not sent within %0d cycles", txn.describe(), limit));
    end
  endtask

  // Completions of every memory port released to one pipeline in bursts, with same-line chains
  task test_completion_storm();
    localparam int STORM_CYCLES = 800;
    localparam int HOLD_CYCLES = 40;
    localparam int FLOW_CYCLES = 24;
    int result;
    int block;
    int most[2];
    int over_two[2];
    longint most_cycle[2];
    int latency;
    slv_tb_storm_gen storm[MAX_HOSTS];
    slv_model_txn txn;
    required = '{"read data checked", "write completions checked", "memory reads matched",
                 "memory writes matched", "latency measured", "directed checks"};
    min_transactions = 2_000;
    setup_private(1, 1'b0, (num_mports >= 4) ? WAYS_4 : WAYS_2, 0, 1'b0, 64);

    // A block of every host striped over every memory port
    block = free_block;
    set_interleave(block, (num_mports >= 4) ? WAYS_4 : WAYS_2, 0);
    fm_command(CMD_ADD, block, 8'((1 << num_hosts) - 1), 1'b0, WAYS_1, 0, result);
    for (int host = 0; host < num_hosts; host++)
      set_range(host, 1, 1'b1, hpa_block(host, 1), hpa_block(host, 1), block, result);
    for (int host = 0; host < num_hosts; host++) begin
      storm[host] = new(seed, host);
      host_ctl[host].gen = storm[host];
    end
    mem_ctl.quiet();
    mem_ctl.latency = 16;
    mem_ctl.check_line_overlap = 1'b1;

    for (int pipe = 0; pipe < 2; pipe++) begin
      longint hot[$];
      longint cool[$];
      longint own[$];
      longint storm_start;
      int counts[longint];
      int sent_before;

      // Two hot lines and sixteen cool ones on each port, and lines of each host's own block
      for (int port = 0; port < num_mports; port++) begin
        int found;
        found = 0;
        for (longint offset = 0; offset < (longint'(1) << lines_shift) && found < 18; offset++) begin
          int line_port;
          longint channel_addr;
          if (pipe_of(offset) != pipe) continue;
          channel_of(0, line_addr(hpa_block(0, 1), offset), line_port, channel_addr);
          if (line_port != port) continue;
          if (found < 2) hot.push_back(offset);
          else cool.push_back(offset);
          found++;
        end
      end
      for (longint offset = 0; own.size() < 32; offset++)
        if (pipe_of(offset) == pipe) own.push_back(offset);
      for (int host = 0; host < num_hosts; host++) begin
        storm[host].clear_lines();
        foreach (hot[i]) storm[host].hot_lines.push_back(line_addr(hpa_block(host, 1), hot[i]));
        foreach (cool[i]) storm[host].cool_lines.push_back(line_addr(hpa_block(host, 1), cool[i]));
        foreach (own[i]) storm[host].own_lines.push_back(line_addr(hpa_block(host, 0), own[i]));
      end

      // Hold and release every port's responses in turns while random hosts send
      mem_ctl.completions.delete();
      mem_ctl.keep_completions = 1'b1;
      sent_before = model.counted("responses");
      storm_start = cycle;
      $display("cycle %0d: storm on pipeline %0d", cycle, pipe);
      // Keep the turns going until the pipeline has answered its half of the test's transactions
      while (cycle - storm_start < STORM_CYCLES
             || model.counted("responses") - sent_before < min_transactions / 2) begin
        if (cycle - storm_start > 40_000)
          fail_now($sformatf("pipeline %0d answered %0d requests in 40000 cycles of storm", pipe,
                             model.counted("responses") - sent_before));
        for (int host = 0; host < num_hosts; host++) begin
          storm[host].running = rng.percent(80);
          host_ctl[host].issue_percent = int'(rng.range(30, 100));
        end
        mem_ctl.hold(every_port());
        repeat (HOLD_CYCLES) @(posedge vif.clk);
        mem_ctl.release_at(every_port(), cycle + 2);
        repeat (FLOW_CYCLES) @(posedge vif.clk);
      end
      for (int host = 0; host < num_hosts; host++) begin
        storm[host].running = 1'b0;
        host_ctl[host].issue_percent = 100;
      end
      mem_ctl.release_at(every_port(), 0);
      wait_idle(50_000);
      mem_ctl.keep_completions = 1'b0;

      // Completions handed to this pipeline in each cycle
      foreach (mem_ctl.completions[i]) begin
        longint dpa_line;
        dpa_line = model.map.to_device(mem_ctl.completions[i].port, mem_ctl.completions[i].addr);
        if (pipe_of(dpa_line & ((longint'(1) << lines_shift) - 1)) != pipe) continue;
        counts[mem_ctl.completions[i].cycle] = counts.exists(mem_ctl.completions[i].cycle)
                                               ? counts[mem_ctl.completions[i].cycle] + 1 : 1;
      end
      most[pipe] = 0;
      over_two[pipe] = 0;
      most_cycle[pipe] = -1;
      foreach (counts[at]) begin
        if (counts[at] > 2) over_two[pipe]++;
        if (counts[at] > most[pipe]) begin
          most[pipe] = counts[at];
          most_cycle[pipe] = at;
        end
      end
      $display("cycle %0d: pipeline %0d storm done, %0d responses, at most %0d completions in one cycle (cycle %0d), %0d cycles with more than two",
               cycle, pipe, model.counted("responses") - sent_before, most[pipe], most_cycle[pipe],
               over_two[pipe]);
      notes.push_back($sformatf("pipeline %0d: at most %0d memory completions in one cycle, %0d cycles with more than two, %0d responses",
                                pipe, most[pipe], over_two[pipe],
                                model.counted("responses") - sent_before));
      model.bump("directed checks");
      if (most[pipe] <= 2)
        model.error($sformatf("pipeline %0d: never more than %0d memory completions in one cycle",
                              pipe, most[pipe]));
    end
    mem_ctl.check_line_overlap = 1'b0;
    $display("%0d same-line overlaps at memory", mem_ctl.line_overlaps);

    // One private read on the drained device, measured as private_accept measures it
    mem_ctl.latency = 80;
    for (int host = 0; host < num_hosts; host++) begin
      host_ctl[host].gen = null;
      host_ctl[host].quiet();
    end
    repeat (500) @(posedge vif.clk);
    latency = 0;
    for (int trial = 0; trial < 4; trial++) begin
      int added;
      txn = host_ctl[0].send(1'b0, REQ_RDNC, HPA_LINE_W'(line_addr(hpa_block(0, 0),
                                                                   longint'(trial * 37))));
      wait_txn(txn, 5_000);
      added = int'((mem_ctl.last_ar_cycle - txn.issue_cycle)
                   + (txn.first_beat_cycle - mem_ctl.last_r_cycle));
      $display("idle read %0d: REQ at %0d, AR at %0d, last R at %0d, first DRS at %0d: %0d added cycles",
               trial, txn.issue_cycle, mem_ctl.last_ar_cycle, mem_ctl.last_r_cycle,
               txn.first_beat_cycle, added);
      if (added > latency) latency = added;
      repeat (200) @(posedge vif.clk);
    end
    $display("idle added latency after the storms: %0d cycles (target at most 14)", latency);
    notes.push_back($sformatf("idle added latency after the storms %0d cycles, target 14", latency));
    if (latency > 14)
      model.error($sformatf("idle added latency %0d cycles after the storms is above the target of 14",
                            latency));
    model.bump("latency measured");
    check_logs();
  endtask

endclass
