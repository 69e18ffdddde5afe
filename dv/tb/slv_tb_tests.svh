// Top-level tests

class slv_tb_tests extends slv_tb_env;
  int first_block;

  function new(virtual slv_tb_ctrl_if vif, int num_hosts, int num_mports, int block_shift);
    super.new(vif, num_hosts, num_mports, block_shift);
    first_block = num_mports;
  endfunction

  slv_tb_private_gen gens[MAX_HOSTS];
  int host_first_block[MAX_HOSTS];
  int shared_block = -1;
  int free_block = 2000;
  bit drain_logs = 1'b0;

  function longint hpa_block(int host, int range_index);
    return longint'('h100 + host * 'h40 + range_index * 'h10);
  endfunction

  function longint line_addr(longint block, longint offset);
    return (block << lines_shift) | offset;
  endfunction

  // Pipeline of a line: parity of its line bits inside the block
  function int pipe_of(longint offset);
    int parity;
    parity = 0;
    for (int bit_index = 0; bit_index < lines_shift; bit_index++) parity ^= int'(offset[bit_index]);
    return parity;
  endfunction

  function ways_e random_ways();
    int choice;
    choice = int'(rng.below(num_mports >= 4 ? 3 : 2));
    return ways_e'(choice);
  endfunction

  // Give every host private blocks behind range 0, plus error ranges and a shared block
  task setup_private(input int blocks_per_host, input bit random_interleave,
                     input ways_e ways, input int granule, input bit with_errors,
                     input int lines_per_block);
    int result;
    int total;
    int groups;
    wait_init();
    total = num_hosts * blocks_per_host + (with_errors ? num_mports : 0);
    groups = (total + num_mports - 1) / num_mports;
    for (int group = 0; group < groups; group++) begin
      ways_e group_ways;
      int group_granule;
      group_ways = random_interleave ? random_ways() : ways;
      group_granule = random_interleave ? int'(rng.below(GRANULE_MAX + 1)) : granule;
      set_interleave(first_block + group * num_mports, group_ways, group_granule);
      if (verbose || random_interleave)
        $display("group of block %0d: %0d ways, granule %0d B", first_block + group * num_mports,
                 model.blocks.ways_count(group_ways), 256 << group_granule);
    end
    for (int host = 0; host < num_hosts; host++) begin
      gens[host] = new(seed, host);
      host_first_block[host] = first_block + host * blocks_per_host;
      set_range(host, 0, 1'b1, hpa_block(host, 0), hpa_block(host, 0) + blocks_per_host - 1,
                host_first_block[host], result);
      for (int block = 0; block < blocks_per_host; block++) begin
        add_block(host_first_block[host] + block, 8'(1 << host));
        gens[host].add_block(hpa_block(host, 0) + block, block_shift, lines_per_block);
      end
    end
    if (!with_errors) return;

    // A block shared by two hosts in private mode
    shared_block = first_block + num_hosts * blocks_per_host;
    add_block(shared_block, 8'b11);
    for (int host = 0; host < 2; host++) begin
      set_range(host, 2, 1'b1, hpa_block(host, 2), hpa_block(host, 2), shared_block, result);
      gens[host].add_block(hpa_block(host, 2), block_shift, lines_per_block / 2);
    end

    // Ranges onto blocks the host does not own, and addresses outside every range
    for (int host = 0; host < num_hosts; host++) begin
      int other;
      other = host_first_block[(host + 1) % num_hosts];
      set_range(host, 1, 1'b1, hpa_block(host, 1), hpa_block(host, 1), other, result);
      set_range(host, 3, 1'b1, hpa_block(host, 3), hpa_block(host, 3), free_block + host, result);
      gens[host].add_block(hpa_block(host, 1), block_shift, 8, 2);
      gens[host].add_block(hpa_block(host, 3), block_shift, 8, 2);
      gens[host].add_block(hpa_block(host, 0) + 'h8, block_shift, 8, 1);
    end
  endtask

  // Device line behind a host line, from the model tables
  task channel_of(input int host, input longint addr, output int port,
                  output longint channel_addr);
    longint dpa_line;
    int block;
    void'(model.ranges.translate(host, HPA_LINE_W'(addr), dpa_line, block));
    model.map.to_channel(dpa_line, port, channel_addr);
  endtask

  // Run the generators until each host has issued its share
  task run_traffic(input int per_host, input longint limit);
    longint started;
    bit busy;
    started = cycle;
    for (int host = 0; host < num_hosts; host++) begin
      gens[host].limit = gens[host].reads_issued + gens[host].writes_issued + per_host;
      host_ctl[host].gen = gens[host];
    end
    do begin
      repeat (64) @(posedge vif.clk);
      if (drain_logs) begin
        drain_events();
        drain_records();
      end
      busy = 1'b0;
      for (int host = 0; host < num_hosts; host++) begin
        if (gens[host].reads_issued + gens[host].writes_issued < gens[host].limit
            || !host_ctl[host].idle())
          busy = 1'b1;
      end
      if (cycle - started > limit) fail_now($sformatf("traffic did not finish in %0d cycles", limit));
    end while (busy);
  endtask

  // Send one message and wait for its answer
  task do_request(input int host, input bit rwd, input int opcode, input longint addr,
                  input slv_line_t data, output slv_model_txn txn);
    txn = host_ctl[host].send(rwd, 3'(opcode), HPA_LINE_W'(addr), data);
    wait_txn(txn, 20_000);
  endtask

  task wait_txn(input slv_model_txn txn, input longint limit);
    longint started;
    started = cycle;
    while (!txn.done && !txn.abandoned) begin
      @(posedge vif.clk);
      if (cycle - started > limit)
        fail_now($sformatf("%0s has no answer after %0d cycles", txn.describe(), limit));
    end
  endtask

  function void expect_data(slv_model_txn txn, slv_line_t data, string what);
    model.bump("directed checks");
    if (!txn.done || !txn.resp_drs || txn.resp_data != data || txn.resp_poison)
      model.error($sformatf("%0s: %0s, expected DRS data 0x%0h, got %0s data 0x%0h", txn.describe(),
                            what, data[63:0], txn.resp_drs ? "DRS" : "NDR", txn.resp_data[63:0]));
  endfunction

  function void expect_status(slv_model_txn txn, status_e status, string what);
    model.bump("directed checks");
    if (!txn.done || txn.resp_drs || txn.resp_status != status)
      model.error($sformatf("%0s: %0s, expected NDR %0s, got %0s %0s", txn.describe(), what,
                            status_name(status), txn.resp_drs ? "DRS" : "NDR",
                            txn.resp_drs ? "" : status_name(txn.resp_status)));
  endfunction

  task run_test(string name);
    case (name)
      "private_accept": test_private_accept();
      "private_random": test_private_random();
      "tag_reuse": test_tag_reuse();
      "read_after_write": test_read_after_write();
      "one_token_two_pipes": test_one_token_two_pipes();
      "interleave_refused": test_interleave_refused();
      "move_mid_traffic": test_move_mid_traffic();
      "add_after_reset": test_add_after_reset();
      "reset_mid_traffic": test_reset_mid_traffic();
      "port_reset_64": test_port_reset_64();
      "port_reset_first_access": test_port_reset_first_access();
      "range_refused": test_range_refused();
      "sanitize_full_block": test_sanitize_full_block();
      default: model.error($sformatf("unknown test %0s", name));
    endcase
  endtask

  // Acceptance: delivery rate and idle added latency
  task test_private_accept();
    longint window_start;
    longint window_cycles;
    int lines_start;
    real delivery;
    int latency;
    int count;
    slv_model_txn txn;
    longint addr;
    required = '{"read data checked", "write completions checked", "memory reads matched",
                 "memory writes matched"};
    min_transactions = 20_000;
    setup_private(1, 1'b0, (num_mports >= 4) ? WAYS_4 : WAYS_2, 0, 1'b0, 512);

    // Backpressure off only when asked, to separate the device from the models
    if ($test$plusargs("quiet")) begin
      mem_ctl.quiet();
      for (int host = 0; host < num_hosts; host++) host_ctl[host].quiet();
      notes.push_back("backpressure was off (+quiet), so this run is not the acceptance figure");
      model.error("+quiet runs are diagnostic and never pass");
    end

    // Saturate, then measure a steady-state window
    for (int host = 0; host < num_hosts; host++) begin
      gens[host].limit = -1;
      host_ctl[host].gen = gens[host];
    end
    repeat (3000) @(posedge vif.clk);
    window_start = cycle;
    lines_start = sum_hosts("lines");
    window_cycles = 12_000;
    repeat (window_cycles) @(posedge vif.clk);
    delivery = real'(sum_hosts("lines") - lines_start) / real'(window_cycles);
    $display("aggregate delivery: %0.3f lines per cycle over cycles %0d to %0d (target at least 1.8)",
             delivery, window_start, window_start + window_cycles);
    notes.push_back($sformatf("aggregate delivery %0.3f lines per cycle, target 1.8", delivery));
    if (delivery < 1.8)
      model.error($sformatf("aggregate delivery %0.3f lines per cycle is below the target of 1.8",
                            delivery));
    model.bump("delivery measured");

    // Stop and drain
    for (int host = 0; host < num_hosts; host++)
      gens[host].limit = gens[host].reads_issued + gens[host].writes_issued;
    wait_idle(50_000);

    // One read on an idle device, without backpressure
    mem_ctl.quiet();
    for (int host = 0; host < num_hosts; host++) host_ctl[host].quiet();
    repeat (500) @(posedge vif.clk);
    latency = 0;
    count = 0;
    for (int trial = 0; trial < 4; trial++) begin
      int added;
      addr = line_addr(hpa_block(0, 0), longint'(trial * 37));
      txn = host_ctl[0].send(1'b0, REQ_RDNC, HPA_LINE_W'(addr));
      wait_txn(txn, 5_000);
      added = int'((mem_ctl.last_ar_cycle - txn.issue_cycle) + (txn.first_beat_cycle - mem_ctl.last_r_cycle));
      $display("idle read %0d: REQ at %0d, AR at %0d, last R at %0d, first DRS at %0d: %0d added cycles",
               trial, txn.issue_cycle, mem_ctl.last_ar_cycle, mem_ctl.last_r_cycle,
               txn.first_beat_cycle, added);
      if (added > latency) latency = added;
      count++;
      repeat (200) @(posedge vif.clk);
    end
    $display("idle added latency: %0d cycles (target at most 14)", latency);
    notes.push_back($sformatf("idle added latency %0d cycles, target 14", latency));
    if (latency > 14) model.error($sformatf("idle added latency %0d cycles is above the target of 14", latency));
    model.bump("latency measured");
    check_logs();
  endtask

  // Random private traffic with every error the specification names
  task test_private_random();
    int per_host;
    int value;
    int dups;
    int overruns;
    required = '{"read data checked", "write completions checked", "memory reads matched",
                 "memory writes matched", "refusals checked", "poisoned reads checked"};
    per_host = 1500;
    dups = 1;
    overruns = 1;
    if ($value$plusargs("requests=%d", value)) per_host = value;
    if ($value$plusargs("dups=%d", value)) dups = value;
    if ($value$plusargs("overruns=%d", value)) overruns = value;
    min_transactions = num_hosts * per_host * 9 / 10;
    setup_private(2, 1'b1, WAYS_1, 0, 1'b1, 64);

    // Error mix and host behaviour per host
    for (int host = 0; host < num_hosts; host++) begin
      gens[host].bad_opcode_per_mille = 10;
      gens[host].decode_per_mille = 15;
      gens[host].access_per_mille = 15;
      gens[host].poison_per_mille = 20;
      gens[host].wrback_percent = 10;
      gens[host].read_percent = 60;
      host_ctl[host].lifo_tags = rng.percent(50);
      host_ctl[host].ready_percent = int'(rng.range(50, 100));
      host_ctl[host].credit_gap_percent = int'(rng.range(0, 50));
      host_ctl[host].dup_requests = dups;
      host_ctl[host].overrun_requests = overruns;
    end

    // Lines whose reads or writes fail in memory
    for (int host = 0; host < num_hosts; host++) begin
      int port;
      longint channel_addr;
      channel_of(host, gens[host].good_lines[3], port, channel_addr);
      model.inject_read_error(port, channel_addr);
      gens[host].read_only[gens[host].good_lines[3]] = 1'b1;
      channel_of(host, gens[host].good_lines[5], port, channel_addr);
      model.inject_write_error(port, channel_addr);
    end
    drain_logs = 1'b1;
    run_traffic(per_host, 2_000_000);
    check_logs();

    // Every injected error must have happened at least once
    model.count["duplicate tags sent"] = sum_hosts("dups");
    model.count["SLVERR write responses"] = mem_ctl.write_errors;
    if (dups > 0) required.push_back("duplicate tags sent");
    required.push_back("SLVERR write responses");
    if (overruns > 0) begin
      model.count["overruns sent"] = sum_hosts("overruns");
      required.push_back("overruns sent");
    end
  endtask

  // A tag reused in the cycle after its response
  task test_tag_reuse();
    slv_model_txn first;
    slv_model_txn second;
    longint base;
    required = '{"read data checked", "write completions checked", "directed checks"};
    min_transactions = 40;
    setup_private(1, 1'b0, WAYS_1, 0, 1'b0, 16);
    host_ctl[0].quiet();
    host_ctl[0].lifo_tags = 1'b1;
    base = line_addr(hpa_block(0, 0), 0);
    for (int round = 0; round < 8; round++) begin
      bit [1:0] kinds;
      kinds = 2'(round);
      first = host_ctl[0].send(kinds[0], kinds[0] ? RWD_WRNC : REQ_RDNC, HPA_LINE_W'(base + round),
                               rng.line());
      first.want_tag = 17 + round;
      while (!first.issued) @(posedge vif.clk);
      second = host_ctl[0].send(kinds[1], kinds[1] ? RWD_WRNC : REQ_RDNC,
                                HPA_LINE_W'(base + round + 16), rng.line());
      second.want_tag = 17 + round;
      wait_txn(second, 5_000);
      model.bump("directed checks");
      if (second.issue_cycle != first.resp_cycle + 1)
        model.error($sformatf("tag %0d: response at cycle %0d, reuse transferred at cycle %0d, expected the next cycle",
                              first.tag, first.resp_cycle, second.issue_cycle));
      if (!second.done) model.error($sformatf("reused tag %0d was not answered", second.tag));
    end

    // The same under random traffic with last-freed tags first
    for (int host = 0; host < num_hosts; host++) host_ctl[host].lifo_tags = 1'b1;
    run_traffic(200, 500_000);
    check_logs();
  endtask

  // A read allocated after the write's memory response does not wait for its NDR
  task test_read_after_write();
    slv_model_txn write;
    slv_model_txn read;
    slv_line_t data;
    longint addr;
    longint writes_before;
    int result;
    required = '{"read data checked", "write completions checked", "directed checks"};
    min_transactions = 20;
    setup_private(1, 1'b0, WAYS_1, 0, 1'b0, 16);

    // Host 1 reaches host 0's block through a second range
    fm_command(CMD_ADD, free_block, 8'b11, 1'b0, WAYS_1, 0, result);
    set_range(0, 1, 1'b1, hpa_block(0, 1), hpa_block(0, 1), free_block, result);
    set_range(1, 1, 1'b1, hpa_block(1, 1), hpa_block(1, 1), free_block, result);
    for (int round = 0; round < 10; round++) begin
      int reader;
      reader = round % 2;
      addr = longint'(round * 5);
      data = rng.line();

      // Hold host 0's NDR back, write, and wait for the memory write response
      host_ctl[0].ndr_ready_percent = 0;
      writes_before = model.counted("memory writes matched");
      write = host_ctl[0].send(1'b1, RWD_WRNC, HPA_LINE_W'(line_addr(hpa_block(0, 1), addr)), data);
      while (model.counted("memory writes matched") == writes_before) @(posedge vif.clk);
      repeat (4) @(posedge vif.clk);
      read = host_ctl[reader].send(1'b0, REQ_RDS, HPA_LINE_W'(line_addr(hpa_block(reader, 1), addr)));
      wait_txn(read, 5_000);
      expect_data(read, data, "read after the write's memory response");
      model.bump("directed checks");
      if (write.done)
        model.error("write NDR was delivered while the host held NDR ready low");
      host_ctl[0].ndr_ready_percent = -1;
      wait_txn(write, 5_000);
      expect_status(write, STATUS_OK, "write");
    end
    check_logs();
  endtask

  // One token shared by both pipelines, and a regulated host that streams into one pipeline
  task test_one_token_two_pipes();
    slv_model_txn first;
    slv_model_txn second;
    slv_model_txn other;
    longint even;
    longint odd;
    longint gap;
    longint started;
    int done_before;
    longint stream_start;
    int stream_done;
    real allowed;
    required = '{"read data checked", "directed checks"};
    min_transactions = 40;
    setup_private(1, 1'b0, WAYS_1, 0, 1'b0, 16);
    for (int host = 0; host < num_hosts; host++) host_ctl[host].quiet();

    // Lines of each pipeline in host 0's block
    even = 0;
    odd = 1;
    if (pipe_of(even) == pipe_of(odd)) odd = 3;

    // One token: rate 1/256 a cycle, bucket of one
    set_qos(0, 1, 1, 1, 0, 0);
    for (int index = 0; index < 40; index++) begin
      first = host_ctl[0].send(1'b0, REQ_RDNC, HPA_LINE_W'(line_addr(hpa_block(0, 0), 64 + index)));
      wait_txn(first, 10_000);
      if (first.resp_cycle - first.issue_cycle > 200) break;
    end
    model.bump("directed checks");
    if (first.resp_cycle - first.issue_cycle <= 200)
      model.error("host 0 at 1/256 token a cycle was never held back in 40 reads");
    repeat (270) @(posedge vif.clk);
    first = host_ctl[0].send(1'b0, REQ_RDNC, HPA_LINE_W'(line_addr(hpa_block(0, 0), even)));
    second = host_ctl[0].send(1'b0, REQ_RDNC, HPA_LINE_W'(line_addr(hpa_block(0, 0), odd)));
    wait_txn(first, 10_000);
    wait_txn(second, 10_000);
    gap = (first.resp_cycle > second.resp_cycle) ? first.resp_cycle - second.resp_cycle
                                                  : second.resp_cycle - first.resp_cycle;
    $display("one token, two pipelines: answers %0d cycles apart", gap);
    model.bump("directed checks");
    if (gap < 200)
      model.error($sformatf("with one token both pipelines granted: answers only %0d cycles apart", gap));

    // Stream host 0 into one pipeline at a quarter token a cycle
    set_qos(0, 1, 64, 4, 0, 0);
    repeat (200) @(posedge vif.clk);
    stream_start = cycle;
    done_before = model.counted("responses");
    for (int index = 0; index < 600; index++) begin
      longint offset;
      offset = longint'(2 * index);
      if (pipe_of(offset) != pipe_of(even)) offset++;
      void'(host_ctl[0].send(1'b0, REQ_RDNC, HPA_LINE_W'(line_addr(hpa_block(0, 0), offset % 1024))));
    end
    repeat (400) @(posedge vif.clk);
    other = new();
    other.host = 0;
    other.rwd = 1'b0;
    other.opcode = REQ_RDNC;
    other.addr = HPA_LINE_W'(line_addr(hpa_block(0, 0), odd + 64));
    host_ctl[0].req_queue.push_front(other);
    started = cycle;
    wait_txn(other, 4_000);
    $display("regulated host: request to the other pipeline answered after %0d cycles",
             other.resp_cycle - started);
    model.bump("directed checks");
    if (other.resp_cycle - started > 1000)
      model.error($sformatf("request to the other pipeline took %0d cycles", other.resp_cycle - started));

    // Never more than the rate plus one burst
    wait_idle(20_000);
    stream_done = model.counted("responses") - done_before;
    allowed = 0.25 * real'(cycle - stream_start) + 4.0 + 1.0;
    model.bump("directed checks");
    if (real'(stream_done) > allowed)
      model.error($sformatf("regulated host was granted %0d requests in %0d cycles, at most %0.1f allowed",
                            stream_done, cycle - stream_start, allowed));
    check_logs();
  endtask

  // SET_INTERLEAVE refused while a block of its group is not free, and other refused commands
  task test_interleave_refused();
    int result;
    int group_block;
    slv_model_txn txn;
    slv_line_t data;
    required = '{"read data checked", "command results checked", "directed checks"};
    min_transactions = 10;
    setup_private(1, 1'b0, WAYS_1, 0, 1'b0, 16);
    group_block = host_first_block[0];
    data = rng.line();
    do_request(0, 1'b1, RWD_WRNC, line_addr(hpa_block(0, 0), 9), data, txn);

    // Assigned block in the group
    fm_command(CMD_SET_INTERLEAVE, group_block + 1, '0, 1'b0, WAYS_2, 1, result);
    model.bump("directed checks");
    if (result != CMD_ERR_GROUP_BUSY) model.error($sformatf("SET_INTERLEAVE with an assigned block gave %0d", result));
    do_request(0, 1'b0, REQ_RDNC, line_addr(hpa_block(0, 0), 9), '0, txn);
    expect_data(txn, data, "read after the refused SET_INTERLEAVE");

    // Refused commands change nothing
    fm_command(CMD_SET_INTERLEAVE, group_block, '0, 1'b0, ways_e'(3), 0, result);
    fm_command(CMD_SET_INTERLEAVE, group_block, '0, 1'b0, WAYS_1, 5, result);
    if (num_mports < 4) fm_command(CMD_SET_INTERLEAVE, group_block, '0, 1'b0, WAYS_4, 0, result);
    fm_command(CMD_ADD, group_block, 8'b1, 1'b0, WAYS_1, 0, result);
    fm_command(CMD_ADD, free_block, 8'b0, 1'b0, WAYS_1, 0, result);
    fm_command(CMD_RELEASE, free_block, 8'b0, 1'b0, WAYS_1, 0, result);
    fm_command(CMD_MOVE, free_block, 8'b1, 1'b0, WAYS_1, 0, result);
    fm_command(cmd_opcode_e'(5), free_block, 8'b1, 1'b0, WAYS_1, 0, result);

    // Free the whole group, then change it
    fm_command(CMD_RELEASE, group_block, '0, 1'b0, WAYS_1, 0, result);
    for (int block = group_block - group_block % num_mports;
         block < group_block - group_block % num_mports + num_mports; block++) begin
      if (model.blocks.state[block] != BLOCK_FREE) fm_command(CMD_RELEASE, block, '0, 1'b0, WAYS_1, 0, result);
    end
    fm_command(CMD_SET_INTERLEAVE, group_block, '0, 1'b0, (num_mports >= 4) ? WAYS_4 : WAYS_2, 2, result);
    model.bump("directed checks");
    if (result != CMD_DONE) model.error($sformatf("SET_INTERLEAVE on a free group gave %0d", result));
    add_block(group_block, 8'b1);
    do_request(0, 1'b0, REQ_RDNC, line_addr(hpa_block(0, 0), 9), '0, txn);
    expect_data(txn, '0, "read of a released and added block");
    for (int index = 0; index < 32; index++) begin
      do_request(0, 1'b1, RWD_WRNC, line_addr(hpa_block(0, 0), index * 7), rng.line(), txn);
      do_request(0, 1'b0, REQ_RDNC, line_addr(hpa_block(0, 0), index * 7), '0, txn);
    end
    check_logs();
  endtask

  // Overlapping and malformed decoder range commits are refused and logged
  task test_range_refused();
    int result;
    slv_model_txn txn;
    bit [31:0] word;
    int refused_before;
    required = '{"range commits checked", "refusals checked", "directed checks"};
    min_transactions = 2;
    setup_private(1, 1'b0, WAYS_1, 0, 1'b0, 16);
    reg_write(REG_IRQ_STATUS, 32'hF);

    // Overlap in HPA, overlap in DPA, limit below base, past the block table
    set_range(0, 1, 1'b1, hpa_block(0, 0), hpa_block(0, 0) + 1, free_block, result);
    model.bump("directed checks");
    if (result != RANGE_HPA_OVERLAP) model.error($sformatf("HPA overlap commit gave %0d", result));
    reg_read(REG_IRQ_STATUS, word);
    if (!word[IRQ_RANGE_REFUSED]) model.error("IRQ_STATUS.RANGE_REFUSED not set after a refused commit");
    set_range(0, 2, 1'b1, hpa_block(0, 2), hpa_block(0, 2), host_first_block[0], result);
    set_range(0, 3, 1'b1, hpa_block(0, 3) + 1, hpa_block(0, 3), free_block, result);
    set_range(0, 3, 1'b1, hpa_block(0, 3), hpa_block(0, 3) + 1, NUM_BLOCKS - 1, result);

    // The refused ranges decode nothing and the old range still works
    do_request(0, 1'b0, REQ_RDNC, line_addr(hpa_block(0, 2), 0), '0, txn);
    expect_status(txn, STATUS_DECODE_ERR, "read through a refused range");
    do_request(0, 1'b0, REQ_RDNC, line_addr(hpa_block(0, 0), 0), '0, txn);
    expect_data(txn, '0, "read through the old range");

    // Each refusal logged once with its range and reason
    drain_events();
    refused_before = 0;
    foreach (events[i]) begin
      if (events[i].code == int'(EVT_RANGE_REFUSED)) begin
        int expected_info;
        expected_info = (refused_before == 0) ? 'h101 : (refused_before == 1) ? 'h202 : 'h305;
        refused_before++;
        if (events[i].host != 0 || (events[i].info & 'h30F) != expected_info)
          model.error($sformatf("RANGE_REFUSED %0d names host %0d info 0x%0h, expected host 0 info 0x%0h",
                                refused_before, events[i].host, events[i].info, expected_info));
      end
    end
    model.bump("directed checks");
    if (refused_before != 4) model.error($sformatf("%0d RANGE_REFUSED events, expected 4", refused_before));
    check_logs();
  endtask

  // Forget the log tallies that a global reset clears
  task clear_tallies();
    events.delete();
    records.delete();
    events_seen.delete();
    events_expected.delete();
    records_seen.delete();
    mem_ctl.read_errors = 0;
    mem_ctl.write_errors = 0;
    for (int host = 0; host < MAX_HOSTS; host++) host_ctl[host].clear_counts();
  endtask

  task stop_generators();
    for (int host = 0; host < num_hosts; host++) begin
      if (gens[host] != null) gens[host].limit = gens[host].reads_issued + gens[host].writes_issued;
    end
  endtask

  // Move a block from host 0 to host 1 while both send to it and every host runs traffic
  task test_move_mid_traffic();
    int result;
    int block;
    int first_new;
    longint written_cycle;
    longint result_cycle;
    int in_flight;
    int in_flight_refused;
    int late_sent;
    int window_answers[MAX_HOSTS];
    int before_answers[MAX_HOSTS];
    slv_model_txn txn;
    slv_model_txn reads[$];
    required = '{"read data checked", "write completions checked", "refusals checked",
                 "sanitized blocks checked", "directed checks"};
    min_transactions = 3_000;
    setup_private(2, 1'b1, WAYS_1, 0, 1'b0, 64);
    block = host_first_block[0];

    // Host 1 reads the block through range 1 and is refused until the move ends
    set_range(1, 1, 1'b1, hpa_block(1, 1), hpa_block(1, 1), block, result);
    first_new = gens[1].good_lines.size();
    gens[1].add_block(hpa_block(1, 1), block_shift, 64);
    for (int index = first_new; index < gens[1].good_lines.size(); index++)
      gens[1].read_only[gens[1].good_lines[index]] = 1'b1;
    host_ctl[0].keep_finished = 1'b1;
    host_ctl[1].keep_finished = 1'b1;
    for (int host = 0; host < num_hosts; host++) begin
      gens[host].limit = -1;
      host_ctl[host].gen = gens[host];
    end
    repeat (3000) @(posedge vif.clk);

    // Move under traffic and keep every host sending
    for (int host = 0; host < num_hosts; host++) before_answers[host] = host_ctl[host].reads_done
                                                                        + host_ctl[host].writes_done;
    written_cycle = cycle;
    fm_command(CMD_MOVE, block, 8'b10, 1'b0, WAYS_1, 0, result);
    result_cycle = cycle;
    model.bump("directed checks");
    if (result != CMD_DONE) model.error($sformatf("MOVE gave result %0d", result));
    for (int host = 0; host < num_hosts; host++)
      window_answers[host] = host_ctl[host].reads_done + host_ctl[host].writes_done
                             - before_answers[host];
    repeat (2000) @(posedge vif.clk);
    stop_generators();
    wait_idle(50_000);

    // Requests of the losing host in flight at the command, and those sent after its result
    in_flight = 0;
    in_flight_refused = 0;
    late_sent = 0;
    foreach (host_ctl[0].finished[i]) begin
      txn = host_ctl[0].finished[i];
      if (!txn.decoded || txn.block != block) continue;
      if (txn.issue_cycle < written_cycle && txn.resp_cycle > written_cycle) begin
        in_flight++;
        if (!txn.resp_drs && txn.resp_status == STATUS_ACCESS_ERR) in_flight_refused++;
      end
      if (txn.issue_cycle > result_cycle) begin
        late_sent++;
        model.bump("directed checks");
        if (!txn.done || txn.resp_drs || txn.resp_status != STATUS_ACCESS_ERR)
          model.error($sformatf("%0s sent at cycle %0d after the MOVE result was not refused",
                                txn.describe(), txn.issue_cycle));
      end
    end
    $display("losing host: %0d requests in flight at the command (%0d refused), %0d sent after its result",
             in_flight, in_flight_refused, late_sent);
    notes.push_back($sformatf("%0d requests of the losing host in flight at the MOVE, %0d of them refused, %0d sent after the result",
                              in_flight, in_flight_refused, late_sent));
    model.bump("directed checks");
    if (in_flight == 0) model.error("no request of the losing host was in flight at the MOVE");
    if (late_sent == 0) model.error("the losing host sent nothing to the block after the MOVE result");

    // Other blocks kept going during the command
    for (int host = 0; host < num_hosts; host++) begin
      model.bump("directed checks");
      if (window_answers[host] == 0)
        model.error($sformatf("host %0d completed nothing while the MOVE ran", host));
    end

    // The gaining host reads zeros from every line, then its own data
    host_ctl[0].keep_finished = 1'b0;
    host_ctl[1].keep_finished = 1'b0;
    host_ctl[0].finished.delete();
    host_ctl[1].finished.delete();
    for (longint offset = 0; offset < (longint'(1) << lines_shift); offset++)
      reads.push_back(host_ctl[1].send(1'b0, REQ_RDNC, HPA_LINE_W'(line_addr(hpa_block(1, 1), offset))));
    foreach (reads[i]) begin
      wait_txn(reads[i], 100_000);
      expect_data(reads[i], '0, "gaining host reads a moved line");
    end
    for (int index = 0; index < 48; index++) begin
      longint offset;
      slv_line_t data;
      offset = longint'(index * 7);
      data = rng.line();
      do_request(1, 1'b1, RWD_WRNC, line_addr(hpa_block(1, 1), offset), data, txn);
      do_request(1, 1'b0, REQ_RDNC, line_addr(hpa_block(1, 1), offset), '0, txn);
      expect_data(txn, data, "gaining host reads its own write");
      do_request(0, 1'b0, REQ_RDNC, line_addr(hpa_block(0, 0), offset), '0, txn);
      expect_status(txn, STATUS_ACCESS_ERR, "losing host reads a moved line");
    end
    check_logs();
  endtask

  // A block written before a global reset reads as zeros when added again
  task test_add_after_reset();
    int result;
    int block;
    slv_model_txn txn;
    longint offsets[$];
    required = '{"read data checked", "write completions checked", "sanitized blocks checked",
                 "directed checks"};
    min_transactions = 60;
    setup_private(1, 1'b0, WAYS_1, 0, 1'b0, 16);
    block = host_first_block[0];
    for (int index = 0; index < 32; index++) begin
      slv_line_t data;
      offsets.push_back(longint'(rng.below(1 << lines_shift)));
      data = rng.line();
      do_request(0, 1'b1, RWD_WRNC, line_addr(hpa_block(0, 0), offsets[index]), data, txn);
      do_request(0, 1'b0, REQ_RDNC, line_addr(hpa_block(0, 0), offsets[index]), '0, txn);
      expect_data(txn, data, "read before the reset");
    end
    check_logs();

    // Reset with the memory contents kept, then give the block to host 1
    global_reset(1'b1, 20);
    clear_tallies();
    wait_init();
    set_range(1, 0, 1'b1, hpa_block(1, 0), hpa_block(1, 0), block, result);
    add_block(block, 8'b10);
    foreach (offsets[index]) begin
      do_request(1, 1'b0, REQ_RDNC, line_addr(hpa_block(1, 0), offsets[index]), '0, txn);
      expect_data(txn, '0, "read after the reset and ADD");
    end
    check_logs();
  endtask

  // Global reset under traffic, then accesses as soon as the ports and the block allow
  task test_reset_mid_traffic();
    int result;
    slv_model_txn first;
    slv_model_txn txn;
    int drs_before;
    required = '{"read data checked", "write completions checked", "refusals checked",
                 "requests abandoned", "directed checks"};
    min_transactions = 2_000;
    setup_private(1, 1'b1, WAYS_1, 0, 1'b0, 64);
    for (int host = 0; host < num_hosts; host++) begin
      gens[host].limit = -1;
      host_ctl[host].gen = gens[host];
    end
    repeat (4000) @(posedge vif.clk);

    // Reset in mid-traffic; the first request goes out with the first credit
    for (int host = 0; host < num_hosts; host++) host_ctl[host].gen = null;
    global_reset(1'b1, 5);
    clear_tallies();
    first = host_ctl[0].send(1'b0, REQ_RDNC, HPA_LINE_W'(line_addr(hpa_block(0, 0), 0)));
    wait_init();
    wait_txn(first, 10_000);
    expect_status(first, STATUS_DECODE_ERR, "first request after the reset, before any range");
    model.bump("directed checks");
    if (first.issue_cycle != host_ctl[0].first_credit_cycle + 1)
      model.error($sformatf("first request after the reset transferred at cycle %0d, first credit at %0d",
                            first.issue_cycle, host_ctl[0].first_credit_cycle));

    // Stream reads while the block is added; the first ones after it is ready read zeros
    set_range(0, 0, 1'b1, hpa_block(0, 0), hpa_block(0, 0), host_first_block[0], result);
    for (int index = 0; index < 3000; index++)
      void'(host_ctl[0].send(1'b0, REQ_RDNC, HPA_LINE_W'(line_addr(hpa_block(0, 0), index % 64))));
    drs_before = model.counted("read data checked");
    add_block(host_first_block[0], 8'b1);
    repeat (200) @(posedge vif.clk);
    host_ctl[0].req_queue.delete();
    wait_idle(20_000);
    model.bump("directed checks");
    if (model.counted("read data checked") == drs_before)
      model.error("no read streamed during the ADD was answered with data");

    // Everything works again
    for (int host = 1; host < num_hosts; host++) begin
      set_range(host, 0, 1'b1, hpa_block(host, 0), hpa_block(host, 0), host_first_block[host], result);
      add_block(host_first_block[host], 8'(1 << host));
    end
    drain_logs = 1'b1;
    run_traffic(300, 500_000);
    check_logs();
  endtask

  // Reset a host port with 64 tags outstanding while the others run
  task port_reset_once(input bit by_register);
    bit [31:0] word;
    longint started;
    host_ctl[0].ready_percent = 0;
    host_ctl[0].max_outstanding = 64;
    started = cycle;
    while (host_ctl[0].outstanding.size() < 64) begin
      @(posedge vif.clk);
      if (cycle - started > 20_000) fail_now("host 0 never reached 64 outstanding tags");
    end
    $display("cycle %0d: resetting host port 0 with %0d tags outstanding %0s", cycle,
             host_ctl[0].outstanding.size(), by_register ? "through PORT_RESET" : "from the link");
    if (by_register) begin
      reg_write(REG_PORT_RESET, 32'h1);
    end else begin
      @(posedge vif.clk);
      vif.port_reset_req[0] <= 1'b1;
      @(posedge vif.clk);
      @(posedge vif.clk);
      model.bump("directed checks");
      if (!vif.port_reset_active[0]) model.error("port reset active did not rise the cycle after the request");
    end
    repeat (4) @(posedge vif.clk);
    reg_read(REG_PORT_RESET_ACTIVE, word);
    model.bump("directed checks");
    if (!word[0]) model.error("PORT_RESET_ACTIVE bit 0 is clear during the reset");
    host_ctl[0].ready_percent = 85;
    host_ctl[0].max_outstanding = NUM_TAGS;
    gens[0].limit = gens[0].reads_issued + gens[0].writes_issued;
    port_release(0, by_register, "64 tags outstanding");
    repeat (40) @(posedge vif.clk);
  endtask

  // Drop the reset request and wait until the port and its host leave reset
  task port_release(input int host, input bit by_register, input string stage);
    longint started;
    if (by_register) reg_write(REG_PORT_RESET, 32'h0);
    else vif.port_reset_req[host] <= 1'b0;
    started = cycle;
    while (vif.port_reset_active[host] || host_ctl[host].in_reset) begin
      @(posedge vif.clk);
      if (cycle - started > 100_000) fail_now($sformatf("%0s: host port %0d stayed in reset", stage, host));
    end
    $display("cycle %0d: host port %0d left reset %0d cycles after its release", cycle, host,
             cycle - started);
  endtask

  task test_port_reset_64();
    slv_model_txn txn;
    bit [31:0] word;
    required = '{"read data checked", "write completions checked", "requests abandoned",
                 "directed checks"};
    min_transactions = 4_000;
    setup_private(1, 1'b0, (num_mports >= 4) ? WAYS_4 : WAYS_2, 0, 1'b0, 128);
    reg_write(REG_LOAD_THRESHOLD0, 4);
    reg_write(REG_LOAD_THRESHOLD1, 8);
    reg_write(REG_LOAD_THRESHOLD2, 12);
    for (int host = 0; host < num_hosts; host++) begin
      gens[host].limit = -1;
      host_ctl[host].gen = gens[host];
    end
    repeat (1000) @(posedge vif.clk);
    port_reset_once(1'b0);
    while (!host_ctl[0].idle()) @(posedge vif.clk);
    repeat (20) @(posedge vif.clk);
    model.bump("directed checks");
    if (host_ctl[0].req_credits != REQ_CREDITS || host_ctl[0].rwd_credits != RWD_CREDITS
        || host_ctl[0].birsp_credits != BIRSP_CREDITS)
      model.error($sformatf("after the port reset host 0 holds %0d REQ, %0d RWD, %0d BIRSP credits",
                            host_ctl[0].req_credits, host_ctl[0].rwd_credits,
                            host_ctl[0].birsp_credits));
    gens[0].limit = -1;
    repeat (1000) @(posedge vif.clk);
    port_reset_once(1'b1);

    // Full traffic again, then an idle read must see an empty device
    stop_generators();
    wait_idle(50_000);
    drain_logs = 1'b1;
    run_traffic(600, 1_000_000);
    mem_ctl.quiet();
    for (int host = 0; host < num_hosts; host++) host_ctl[host].quiet();
    repeat (300) @(posedge vif.clk);
    for (int host = 0; host < num_hosts; host++) begin
      do_request(host, 1'b0, REQ_RDNC, line_addr(hpa_block(host, 0), 1), '0, txn);
      model.bump("directed checks");
      if (txn.resp_load_class != 0)
        model.error($sformatf("idle read of host %0d reports load class %0d with thresholds 4, 8 and 12: tracker entries or memory requests were left behind",
                              host, txn.resp_load_class));
    end
    check_logs();
  endtask

  // A request in the first cycle the port allows after its reset
  task test_port_reset_first_access();
    slv_model_txn txn;
    slv_model_txn first;
    slv_line_t data;
    longint started;
    required = '{"read data checked", "write completions checked", "directed checks"};
    min_transactions = 8;
    setup_private(1, 1'b0, WAYS_1, 0, 1'b0, 16);
    for (int round = 0; round < 4; round++) begin
      bit by_register;
      by_register = round[0];
      data = rng.line();
      do_request(0, 1'b1, RWD_WRNC, line_addr(hpa_block(0, 0), round), data, txn);
      if (by_register) reg_write(REG_PORT_RESET, 32'h1);
      else vif.port_reset_req[0] <= 1'b1;
      repeat (6) @(posedge vif.clk);
      first = host_ctl[0].send(round[1], round[1] ? RWD_WRNC : REQ_RDNC,
                               HPA_LINE_W'(line_addr(hpa_block(0, 0), round)), data);
      if (by_register) reg_write(REG_PORT_RESET, 32'h0);
      else vif.port_reset_req[0] <= 1'b0;
      wait_txn(first, 20_000);
      $display("port reset %0d: ended at %0d, first credit at %0d, all REQ credits at %0d, first request at %0d",
               round, host_ctl[0].reset_end_cycle, host_ctl[0].first_credit_cycle,
               host_ctl[0].full_credit_cycle, first.issue_cycle);
      model.bump("directed checks");
      if (host_ctl[0].first_credit_cycle > host_ctl[0].reset_end_cycle + 1)
        model.error($sformatf("first credit %0d cycles after the port reset ended",
                              host_ctl[0].first_credit_cycle - host_ctl[0].reset_end_cycle));
      if (host_ctl[0].full_credit_cycle - host_ctl[0].first_credit_cycle != REQ_CREDITS - 1)
        model.error($sformatf("REQ credits took %0d cycles, not one a cycle",
                              host_ctl[0].full_credit_cycle - host_ctl[0].first_credit_cycle + 1));
      if (round[1] == 0) begin
        if (first.issue_cycle != host_ctl[0].first_credit_cycle + 1)
          model.error($sformatf("first request transferred at cycle %0d, first credit at %0d",
                                first.issue_cycle, host_ctl[0].first_credit_cycle));
        expect_data(first, data, "first read after the port reset");
      end else begin
        expect_status(first, STATUS_OK, "first write after the port reset");
      end
    end
    check_logs();
  endtask

  // Sanitize of one full-size block, to its last line
  task test_sanitize_full_block();
    int result;
    int block;
    int lines;
    int writes_before;
    longint started;
    longint offsets[$];
    slv_model_txn reads[$];
    required = '{"sanitized blocks checked", "sanitize writes", "read data checked",
                 "directed checks"};
    min_transactions = 256;
    cmd_timeout = 40_000_000;
    max_cycles = 60_000_000;
    mem_ctl.quiet();
    wait_init();
    block = first_block;
    lines = 1 << lines_shift;
    set_interleave(block, (num_mports >= 4) ? WAYS_4 : WAYS_2, 0);
    set_range(0, 0, 1'b1, hpa_block(0, 0), hpa_block(0, 0), block, result);

    // Old data on lines over the whole block, the first and last granules of every port among them
    for (int offset = 0; offset < 32; offset++) begin
      offsets.push_back(longint'(offset));
      offsets.push_back(longint'(lines - 32 + offset));
    end
    while (offsets.size() < 256) offsets.push_back(longint'(rng.below(lines)));
    foreach (offsets[i]) begin
      int port;
      longint channel_addr;
      model.map.to_channel((longint'(block) << lines_shift) | offsets[i], port, channel_addr);
      mem_ctl.preload[channel_key(port, channel_addr >> LINE_SHIFT)] = rng.line() | 1;
    end
    repeat (4) @(posedge vif.clk);
    model.bump("directed checks");
    if (mem_ctl.preload.num() != 0) model.error("the memory models did not take the old data");

    // ADD after reset sanitizes the whole block
    writes_before = mem_ctl.sanitize_writes;
    started = cycle;
    $display("cycle %0d: sanitizing block %0d, %0d lines", cycle, block, lines);
    add_block(block, 8'b1);
    $display("cycle %0d: ADD done after %0d cycles, %0d sanitize writes", cycle, cycle - started,
             mem_ctl.sanitize_writes - writes_before);
    notes.push_back($sformatf("ADD of a %0d-line block took %0d cycles, floor %0d", lines,
                              cycle - started, lines * 2 / num_mports));
    model.bump("directed checks");
    if (mem_ctl.sanitize_writes - writes_before != lines)
      model.error($sformatf("%0d sanitize write responses for a block of %0d lines",
                            mem_ctl.sanitize_writes - writes_before, lines));

    // Every sampled line reads as zeros
    foreach (offsets[i])
      reads.push_back(host_ctl[0].send(1'b0, REQ_RDNC, HPA_LINE_W'(line_addr(hpa_block(0, 0), offsets[i]))));
    foreach (reads[i]) begin
      wait_txn(reads[i], 100_000);
      expect_data(reads[i], '0, "read of a sanitized line");
    end
    check_logs();
  endtask
endclass
