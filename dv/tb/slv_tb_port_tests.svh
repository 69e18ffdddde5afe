// Top-level tests of host port rates and protocol error counts

class slv_tb_port_tests extends slv_tb_ras_tests;

  function new(virtual slv_tb_ctrl_if vif, int num_hosts, int num_mports, int block_shift);
    super.new(vif, num_hosts, num_mports, block_shift);
  endfunction

  task run_test(string name);
    case (name)
      "port_rate_drs": test_port_rate("drs");
      "port_rate_rwd": test_port_rate("rwd");
      "port_rate_ndr": test_port_rate("ndr");
      "port_error_counts": test_port_error_counts();
      "port_dup_same_cycle": test_port_dup_same_cycle();
      "port_wrback_private": test_port_wrback_private();
      default: super.run_test(name);
    endcase
  endtask

  // Rate windows
  int rate_warmup_cycles = 2000;
  int rate_window_cycles = 4000;

  bit feed_on;

  function longint own_line(int host);
    return line_addr(hpa_block(host, 0), longint'(rng.below(1 << lines_shift)));
  endfunction

  // Keep the host's queues topped up until feed_on falls
  task feed(input int host, input bit reads, input bit writes, input bit decode_errors);
    feed_on = 1'b1;
    fork
      begin
        while (feed_on) begin
          while (reads && host_ctl[host].req_queue.size() < 32)
            void'(host_ctl[host].send(1'b0, REQ_RDNC, HPA_LINE_W'(own_line(host))));
          while (decode_errors && host_ctl[host].req_queue.size() < 32)
            void'(host_ctl[host].send(
                1'b0, REQ_RDNC, HPA_LINE_W'(line_addr(hpa_block(host, 3), longint'(rng.below(64))))
            ));
          while (writes && host_ctl[host].rwd_queue.size() < 32)
            void'(host_ctl[host].send(1'b1, RWD_WRNC, HPA_LINE_W'(own_line(host)), rng.line()));
          @(posedge vif.clk);
        end
      end
    join_none
  endtask

  task stop_feed(input int host);
    feed_on = 1'b0;
    @(posedge vif.clk);
    host_ctl[host].req_queue.delete();
    host_ctl[host].rwd_queue.delete();
    wait_idle(50_000);
  endtask

  function longint channel_count(int host, string channel);
    case (channel)
      "drs": return host_ctl[host].drs_beats;
      "rwd": return host_ctl[host].rwd_beats;
      default: return host_ctl[host].ndr_messages;
    endcase
  endfunction

  // One host alone on an unloaded device, one channel measured in steady state
  task test_port_rate(input string channel);
    longint start_count;
    longint count;
    longint window_start;
    real rate;
    string unit;
    required = '{"rate measured"};
    min_transactions = 1000;
    setup_private(1, 1'b0, (num_mports >= 4) ? WAYS_4 : WAYS_2, 0, 1'b0, 64);
    mem_ctl.quiet();
    host_ctl[0].quiet();

    // Reads fill DRS, writes fill RWD, and writes with decode errors fill NDR
    case (channel)
      "drs": feed(0, 1'b1, 1'b0, 1'b0);
      "rwd": feed(0, 1'b0, 1'b1, 1'b0);
      default: feed(0, 1'b0, 1'b1, 1'b1);
    endcase
    unit = (channel == "ndr") ? "messages" : "beats";
    $display("cycle %0d: host 0 streams for its %0s channel", cycle, channel);

    // Measure after the warm-up
    repeat (rate_warmup_cycles) @(posedge vif.clk);
    window_start = cycle;
    start_count = channel_count(0, channel);
    repeat (rate_window_cycles) @(posedge vif.clk);
    count = channel_count(0, channel) - start_count;
    rate = real'(count) / real'(rate_window_cycles);
    $display("host 0 %0s: %0d %0s in %0d steady cycles from cycle %0d, %0.3f a cycle (target 1.000)",
             channel, count, unit, rate_window_cycles, window_start, rate);
    notes.push_back($sformatf("host 0 %0s channel %0.3f %0s a cycle, target 1.000", channel, rate,
                              unit));
    if (count < longint'(rate_window_cycles))
      model.error($sformatf("host 0 %0s channel moves %0.3f %0s a cycle, below one a cycle",
                            channel, rate, unit));
    model.bump("rate measured");

    $display("cycle %0d: draining", cycle);
    stop_feed(0);
    check_logs();
  endtask

  // Expected protocol error counts, per host and kind
  int error_expected[MAX_HOSTS][PORT_ERROR_KINDS];

  function int saturated(int count);
    return (count > 255) ? 255 : count;
  endfunction

  // Compare both counter registers of every host with the expected counts
  task check_error_counters(input string when);
    bit [31:0] word;
    bit [31:0] expected;
    for (int host = 0; host < num_hosts; host++) begin
      expected = 32'(saturated(error_expected[host][PORT_ERR_REQ_DUP]))
          | (32'(saturated(error_expected[host][PORT_ERR_RWD_DUP])) << 8)
          | (32'(saturated(error_expected[host][PORT_ERR_REQ_OVERRUN])) << 16)
          | (32'(saturated(error_expected[host][PORT_ERR_RWD_OVERRUN])) << 24);
      reg_read(REG_PORT_ERR_BASE + APB_ADDR_W'(host) * PORT_ERR_HOST_STRIDE + PORT_ERR_COUNT0,
               word);
      $display("cycle %0d: %0s, host %0d PORT_ERR_COUNT0 0x%08h (expected 0x%08h)", cycle, when,
               host, word, expected);
      if (word != expected)
        model.error($sformatf("%0s: host %0d PORT_ERR_COUNT0 reads 0x%08h, expected 0x%08h", when,
                              host, word, expected));
      expected = 32'(saturated(error_expected[host][PORT_ERR_BIRSP_OVERRUN]))
          | (32'(saturated(error_expected[host][PORT_ERR_BIRSP_BAD])) << 8);
      reg_read(REG_PORT_ERR_BASE + APB_ADDR_W'(host) * PORT_ERR_HOST_STRIDE + PORT_ERR_COUNT1,
               word);
      $display("cycle %0d: %0s, host %0d PORT_ERR_COUNT1 0x%08h (expected 0x%08h)", cycle, when,
               host, word, expected);
      if (word != expected)
        model.error($sformatf("%0s: host %0d PORT_ERR_COUNT1 reads 0x%08h, expected 0x%08h", when,
                              host, word, expected));
      model.bump("error counters checked");
    end
  endtask

  // Wait until every message of a list has been transferred
  task wait_issued(input slv_model_txn txns[$], input longint limit, input string what);
    longint started;
    started = cycle;
    foreach (txns[i]) begin
      while (!txns[i].issued) begin
        @(posedge vif.clk);
        if (cycle - started > limit) fail_now($sformatf("%0s not all sent after %0d cycles", what, limit));
      end
    end
  endtask

  // Duplicates, bad BIRSPs and overruns on one host, while its grants are throttled
  task error_burst(input int host, input int req_dups, input int rwd_dups, input int bad_birsps,
                   input int req_overruns, input int rwd_overruns);
    slv_model_txn base[$];
    slv_model_txn dups[$];
    slv_model_txn fills[$];
    slv_model_txn txn;
    longint started;

    // One grant every 256 cycles keeps the last two reads outstanding for the whole burst
    set_qos(host, 1, 1, 1, 0, 0);
    for (int index = 0; index < 4; index++)
      base.push_back(host_ctl[host].send(1'b0, REQ_RDNC, HPA_LINE_W'(own_line(host))));
    for (int index = 0; index < 2; index++)
      base.push_back(host_ctl[host].send(1'b1, RWD_WRNC, HPA_LINE_W'(own_line(host)), rng.line()));
    wait_issued(base, 5_000, "first requests");

    // Queue every duplicate and bad BIRSP at once, so that they go out in consecutive cycles
    $display("cycle %0d: host %0d sends %0d REQ and %0d RWD duplicates and %0d bad BIRSPs", cycle,
             host, req_dups, rwd_dups, bad_birsps);
    for (int index = 0; index < req_dups; index++) begin
      txn = host_ctl[host].send(1'b0, REQ_RDNC, HPA_LINE_W'(own_line(host)));
      txn.want_tag = int'(base[2 + index % 2].tag);
      txn.dup = 1'b1;
      dups.push_back(txn);
    end
    for (int index = 0; index < rwd_dups; index++) begin
      txn = host_ctl[host].send(1'b1, RWD_WRNC, HPA_LINE_W'(own_line(host)), rng.line());
      txn.want_tag = int'(base[2 + index % 2].tag);
      txn.dup = 1'b1;
      dups.push_back(txn);
    end
    for (int index = 0; index < bad_birsps; index++)
      host_ctl[host].biack_ready.push_back((1 << BI_IDX_W) - 1 - index);
    error_expected[host][PORT_ERR_BIRSP_BAD] += bad_birsps;
    wait_issued(dups, 20_000, "duplicates");

    // Count what went out as a duplicate; a tag answered meanwhile made a new request
    foreach (dups[i]) begin
      if (!dups[i].dup) continue;
      if (dups[i].rwd) error_expected[host][PORT_ERR_RWD_DUP]++;
      else error_expected[host][PORT_ERR_REQ_DUP]++;
    end

    // Run out of credits behind the throttle, then send without one
    host_ctl[host].overrun_requests = req_overruns;
    host_ctl[host].rwd_overrun_requests = rwd_overruns;
    for (int index = 0; index < 12; index++)
      fills.push_back(host_ctl[host].send(1'b0, REQ_RDNC, HPA_LINE_W'(own_line(host))));
    for (int index = 0; index < 10; index++)
      fills.push_back(host_ctl[host].send(1'b1, RWD_WRNC, HPA_LINE_W'(own_line(host)), rng.line()));
    started = cycle;
    while (host_ctl[host].overrun_requests > 0 || host_ctl[host].rwd_overrun_requests > 0) begin
      @(posedge vif.clk);
      if (cycle - started > 100_000) fail_now($sformatf("host %0d never ran out of credits", host));
    end

    // Open the throttle and drain
    set_qos(host, 1, 0, 16, 0, 0);
    wait_idle(50_000);
    foreach (fills[i]) begin
      if (!fills[i].overrun) continue;
      if (fills[i].rwd) error_expected[host][PORT_ERR_RWD_OVERRUN]++;
      else error_expected[host][PORT_ERR_REQ_OVERRUN]++;
    end
    $display("cycle %0d: host %0d now expects %0d REQ and %0d RWD duplicates, %0d REQ and %0d RWD overruns",
             cycle, host, error_expected[host][PORT_ERR_REQ_DUP],
             error_expected[host][PORT_ERR_RWD_DUP], error_expected[host][PORT_ERR_REQ_OVERRUN],
             error_expected[host][PORT_ERR_RWD_OVERRUN]);
  endtask

  // Per-port protocol error counters: counting, saturation, W1C and port reset
  task test_port_error_counts();
    longint started;
    required = '{"error counters checked", "read data checked", "write completions checked"};
    min_transactions = 20;
    setup_private(1, 1'b0, WAYS_1, 0, 1'b0, 64);
    for (int host = 0; host < num_hosts; host++) host_ctl[host].quiet();
    check_error_counters("after reset");

    // Host 1 counts every event, host 0 saturates its REQ duplicate counter
    error_burst(1, 24, 9, 4, 2, 2);
    check_error_counters("after the burst on host 1");
    error_burst(0, 300, 6, 3, 1, 1);
    check_error_counters("after the burst on host 0");

    // Clear single counters, one byte each
    reg_write(REG_PORT_ERR_BASE + PORT_ERR_COUNT0, 32'h0000_0080);
    error_expected[0][PORT_ERR_REQ_DUP] = 0;
    reg_write(REG_PORT_ERR_BASE + PORT_ERR_HOST_STRIDE + PORT_ERR_COUNT0, 32'h0100_0000);
    error_expected[1][PORT_ERR_RWD_OVERRUN] = 0;
    reg_write(REG_PORT_ERR_BASE + PORT_ERR_HOST_STRIDE + PORT_ERR_COUNT1, 32'h0000_ff00);
    error_expected[1][PORT_ERR_BIRSP_BAD] = 0;
    check_error_counters("after clearing single counters");

    // A port reset leaves the counters alone
    $display("cycle %0d: resetting host port 1 from the link", cycle);
    vif.port_reset_req[1] <= 1'b1;
    repeat (8) @(posedge vif.clk);
    vif.port_reset_req[1] <= 1'b0;
    started = cycle;
    while (vif.port_reset_active[1] || host_ctl[1].in_reset) begin
      @(posedge vif.clk);
      if (cycle - started > 100_000) fail_now("host port 1 stayed in reset");
    end
    repeat (40) @(posedge vif.clk);
    check_error_counters("after a port reset of host 1");

    // Counting goes on after a clear
    error_burst(0, 5, 2, 2, 0, 0);
    check_error_counters("after a second burst on host 0");
  endtask

  // Every credit the device granted is back at an idle host
  task expect_port_credits(input string what);
    repeat (40) @(posedge vif.clk);
    for (int host = 0; host < num_hosts; host++) begin
      model.bump("credit returns checked");
      if (host_ctl[host].req_credits != REQ_CREDITS || host_ctl[host].rwd_credits != RWD_CREDITS)
        model.error($sformatf("%0s: host %0d holds %0d REQ and %0d RWD credits", what, host,
                              host_ctl[host].req_credits, host_ctl[host].rwd_credits));
    end
  endtask

  // A REQ and an RWD with the same free tag in one cycle: the RWD is the duplicate
  task test_port_dup_same_cycle();
    int rounds;
    int expected_tags[MAX_HOSTS][$];
    required = '{"read data checked", "write completions checked", "directed checks",
                 "error counters checked", "credit returns checked", "error records checked"};
    min_transactions = 40;
    setup_private(1, 1'b0, (num_mports >= 4) ? WAYS_4 : WAYS_2, 0, 1'b0, 64);
    for (int host = 0; host < num_hosts; host++) host_ctl[host].quiet();
    rounds = 0;
    for (int host = 0; host < ((num_hosts < 2) ? num_hosts : 2); host++) begin
      for (int round = 0; round < 8; round++) begin
        slv_model_txn prior;
        slv_model_txn read;
        slv_model_txn write;
        slv_model_txn reread;
        slv_line_t old_data;
        longint read_line;
        longint write_line;
        int tag;

        // The RWD names the read's line in odd rounds and a line of the other pipeline otherwise
        read_line = line_addr(hpa_block(host, 0), 4 * round + 1);
        write_line = round[0] ? read_line : line_addr(hpa_block(host, 0), 4 * round + 3);
        old_data = rng.line();
        do_request(host, 1'b1, RWD_WRNC, write_line, old_data, prior);
        expect_status(prior, STATUS_OK, "write before the race");
        if (!round[0]) begin
          do_request(host, 1'b1, RWD_WRNC, read_line, old_data ^ '1, prior);
          expect_status(prior, STATUS_OK, "write before the race");
        end

        // Queue both at once, so that the host model offers them in one cycle
        tag = (5 + 23 * round + 11 * host) % NUM_TAGS;
        read = host_ctl[host].send(1'b0, REQ_RDNC, HPA_LINE_W'(read_line));
        read.want_tag = tag;
        write = host_ctl[host].send(1'b1, RWD_WRNC, HPA_LINE_W'(write_line), rng.line());
        write.want_tag = tag;
        write.dup = 1'b1;
        wait_txn(read, 20_000);
        while (!write.issued) @(posedge vif.clk);
        repeat (200) @(posedge vif.clk);
        rounds++;
        $display("cycle %0d: host %0d tag %0d: REQ and RWD transferred at cycles %0d and %0d, REQ answered at cycle %0d",
                 cycle, host, tag, read.issue_cycle, write.issue_cycle, read.resp_cycle);
        model.bump("directed checks");
        if (read.issue_cycle != write.issue_cycle || !write.dup)
          model.error($sformatf("host %0d tag %0d: REQ at cycle %0d and RWD at cycle %0d were not sent as one race",
                                host, tag, read.issue_cycle, write.issue_cycle));
        expect_data(read, round[0] ? old_data : old_data ^ '1, "REQ that won a tag race with an RWD");
        model.bump("directed checks");
        if (write.done) model.error($sformatf("%0s: the RWD that lost the tag race was answered", write.describe()));
        error_expected[host][PORT_ERR_RWD_DUP]++;
        expected_tags[host].push_back(tag);

        // The dropped RWD wrote nothing
        do_request(host, 1'b0, REQ_RDNC, write_line, '0, reread);
        expect_data(reread, old_data, "line named by the dropped RWD");
      end
    end
    $display("cycle %0d: %0d races of one tag on REQ and RWD", cycle, rounds);
    check_error_counters("after the races");
    expect_port_credits("after the races");
    check_logs();

    // One ERR_PROTOCOL record per race, naming the host and the tag
    for (int host = 0; host < num_hosts; host++) begin
      int seen[$];
      foreach (records[i]) if (records[i].code == int'(ERR_PROTOCOL) && records[i].host == host)
        seen.push_back(records[i].tag);
      model.bump("error records checked");
      if (seen != expected_tags[host])
        model.error($sformatf("host %0d: ERR_PROTOCOL records name tags %p, expected %p", host,
                              seen, expected_tags[host]));
    end
  endtask

  // WrBack to a private block is written as WrNC is
  task test_port_wrback_private();
    slv_model_txn txn;
    slv_model_txn txns[$];
    slv_line_t datas[$];
    slv_line_t data;
    required = '{"read data checked", "write completions checked", "memory writes matched",
                 "directed checks", "poisoned reads checked"};
    min_transactions = 100;
    setup_private(1, 1'b0, (num_mports >= 4) ? WAYS_4 : WAYS_2, 0, 1'b1, 64);
    for (int host = 0; host < num_hosts; host++) host_ctl[host].quiet();
    for (int host = 0; host < ((num_hosts < 2) ? num_hosts : 2); host++) begin
      // One line at a time, in both pipelines and on every channel
      for (int offset = 0; offset < 8; offset++) begin
        data = rng.line();
        do_request(host, 1'b1, RWD_WRBACK, line_addr(hpa_block(host, 0), offset), data, txn);
        expect_status(txn, STATUS_OK, "WrBack to a private block");
        do_request(host, 1'b0, REQ_RDNC, line_addr(hpa_block(host, 0), offset), '0, txn);
        expect_data(txn, data, "read after a WrBack to a private block");
      end

      // WrBack over WrNC and WrNC over WrBack
      data = rng.line();
      do_request(host, 1'b1, RWD_WRNC, line_addr(hpa_block(host, 0), 20), rng.line(), txn);
      do_request(host, 1'b1, RWD_WRBACK, line_addr(hpa_block(host, 0), 20), data, txn);
      expect_status(txn, STATUS_OK, "WrBack after a WrNC");
      do_request(host, 1'b0, REQ_RDS, line_addr(hpa_block(host, 0), 20), '0, txn);
      expect_data(txn, data, "read of a WrBack written over a WrNC");
      data = rng.line();
      do_request(host, 1'b1, RWD_WRNC, line_addr(hpa_block(host, 0), 20), data, txn);
      do_request(host, 1'b0, REQ_RDE, line_addr(hpa_block(host, 0), 20), '0, txn);
      expect_data(txn, data, "read of a WrNC written over a WrBack");

      // A poisoned WrBack reads back poisoned until it is written again
      do_request(host, 1'b1, RWD_WRBACK, line_addr(hpa_block(host, 0), 21), rng.line(), txn);
      txn = host_ctl[host].send(1'b1, RWD_WRBACK, HPA_LINE_W'(line_addr(hpa_block(host, 0), 21)),
                                rng.line(), 2'b10);
      wait_txn(txn, 20_000);
      expect_status(txn, STATUS_OK, "poisoned WrBack to a private block");
      do_request(host, 1'b0, REQ_RDNC, line_addr(hpa_block(host, 0), 21), '0, txn);
      expect_poison(txn, "read after a poisoned WrBack");
      data = rng.line();
      do_request(host, 1'b1, RWD_WRBACK, line_addr(hpa_block(host, 0), 21), data, txn);
      do_request(host, 1'b0, REQ_RDNC, line_addr(hpa_block(host, 0), 21), '0, txn);
      expect_data(txn, data, "read after a clean WrBack over poison");

      // WrBacks back to back, then every line read
      txns.delete();
      datas.delete();
      for (int index = 0; index < 16; index++) begin
        datas.push_back(rng.line());
        txns.push_back(host_ctl[host].send(1'b1, RWD_WRBACK,
                                           HPA_LINE_W'(line_addr(hpa_block(host, 0), 32 + index)),
                                           datas[index]));
      end
      foreach (txns[i]) begin
        wait_txn(txns[i], 20_000);
        expect_status(txns[i], STATUS_OK, "WrBack in a stream to a private block");
      end
      for (int index = 0; index < 16; index++) begin
        do_request(host, 1'b0, REQ_RDNC, line_addr(hpa_block(host, 0), 32 + index), '0, txn);
        expect_data(txn, datas[index], "read after a stream of WrBacks");
      end
    end

    // A private block of two owners: a WrBack of one is read by the other
    if (num_hosts >= 2) begin
      for (int offset = 0; offset < 4; offset++) begin
        data = rng.line();
        do_request(offset % 2, 1'b1, RWD_WRBACK, line_addr(hpa_block(offset % 2, 2), offset), data,
                   txn);
        expect_status(txn, STATUS_OK, "WrBack to a private block of two owners");
        do_request(1 - offset % 2, 1'b0, REQ_RDNC, line_addr(hpa_block(1 - offset % 2, 2), offset),
                   '0, txn);
        expect_data(txn, data, "other owner's read after a WrBack");
      end
    end
    check_logs();
  endtask

endclass
