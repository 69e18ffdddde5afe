// Top-level tests at the edges of the interface

class slv_tb_edge_tests extends slv_tb_perf_tests;

  // Outcome wanted by a directed message: a DRS, a poisoned DRS or an NDR status
  localparam int WANT_DRS = -1;
  localparam int WANT_POISON = -2;

  // Error kinds of the error table, per channel
  localparam int REQ_KINDS = 6;
  localparam int RWD_KINDS = 7;

  slv_model_txn sent_all[$];
  longint hpa_top;

  function new(virtual slv_tb_ctrl_if vif, int num_hosts, int num_mports, int block_shift);
    super.new(vif, num_hosts, num_mports, block_shift);
    hpa_top = (longint'(1) << (52 - block_shift)) - 1;
  endfunction

  task run_test(string name);
    case (name)
      "edge_same_line": test_edge_same_line();
      "edge_credit_return": test_edge_credit_return();
      "edge_credit_coherent": test_edge_credit_coherent();
      "edge_credit_single": test_edge_credit_single();
      "edge_credit_first_cycle": test_edge_credit_first_cycle();
      "edge_error_rows": test_edge_error_rows();
      "edge_port_reset_stages": test_edge_port_reset_stages();
      "edge_axi_order": test_edge_axi_order(1'b0);
      "edge_axi_r_gap": test_edge_axi_order(1'b1);
      "edge_interleave_edges": test_edge_interleave_edges();
      "edge_tag_reuse_errors": test_edge_tag_reuse_errors();
      "edge_range_commit": test_edge_range_commit();
      "edge_rwd_beat1_header": test_edge_rwd_beat1_header();
      "edge_init_credits": test_edge_init_credits();
      "edge_event_log_full": test_edge_event_log_full();
      "edge_cmd_queue_refusals": test_edge_cmd_queue_refusals();
      "edge_port_reset_sources": test_edge_port_reset_sources();
      "edge_reset_bisnp_waiting": test_edge_reset_bisnp_waiting();
      "edge_birsp_overrun": test_edge_birsp_overrun();
      "edge_sf_marked_way": test_edge_sf_marked_way();
      "edge_sf_victim_read": test_edge_sf_victim_read();
      "edge_sf_overflow": test_edge_sf_overflow();
      "edge_slot_pool_full": test_edge_slot_pool_full();
      "edge_credit_reset_cycle": test_edge_credit_reset_cycle();
      "edge_beat_order": test_edge_beat_order();
      "completion_burst": test_completion_burst();
      default: super.run_test(name);
    endcase
  endtask

  // Queue a message and keep it for the record check
  function slv_model_txn queue(int host, bit rwd, int opcode, longint addr, slv_line_t data = '0,
                               bit [1:0] poison_beats = 2'b00);
    slv_model_txn txn;
    txn = host_ctl[host].send(rwd, 3'(opcode), HPA_LINE_W'(addr), data, poison_beats);
    sent_all.push_back(txn);
    return txn;
  endfunction

  task wait_list(input slv_model_txn txns[$], input longint limit);
    foreach (txns[i]) wait_txn(txns[i], limit);
  endtask

  // Note the record each answered message must leave
  function void note_all();
    foreach (sent_all[i]) note(sent_all[i]);
    sent_all.delete();
  endfunction

  function void expect_outcome(slv_model_txn txn, int want, string what);
    if (want == WANT_DRS) expect_clean(txn, what);
    else if (want == WANT_POISON) expect_poison(txn, what);
    else expect_status(txn, status_e'(want), what);
  endfunction

  // Every credit the device granted is back with an idle host
  task expect_credits_home(input string what);
    repeat (40) @(posedge vif.clk);
    for (int host = 0; host < num_hosts; host++) begin
      model.bump("credit returns checked");
      if (host_ctl[host].req_credits != REQ_CREDITS || host_ctl[host].rwd_credits != RWD_CREDITS
          || host_ctl[host].birsp_credits != BIRSP_CREDITS)
        model.error($sformatf("%0s: host %0d holds %0d REQ, %0d RWD and %0d BIRSP credits, expected %0d, %0d and %0d",
                              what, host, host_ctl[host].req_credits, host_ctl[host].rwd_credits,
                              host_ctl[host].birsp_credits, REQ_CREDITS, RWD_CREDITS,
                              BIRSP_CREDITS));
    end
  endtask

  // Idle reads in both pipelines of every host find no entry left behind
  task expect_device_empty(input string what);
    slv_model_txn txn;
    reg_write(REG_LOAD_THRESHOLD0, 3);
    reg_write(REG_LOAD_THRESHOLD1, 6);
    reg_write(REG_LOAD_THRESHOLD2, 9);
    repeat (300) @(posedge vif.clk);
    for (int host = 0; host < num_hosts; host++) begin
      for (int offset = 40; offset < 42; offset++) begin
        do_request(host, 1'b0, REQ_RDNC, line_addr(hpa_block(host, 0), offset), '0, txn);
        model.bump("idle load classes checked");
        if (!txn.done || txn.resp_load_class != 0)
          model.error($sformatf("%0s: idle read of host %0d in pipeline %0d reports load class %0d with thresholds 3, 6 and 9, so tracker entries or memory requests were left behind",
                                what, host, pipe_of(offset), txn.resp_load_class));
      end
    end
    reg_write(REG_LOAD_THRESHOLD0, 32);
    reg_write(REG_LOAD_THRESHOLD1, 64);
    reg_write(REG_LOAD_THRESHOLD2, 96);
  endtask

  function void start_hosts(int first, int last);
    for (int host = first; host <= last && host < num_hosts; host++) begin
      gens[host].limit = -1;
      host_ctl[host].gen = gens[host];
    end
  endfunction

  function int bursts_in_memory();
    int total;
    total = 0;
    for (int port = 0; port < num_mports; port++) total += mem_ctl.outstanding[port];
    return total;
  endfunction

  function int answered(int host);
    return host_ctl[host].reads_done + host_ctl[host].writes_done + host_ctl[host].errors_answered;
  endfunction

  // Same-line races: one host's read and write at every offset, two hosts, then random
  task test_edge_same_line();
    slv_model_txn first;
    slv_model_txn second;
    slv_model_txn txn;
    slv_tb_private_gen hot[2];
    slv_line_t data;
    slv_line_t older;
    required = '{"read data checked", "write completions checked", "memory reads matched",
                 "memory writes matched", "directed checks"};
    min_transactions = 600;
    setup_ras(1'b0, 32);

    // A read and a write of one line from REQ and RWD, 0 to 24 cycles apart, both orders
    for (int gap = 0; gap <= 24; gap++) begin
      for (int order = 0; order < 4; order++) begin
        bit write_first;
        int reader;
        longint offset;
        write_first = order[0];
        reader = order[1] ? 1 : 0;
        offset = longint'(gap % 4);
        data = rng.line();
        if (gap == 0) begin
          first = queue(0, 1'b1, RWD_WRNC, ras_line(0, offset), data);
          second = queue(reader, 1'b0, gap % 3, ras_line(reader, offset));
        end else if (write_first) begin
          first = queue(0, 1'b1, RWD_WRNC, ras_line(0, offset), data);
          while (!first.issued) @(posedge vif.clk);
          repeat (gap) @(posedge vif.clk);
          second = queue(reader, 1'b0, gap % 3, ras_line(reader, offset));
        end else begin
          second = queue(reader, 1'b0, gap % 3, ras_line(reader, offset));
          while (!second.issued) @(posedge vif.clk);
          repeat (gap) @(posedge vif.clk);
          first = queue(0, 1'b1, RWD_WRNC, ras_line(0, offset), data);
        end
        wait_txn(first, 20_000);
        wait_txn(second, 20_000);
        expect_status(first, STATUS_OK, "write racing a read of its line");
        expect_clean(second, "read racing a write of its line");

        // Once both are answered the write is visible to both hosts
        do_request(1 - reader, 1'b0, REQ_RDNC, ras_line(1 - reader, offset), '0, txn);
        expect_data(txn, data, "read after a raced write and read were answered");
      end
    end
    $display("cycle %0d: read and write races done", cycle);

    // Two writes of one host on RWD in consecutive transfers: the second wins
    for (int round = 0; round < 16; round++) begin
      longint offset;
      offset = longint'(4 + round % 4);
      older = rng.line();
      data = rng.line();
      first = queue(round % 2, 1'b1, RWD_WRNC, ras_line(round % 2, offset), older);
      second = queue(round % 2, 1'b1, RWD_WRNC, ras_line(round % 2, offset), data);
      txn = queue(round % 2, 1'b0, REQ_RDS, ras_line(round % 2, offset));
      wait_txn(first, 20_000);
      wait_txn(second, 20_000);
      wait_txn(txn, 20_000);
      do_request(1 - round % 2, 1'b0, REQ_RDNC, ras_line(1 - round % 2, offset), '0, txn);
      expect_data(txn, data, "read after two writes of one host on one channel");

      // A write of the other host after the first one's NDR wins over it
      do_request(round % 2, 1'b1, RWD_WRNC, ras_line(round % 2, offset), older, txn);
      do_request(1 - round % 2, 1'b1, RWD_WRNC, ras_line(1 - round % 2, offset), data, txn);
      do_request(round % 2, 1'b0, REQ_RDE, ras_line(round % 2, offset), '0, txn);
      expect_data(txn, data, "read after writes of two hosts, the second sent after the first NDR");
    end

    // Both owners hammer four lines in both pipelines while the other hosts run
    for (int host = 0; host < 2; host++) begin
      hot[host] = new(seed + 77, host);
      for (int offset = 0; offset < 4; offset++) hot[host].good_lines.push_back(ras_line(host, offset));
      hot[host].read_percent = 50;
      hot[host].wrback_percent = 10;
      host_ctl[host].lifo_tags = host[0];
      gens[host] = hot[host];
    end
    for (int host = 0; host < num_hosts; host++) host_ctl[host].ready_percent = int'(rng.range(40, 100));
    mem_ctl.latency = 24;
    run_traffic(400, 1_000_000);
    mem_ctl.latency = 80;
    run_traffic(200, 1_000_000);
    note_all();
    check_ras_logs(0);
  endtask

  // Reset every port so that each link grants the given counts again
  task regrant_links(input int ndr, input int drs, input int bisnp);
    longint started;
    for (int host = 0; host < num_hosts; host++) begin
      host_ctl[host].link_ndr_credits = ndr;
      host_ctl[host].link_drs_credits = drs;
      host_ctl[host].link_bisnp_credits = bisnp;
    end
    reg_write(REG_PORT_RESET, 32'((1 << num_hosts) - 1));
    repeat (20) @(posedge vif.clk);
    reg_write(REG_PORT_RESET, 32'h0);
    started = cycle;
    for (int host = 0; host < num_hosts; host++) begin
      while (vif.port_reset_active[host] || host_ctl[host].in_reset) begin
        @(posedge vif.clk);
        if (cycle - started > 100_000) fail_now($sformatf("host port %0d stayed in reset", host));
      end
    end
    repeat (20) @(posedge vif.clk);
    drain_events();
  endtask

  // Credits of every channel run out and come back under random backpressure on both sides
  task test_edge_credit_return();
    slv_model_txn txns[$];
    int req_dry;
    int rwd_dry;
    int credits;
    int withhold;
    int initial_credits;
    int configs[$];
    longint started;
    required = '{"read data checked", "write completions checked", "refusals checked",
                 "credit returns checked", "idle load classes checked", "directed checks"};
    min_transactions = num_hosts * 300;
    if (!$value$plusargs("link_credits=%d", credits)) credits = 2;
    if (!$value$plusargs("link_withhold=%d", withhold)) withhold = 20;
    if ($value$plusargs("link_initial=%d", initial_credits)) begin
      for (int host = 0; host < num_hosts; host++) begin
        host_ctl[host].link_ndr_credits = initial_credits;
        host_ctl[host].link_drs_credits = initial_credits;
        host_ctl[host].link_bisnp_credits = initial_credits;
      end
    end
    setup_private(1, 1'b1, WAYS_1, 0, 1'b1, 64);

    // A single link credit on NDR, on DRS, and on both
    configs = '{1, 16, 16, 1, 1, 1};
    for (int index = 0; index < configs.size(); index += 2) begin
      int unanswered;
      regrant_links(configs[index], configs[index + 1], 8);
      txns.delete();
      for (int host = 0; host < num_hosts; host++) begin
        for (int line = 0; line < 24; line++)
          txns.push_back(queue(host, 1'b0, REQ_RDNC, line_addr(hpa_block(host, 0), 200 + line)));
        for (int line = 0; line < 12; line++)
          txns.push_back(queue(host, 1'b1, RWD_WRNC, line_addr(hpa_block(host, 0), 240 + line),
                               rng.line()));
        for (int line = 0; line < 8; line++)
          txns.push_back(queue(host, 1'b0, REQ_RDS, line_addr(hpa_block(host, 0) + 'h8, line)));
      end
      started = cycle;
      do begin
        repeat (16) @(posedge vif.clk);
        unanswered = 0;
        foreach (txns[i]) if (!txns[i].done && !txns[i].abandoned) unanswered++;
      end while (unanswered > 0 && cycle - started < 10_000);
      model.bump("directed checks");
      if (unanswered > 0) begin
        model.error($sformatf("link granting %0d NDR and %0d DRS credits: %0d of %0d requests unanswered after %0d cycles, with %0d bursts in memory",
                              configs[index], configs[index + 1], unanswered, txns.size(),
                              cycle - started, bursts_in_memory()));
        regrant_links(16, 16, 8);
        wait_list(txns, 20_000);
      end else begin
        $display("cycle %0d: link granting %0d NDR and %0d DRS credits: every request answered",
                 cycle, configs[index], configs[index + 1]);
      end
    end
    txns.delete();

    // Few link credits, granted with long random gaps, under random traffic
    regrant_links(credits, credits, credits);
    for (int host = 0; host < num_hosts; host++) begin
      host_ctl[host].withhold_per_mille = withhold;
      host_ctl[host].withhold_max = 300;
      gens[host].bad_opcode_per_mille = 30;
      gens[host].decode_per_mille = 60;
      gens[host].access_per_mille = 60;
      gens[host].read_percent = 55;
      host_ctl[host].ready_percent = int'(rng.range(30, 100));
      host_ctl[host].credit_gap_percent = int'(rng.range(20, 70));
      host_ctl[host].dup_requests = 1;
      host_ctl[host].overrun_requests = 1;
    end
    mem_ctl.ar_ready_percent = 30;
    mem_ctl.aw_ready_percent = 30;
    mem_ctl.w_ready_percent = 50;
    mem_ctl.gap_percent = 50;
    drain_logs = 1'b1;
    run_traffic(150, 2_000_000);
    expect_credits_home("after starved link credits");

    // Memory stalled: REQ and RWD credits run dry, then all come back
    mem_ctl.ar_ready_percent = 0;
    mem_ctl.aw_ready_percent = 0;
    mem_ctl.w_ready_percent = 0;
    for (int host = 0; host < num_hosts; host++) begin
      host_ctl[host].withhold_per_mille = 0;
      host_ctl[host].ready_percent = 100;
      for (int index = 0; index < 64; index++)
        txns.push_back(queue(host, 1'b0, REQ_RDNC, line_addr(hpa_block(host, 0), index)));
      for (int index = 0; index < 16; index++)
        txns.push_back(queue(host, 1'b1, RWD_WRNC, line_addr(hpa_block(host, 0), 64 + index),
                             rng.line()));
    end
    req_dry = 0;
    rwd_dry = 0;
    started = cycle;
    while (cycle - started < 3000) begin
      @(posedge vif.clk);
      for (int host = 0; host < num_hosts; host++) begin
        if (host_ctl[host].req_credits == 0 && host_ctl[host].req_queue.size() > 0) req_dry |= 1 << host;
        if (host_ctl[host].rwd_credits == 0 && host_ctl[host].rwd_queue.size() > 0) rwd_dry |= 1 << host;
      end
    end
    $display("cycle %0d: memory stalled, REQ credits ran out on hosts 0x%0h, RWD credits on 0x%0h",
             cycle, req_dry, rwd_dry);
    model.bump("directed checks");
    if (req_dry == 0 || rwd_dry == 0)
      model.error("with memory stalled no host ran out of REQ or RWD credits, so the test did not exhaust them");
    mem_ctl.noisy();
    wait_list(txns, 100_000);
    txns.delete();
    expect_credits_home("after the memory stall");

    // Responses withheld by host 0's link for 3,000 cycles, then released
    host_ctl[0].withhold_per_mille = 1000;
    host_ctl[0].withhold_max = 50;
    for (int index = 0; index < 40; index++) begin
      txns.push_back(queue(0, 1'b0, REQ_RDS, line_addr(hpa_block(0, 0), index)));
      txns.push_back(queue(0, 1'b1, RWD_WRNC, line_addr(hpa_block(0, 0), 100 + index), rng.line()));
      txns.push_back(queue(0, 1'b0, REQ_RDNC, line_addr(hpa_block(0, 3), index)));
    end
    start_hosts(1, num_hosts - 1);
    repeat (3000) @(posedge vif.clk);
    model.bump("directed checks");
    if (host_ctl[0].outstanding.size() == 0)
      model.error("host 0 has nothing outstanding while its link withholds every credit");
    host_ctl[0].withhold_per_mille = 3;
    host_ctl[0].withhold_max = 100;
    wait_list(txns, 100_000);
    stop_generators();
    wait_idle(100_000);
    expect_credits_home("after link credits withheld");
    expect_device_empty("after credit exhaustion");
    check_logs();
  endtask

  // Random traffic while each link holds one credit per channel from the global reset on
  task test_edge_credit_single();
    int withhold;
    required = '{"read data checked", "write completions checked", "refusals checked",
                 "credit returns checked", "idle load classes checked"};
    min_transactions = num_hosts * 150;
    if (!$value$plusargs("link_withhold=%d", withhold)) withhold = 20;
    for (int host = 0; host < num_hosts; host++) begin
      host_ctl[host].link_ndr_credits = 1;
      host_ctl[host].link_drs_credits = 1;
      host_ctl[host].link_bisnp_credits = 1;
      host_ctl[host].withhold_per_mille = withhold;
      host_ctl[host].withhold_max = 300;
    end
    setup_private(1, 1'b1, WAYS_1, 0, 1'b1, 64);
    for (int host = 0; host < num_hosts; host++) begin
      gens[host].bad_opcode_per_mille = 30;
      gens[host].decode_per_mille = 60;
      gens[host].access_per_mille = 60;
      gens[host].read_percent = 55;
      host_ctl[host].ready_percent = int'(rng.range(30, 100));
      host_ctl[host].credit_gap_percent = int'(rng.range(20, 70));
      host_ctl[host].dup_requests = 1;
      host_ctl[host].overrun_requests = 1;
    end
    mem_ctl.ar_ready_percent = 30;
    mem_ctl.aw_ready_percent = 30;
    mem_ctl.w_ready_percent = 50;
    mem_ctl.gap_percent = 50;
    drain_logs = 1'b1;
    run_traffic(150, 2_000_000);
    for (int host = 0; host < num_hosts; host++) host_ctl[host].withhold_per_mille = 0;
    expect_credits_home("after traffic on single link credits");
    expect_device_empty("after traffic on single link credits");
    check_logs();
  endtask

  // Each link grants one credit per device-to-host channel in the first cycle the interface allows
  task test_edge_credit_first_cycle();
    string names[3] = '{"NDR", "DRS", "BISNP"};
    for (int host = 0; host < num_hosts; host++) begin
      host_ctl[host].link_ndr_credits = 1;
      host_ctl[host].link_drs_credits = 1;
      host_ctl[host].link_bisnp_credits = 1;
      host_ctl[host].credit_gap_percent = 0;
      host_ctl[host].withhold_per_mille = 0;
    end

    // Check the first grant of every channel against the port's first REQ credit
    wait_init();
    repeat (20) @(posedge vif.clk);
    for (int host = 0; host < num_hosts; host++) begin
      for (int channel = 0; channel < 3; channel++) begin
        model.bump("first-cycle link grants checked");
        if (host_ctl[host].link_open_cycle < 0
            || host_ctl[host].link_first_grant[channel] != host_ctl[host].link_open_cycle)
          model.error($sformatf("host %0d: first %0s link credit at cycle %0d, first REQ credit at cycle %0d",
                                host, names[channel], host_ctl[host].link_first_grant[channel],
                                host_ctl[host].link_open_cycle));
      end
    end
    $display("cycle %0d: every link granted NDR, DRS and BISNP in the cycle after the first REQ credit (host 0 at cycle %0d)",
             cycle, host_ctl[0].link_open_cycle + 1);

    // Run coherent traffic on those single credits, so a lost credit stops a channel
    test_coherent_random();
    for (int host = 0; host < num_hosts; host++) begin
      host_ctl[host].withhold_per_mille = 0;
      host_ctl[host].credit_gap_percent = 0;
    end
    required.push_back("first-cycle link grants checked");
    required.push_back("credit returns checked");
    expect_credits_home("after coherent traffic on first-cycle link credits");
  endtask

  // Random coherent traffic while the link grants two NDR and DRS credits and one BISNP credit
  task test_edge_credit_coherent();
    int credits;
    int bisnp_credits;
    if (!$value$plusargs("link_credits=%d", credits)) credits = 2;
    if (!$value$plusargs("link_bisnp=%d", bisnp_credits)) bisnp_credits = 1;
    for (int host = 0; host < num_hosts; host++) begin
      host_ctl[host].link_ndr_credits = credits;
      host_ctl[host].link_drs_credits = credits;
      host_ctl[host].link_bisnp_credits = bisnp_credits;
      host_ctl[host].withhold_per_mille = 10;
      host_ctl[host].withhold_max = 200;
    end
    test_coherent_random();
    required.push_back("credit returns checked");
    expect_credits_home("after coherent traffic");
  endtask

  // One message of an error-table row; want is the outcome the table gives
  function slv_model_txn error_kind(int host, bit rwd, int kind, output int want);
    longint offset;
    offset = longint'(rng.below(16));
    if (!rwd) begin
      case (kind)
        0: begin
          want = WANT_DRS;
          return queue(host, 1'b0, int'(rng.below(2)), ras_line(host, 32 + offset));
        end
        1: begin
          want = int'(STATUS_DECODE_ERR);
          return queue(host, 1'b0, int'(rng.below(3)), line_addr(hpa_block(host, 0) + 1, offset));
        end
        2: begin
          want = int'(STATUS_ACCESS_ERR);
          return queue(host, 1'b0, int'(rng.below(3)), line_addr(hpa_block(host, 2), offset));
        end
        3: begin
          want = int'(STATUS_OPCODE_ERR);
          return queue(host, 1'b0, int'(rng.range(3, 7)),
                       line_addr(hpa_block(host, rng.percent(50) ? 2 : 1), offset));
        end
        4: begin
          want = WANT_POISON;
          return queue(host, 1'b0, int'(rng.below(2)), ras_line(host, 9));
        end
        default: begin
          want = int'(STATUS_DECODE_ERR);
          return queue(host, 1'b0, REQ_RDNC, line_addr(hpa_block(host, 0), 0) - 1);
        end
      endcase
    end
    case (kind)
      0: begin
        want = int'(STATUS_OK);
        return queue(host, 1'b1, RWD_WRNC, ras_line(host, 32 + offset), rng.line());
      end
      1: begin
        want = int'(STATUS_DECODE_ERR);
        return queue(host, 1'b1, RWD_WRNC, line_addr(hpa_block(host, 0) + 1, offset), rng.line());
      end
      2: begin
        want = int'(STATUS_ACCESS_ERR);
        return queue(host, 1'b1, int'(rng.below(2)), line_addr(hpa_block(host, 2), offset),
                     rng.line());
      end
      3: begin
        want = int'(STATUS_OPCODE_ERR);
        return queue(host, 1'b1, int'(rng.range(2, 7)), ras_line(host, 32 + offset), rng.line(),
                     2'(rng.below(4)));
      end
      4: begin
        // Host 1 owns the shared-coherent block, host 0 reaches no block there
        want = int'(host == 1 ? STATUS_ACCESS_ERR : STATUS_DECODE_ERR);
        return queue(host, 1'b1, RWD_WRNC, line_addr(hpa_block(host, 3), offset), rng.line());
      end
      5: begin
        want = int'(STATUS_WRITE_ERR);
        return queue(host, 1'b1, RWD_WRNC, ras_line(host, 10 + 2 * host), rng.line(),
                     2'(rng.below(4)));
      end
      default: begin
        want = int'(STATUS_OK);
        return queue(host, 1'b1, RWD_WRNC, ras_line(host, 48 + 8 * host + offset % 8), rng.line(),
                     2'(rng.range(1, 3)));
      end
    endcase
  endfunction

  // Every row of the error table alone, in pairs in one cycle, then back to back
  task test_edge_error_rows();
    int result;
    int port;
    longint channel_addr;
    int want;
    int wants[$];
    slv_model_txn txn;
    slv_model_txn txns[$];
    slv_model_txn base[$];
    slv_model_txn dups[$];
    slv_model_txn fills[$];
    int coherent_block;
    int top_block;
    required = '{"read data checked", "write completions checked", "refusals checked",
                 "poisoned reads checked", "directed checks", "error record fields checked",
                 "credit returns checked"};
    min_transactions = 300;
    setup_ras(1'b0, 16);
    coherent_block = free_block + 12;
    top_block = free_block + 4;

    // Host 0: range 2 onto host 1's block, range 3 at the top of the HPA space.
    // Host 1: range 2 onto a free block, range 3 onto a shared-coherent block of its own.
    set_range(0, 2, 1'b1, hpa_block(0, 2), hpa_block(0, 2), host_first_block[1], result);
    set_range(0, 3, 1'b1, hpa_top, hpa_top, top_block, result);
    add_block(top_block, 8'b01);
    set_range(1, 2, 1'b1, hpa_block(1, 2), hpa_block(1, 2), free_block + 9, result);
    set_range(1, 3, 1'b1, hpa_block(1, 3), hpa_block(1, 3), coherent_block, result);
    fm_command(CMD_ADD, coherent_block, 8'b10, 1'b1, WAYS_1, 0, result);
    poison_in_memory(9, port, channel_addr);
    for (int offset = 10; offset <= 12; offset += 2) begin
      model.map.to_channel(ras_device_line(offset), port, channel_addr);
      model.inject_write_error(port, channel_addr);
    end
    for (int host = 0; host < num_hosts; host++) host_ctl[host].quiet();

    // Range edges: first and last line decode, the lines either side do not
    for (int host = 0; host < 2; host++) begin
      txns.delete();
      txns.push_back(queue(host, 1'b0, REQ_RDNC, line_addr(hpa_block(host, 0), 0)));
      txns.push_back(queue(host, 1'b0, REQ_RDS, line_addr(hpa_block(host, 0), (1 << lines_shift) - 1)));
      txns.push_back(queue(host, 1'b0, REQ_RDE, line_addr(hpa_block(host, 0), 0) - 1));
      txns.push_back(queue(host, 1'b0, REQ_RDNC, line_addr(hpa_block(host, 0) + 1, 0)));
      txns.push_back(queue(host, 1'b1, RWD_WRNC, line_addr(hpa_block(host, 0), 0) - 1, rng.line()));
      txns.push_back(queue(host, 1'b1, RWD_WRBACK, line_addr(hpa_block(host, 0) + 1, 0), rng.line()));
      wait_list(txns, 20_000);
      expect_clean(txns[0], "first line of a range");
      expect_clean(txns[1], "last line of a range");
      for (int i = 2; i < 6; i++) expect_status(txns[i], STATUS_DECODE_ERR, "line next to a range");
    end
    txns.delete();
    txns.push_back(queue(0, 1'b1, RWD_WRNC, line_addr(hpa_top, (1 << lines_shift) - 1), rng.line()));
    txns.push_back(queue(0, 1'b0, REQ_RDNC, line_addr(hpa_top, (1 << lines_shift) - 1)));
    txns.push_back(queue(0, 1'b0, REQ_RDNC, line_addr(hpa_top - 1, (1 << lines_shift) - 1)));
    txns.push_back(queue(1, 1'b0, REQ_RDNC, line_addr(hpa_top, 0)));
    wait_list(txns, 20_000);
    expect_status(txns[0], STATUS_OK, "write of the last line of the HPA space");
    expect_clean(txns[1], "read of the last line of the HPA space");
    expect_status(txns[2], STATUS_DECODE_ERR, "line below a range at the top of the HPA space");
    expect_status(txns[3], STATUS_DECODE_ERR, "top line of the HPA space of another host");

    // Shared-coherent block of host 1: WrNC and an illegal WrBack refused, RdS served
    do_request(1, 1'b1, RWD_WRNC, line_addr(hpa_block(1, 3), 5), rng.line(), txn);
    expect_status(txn, STATUS_ACCESS_ERR, "WrNC to a shared-coherent block");
    do_request(1, 1'b1, RWD_WRBACK, line_addr(hpa_block(1, 3), 6), rng.line(), txn);
    expect_status(txn, STATUS_ACCESS_ERR, "WrBack of a line the host does not own");
    do_request(1, 1'b0, REQ_RDS, line_addr(hpa_block(1, 3), 6), '0, txn);
    expect_data(txn, '0, "RdS of a shared-coherent line after refused writes");

    // Each row alone, on both hosts and both memory error responses
    for (int round = 0; round < 2; round++) begin
      mem_ctl.error_resp = round ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
      for (int host = 0; host < 2; host++) begin
        for (int kind = 0; kind < REQ_KINDS; kind++) begin
          txn = error_kind(host, 1'b0, kind, want);
          wait_txn(txn, 20_000);
          expect_outcome(txn, want, $sformatf("REQ error row %0d alone", kind));
        end
        for (int kind = 0; kind < RWD_KINDS; kind++) begin
          txn = error_kind(host, 1'b1, kind, want);
          wait_txn(txn, 20_000);
          expect_outcome(txn, want, $sformatf("RWD error row %0d alone", kind));
        end
        drain_events();
        drain_records();
      end
    end
    mem_ctl.error_resp = AXI_RESP_SLVERR;
    $display("cycle %0d: every error row alone done", cycle);

    // Every REQ row beside every RWD row, offered in the same cycle on both hosts
    for (int req_kind = 0; req_kind < REQ_KINDS; req_kind++) begin
      for (int rwd_kind = 0; rwd_kind < RWD_KINDS; rwd_kind++) begin
        txns.delete();
        wants.delete();
        for (int host = 0; host < 2; host++) begin
          txns.push_back(error_kind(host, 1'b0, req_kind, want));
          wants.push_back(want);
          txns.push_back(error_kind(host, 1'b1, rwd_kind, want));
          wants.push_back(want);
        end
        wait_list(txns, 20_000);
        foreach (txns[i])
          expect_outcome(txns[i], wants[i], $sformatf("rows %0d and %0d together", req_kind, rwd_kind));
        drain_events();
        drain_records();
      end
    end
    $display("cycle %0d: error rows in pairs done", cycle);

    // Back to back: every row in random order in consecutive cycles on both hosts
    for (int round = 0; round < 4; round++) begin
      txns.delete();
      wants.delete();
      for (int index = 0; index < 24; index++) begin
        for (int host = 0; host < 2; host++) begin
          txns.push_back(error_kind(host, 1'b0, (index * 5 + round + host) % REQ_KINDS, want));
          wants.push_back(want);
          if (index % 2 == 0) begin
            txns.push_back(error_kind(host, 1'b1, (index * 3 + round + host) % RWD_KINDS, want));
            wants.push_back(want);
          end
        end
      end
      wait_list(txns, 50_000);
      foreach (txns[i]) expect_outcome(txns[i], wants[i], "error rows back to back");
      drain_events();
      drain_records();
    end
    $display("cycle %0d: error rows back to back done", cycle);

    // Protocol errors of every host at once: duplicates behind held requests, bad BIRSPs
    for (int burst = 0; burst < 2; burst++) begin
      base.delete();
      dups.delete();
      for (int host = 0; host < num_hosts; host++) begin
        host_ctl[host].drs_ready_percent = 0;
        host_ctl[host].ndr_ready_percent = 0;
        base.push_back(queue(host, 1'b0, REQ_RDNC, line_addr(hpa_block(host, 0), 8 + burst)));
        base.push_back(queue(host, 1'b1, RWD_WRNC, line_addr(hpa_block(host, 0), 10 + burst),
                             rng.line()));
      end
      wait_issued(base, 5_000, "held requests");
      for (int host = 0; host < num_hosts; host++) begin
        txn = queue(host, burst[0], burst ? RWD_WRNC : REQ_RDNC, line_addr(hpa_block(host, 0), 20),
                    rng.line());
        txn.want_tag = int'(base[2 * host].tag);
        txn.dup = 1'b1;
        dups.push_back(txn);
        if (burst == 0) begin
          host_ctl[host].biack_ready.push_back(host[0] ? 'h7F : 'h1F - host);
          bad_birsp_sent[host]++;
          want_host(ERR_PROTOCOL, host, host[0] ? 'h7F : 'h1F - host);
        end else begin
          txn = queue(host, 1'b0, REQ_RDS, line_addr(hpa_block(host, 0), 21));
          txn.want_tag = int'(base[2 * host + 1].tag);
          txn.dup = 1'b1;
          dups.push_back(txn);
        end
      end
      wait_issued(dups, 20_000, "duplicates");
      foreach (dups[i]) begin
        model.bump("directed checks");
        if (!dups[i].dup) model.error($sformatf("%0s was not sent as a duplicate", dups[i].describe()));
        else want_host(ERR_PROTOCOL, dups[i].host, int'(dups[i].tag));
      end
      repeat (200) @(posedge vif.clk);
      for (int host = 0; host < num_hosts; host++) begin
        host_ctl[host].drs_ready_percent = -1;
        host_ctl[host].ndr_ready_percent = -1;
      end
      wait_list(base, 20_000);
      repeat (200) @(posedge vif.clk);
      foreach (dups[i]) begin
        model.bump("directed checks");
        if (dups[i].done) model.error($sformatf("duplicate %0s was answered", dups[i].describe()));
      end
      drain_events();
      drain_records();
    end

    // Overruns on REQ and RWD of hosts 0 and 1 at once, behind a throttle
    for (int host = 0; host < 2; host++) begin
      set_qos(host, 1, 16, 1, 0, 0);
      host_ctl[host].overrun_requests = 1;
      host_ctl[host].rwd_overrun_requests = 1;
      for (int index = 0; index < 40; index++)
        fills.push_back(queue(host, 1'b0, REQ_RDNC, ras_line(host, 32 + index % 16)));
      for (int index = 0; index < 24; index++)
        fills.push_back(queue(host, 1'b1, RWD_WRNC, ras_line(host, 32 + index % 16), rng.line()));
    end
    wait_issued(fills, 100_000, "throttled requests");
    for (int host = 0; host < 2; host++) set_qos(host, 1, 0, 16, 0, 0);
    wait_list(fills, 50_000);
    foreach (fills[i]) if (fills[i].overrun) want_host(ERR_PROTOCOL, fills[i].host, int'(fills[i].tag));
    model.bump("directed checks");
    if (sum_hosts("overruns") != 4)
      model.error($sformatf("%0d messages went out without a credit, the test needs 4", sum_hosts("overruns")));
    wait_idle(50_000);
    note_all();
    expect_credits_home("after the error rows");
    check_ras_logs(0);
  endtask

  // Reset a port and wait for its end
  task port_reset(input int host, input bit by_register, input string stage);
    bit [31:0] word;
    longint started;
    $display("cycle %0d: port reset of host %0d %0s, %0d tags outstanding, %0d REQ and %0d RWD queued",
             cycle, host, stage, host_ctl[host].outstanding.size(), host_ctl[host].req_queue.size(),
             host_ctl[host].rwd_queue.size());
    if (by_register) begin
      reg_write(REG_PORT_RESET, 32'(1 << host));
    end else begin
      vif.port_reset_req[host] <= 1'b1;
      @(posedge vif.clk);
      @(posedge vif.clk);
      model.bump("directed checks");
      if (!vif.port_reset_active[host])
        model.error($sformatf("%0s: port reset active did not rise the cycle after the request", stage));
    end
    repeat (30) @(posedge vif.clk);
    reg_read(REG_PORT_RESET_ACTIVE, word);
    model.bump("directed checks");
    if (!word[host]) model.error($sformatf("%0s: PORT_RESET_ACTIVE bit %0d clear during the reset", stage, host));
  endtask

  // A port reset with requests at each stage while the other hosts run
  task test_edge_port_reset_stages();
    slv_model_txn txns[$];
    slv_model_txn txn;
    int answered_before[MAX_HOSTS];
    int cuts;
    string stage;
    required = '{"read data checked", "write completions checked", "requests abandoned",
                 "directed checks", "credit returns checked", "idle load classes checked",
                 "DRS line cut between its beats"};
    min_transactions = 2_000;
    setup_private(1, 1'b0, (num_mports >= 4) ? WAYS_4 : WAYS_2, 0, 1'b0, 128);
    start_hosts(1, num_hosts - 1);
    host_ctl[0].keep_finished = 1'b0;
    repeat (500) @(posedge vif.clk);
    cuts = 0;
    for (int step = 0; step < 10 && !(step >= 6 && cuts > 0); step++) begin
      int kind;
      bit by_register;
      kind = step < 6 ? step : 5;
      by_register = step[0];
      txns.delete();
      case (kind)
        0: begin
          stage = "with requests waiting for a grant";
          set_qos(0, 1, 1, 1, 0, 0);
          for (int index = 0; index < 16; index++)
            txns.push_back(queue(0, 1'b0, REQ_RDNC, line_addr(hpa_block(0, 0), index)));
          for (int index = 0; index < 6; index++)
            txns.push_back(queue(0, 1'b1, RWD_WRNC, line_addr(hpa_block(0, 0), 16 + index), rng.line()));
          repeat (400) @(posedge vif.clk);
        end
        1: begin
          stage = "with requests in the tracker and memory refusing addresses";
          mem_ctl.ar_ready_percent = 0;
          mem_ctl.aw_ready_percent = 0;
          for (int index = 0; index < 16; index++)
            txns.push_back(queue(0, 1'b0, REQ_RDS, line_addr(hpa_block(0, 0), 32 + index)));
          for (int index = 0; index < 6; index++)
            txns.push_back(queue(0, 1'b1, RWD_WRNC, line_addr(hpa_block(0, 0), 48 + index), rng.line()));
          repeat (200) @(posedge vif.clk);
        end
        2: begin
          stage = "with bursts in memory";
          mem_ctl.latency = 600;
          for (int index = 0; index < 24; index++)
            txns.push_back(queue(0, 1'b0, REQ_RDNC, line_addr(hpa_block(0, 0), 64 + index)));
          for (int index = 0; index < 8; index++)
            txns.push_back(queue(0, 1'b1, RWD_WRNC, line_addr(hpa_block(0, 0), 88 + index), rng.line()));
          wait_issued(txns, 5_000, "reads and writes for memory");
          repeat (150) @(posedge vif.clk);
        end
        3: begin
          stage = "with DRS lines waiting for a link credit";
          host_ctl[0].withhold_per_mille = 1000;
          host_ctl[0].withhold_max = 50;
          for (int index = 0; index < 40; index++)
            txns.push_back(queue(0, 1'b0, REQ_RDNC, line_addr(hpa_block(0, 0), 100 + index)));
          repeat (800) @(posedge vif.clk);
        end
        4: begin
          stage = "with NDRs waiting for a link credit";
          host_ctl[0].withhold_per_mille = 1000;
          host_ctl[0].withhold_max = 50;
          for (int index = 0; index < 24; index++) begin
            txns.push_back(queue(0, 1'b1, RWD_WRNC, line_addr(hpa_block(0, 0), 140 + index), rng.line()));
            txns.push_back(queue(0, 1'b0, REQ_RDNC, line_addr(hpa_block(0, 3), index)));
          end
          repeat (800) @(posedge vif.clk);
        end
        default: begin
          slv_tb_host_ctl ctl;
          longint started;
          stage = "between the two beats of a DRS line";
          host_ctl[0].drs_ready_percent = 10;
          for (int index = 0; index < 30; index++)
            txns.push_back(queue(0, 1'b0, REQ_RDNC, line_addr(hpa_block(0, 0), 200 + index)));
          ctl = host_ctl[0];
          txn = null;
          started = cycle;
          while (txn == null && cycle - started < 5_000) begin
            @(posedge vif.clk);
            foreach (ctl.outstanding[tag])
              if (ctl.outstanding[tag].first_beat_cycle >= cycle - 1) txn = ctl.outstanding[tag];
          end
          by_register = 1'b0;
        end
      endcase
      for (int host = 1; host < num_hosts; host++) answered_before[host] = answered(host);
      port_reset(0, by_register, stage);

      // Undo the stall inside the reset
      set_qos(0, 1, 0, 16, 0, 0);
      mem_ctl.noisy();
      mem_ctl.latency = 80;
      host_ctl[0].withhold_per_mille = 3;
      host_ctl[0].withhold_max = 100;
      host_ctl[0].drs_ready_percent = -1;
      port_release(0, by_register, stage);
      if (kind == 5 && txn != null && txn.abandoned && !txn.done) begin
        cuts++;
        model.bump("DRS line cut between its beats");
      end
      for (int host = 1; host < num_hosts; host++) begin
        model.bump("directed checks");
        if (answered(host) == answered_before[host])
          model.error($sformatf("%0s: host %0d completed nothing during host 0's port reset", stage, host));
      end

      // Queued requests go out after the reset, and the port works at full credit
      wait_list(txns, 100_000);
      while (!host_ctl[0].idle()) @(posedge vif.clk);
      expect_credits_home_one(0, stage);
      begin
        slv_line_t data;
        data = rng.line();
        do_request(0, 1'b1, RWD_WRNC, line_addr(hpa_block(0, 0), 300 + step), data, txn);
        do_request(0, 1'b0, REQ_RDNC, line_addr(hpa_block(0, 0), 300 + step), '0, txn);
        expect_data(txn, data, {"write and read after a port reset ", stage});
      end
      drain_events();
    end

    // Both reset sources: the port leaves reset only once both requests are low
    stage = "from the link and PORT_RESET together";
    for (int index = 0; index < 20; index++)
      txns.push_back(queue(0, index % 2, index % 2 ? RWD_WRNC : REQ_RDNC,
                           line_addr(hpa_block(0, 0), 400 + index), rng.line()));
    port_reset(0, 1'b0, stage);
    reg_write(REG_PORT_RESET, 32'h1);
    vif.port_reset_req[0] <= 1'b0;
    repeat (400) @(posedge vif.clk);
    model.bump("directed checks");
    if (!vif.port_reset_active[0])
      model.error("port reset ended while PORT_RESET still requested it");
    port_release(0, 1'b1, stage);
    wait_list(txns, 100_000);
    stop_generators();
    wait_idle(100_000);
    expect_credits_home("after the port resets");
    expect_device_empty("after the port resets");
    check_logs();
  endtask

  task expect_credits_home_one(input int host, input string what);
    repeat (40) @(posedge vif.clk);
    model.bump("credit returns checked");
    if (host_ctl[host].req_credits != REQ_CREDITS || host_ctl[host].rwd_credits != RWD_CREDITS
        || host_ctl[host].birsp_credits != BIRSP_CREDITS)
      model.error($sformatf("%0s: host %0d holds %0d REQ, %0d RWD and %0d BIRSP credits after the reset",
                            what, host, host_ctl[host].req_credits, host_ctl[host].rwd_credits,
                            host_ctl[host].birsp_credits));
  endtask

  // Memory responses in every order and timing AXI allows, with errors on each beat
  task test_edge_axi_order(input bit r_gaps);
    int port;
    longint channel_addr;
    slv_model_txn txn;
    slv_model_txn txns[$];
    slv_tb_private_gen hot[2];
    required = '{"read data checked", "write completions checked", "poisoned reads checked",
                 "memory reads matched", "memory writes matched", "directed checks",
                 "error record fields checked"};
    min_transactions = 1_000;
    setup_ras(1'b0, 32);
    if (r_gaps) mem_ctl.r_gap_percent = 50;
    poison_in_memory(9, port, channel_addr);
    model.map.to_channel(ras_device_line(10), port, channel_addr);
    model.inject_write_error(port, channel_addr);
    for (int host = 0; host < 2; host++) begin
      hot[host] = new(seed + 91, host);
      for (int offset = 16; offset < 48; offset++) hot[host].good_lines.push_back(ras_line(host, offset));
      gens[host] = hot[host];
    end

    for (int phase = 0; phase < 4; phase++) begin
      case (phase)
        0: begin
          mem_ctl.in_order = 1'b1;
          mem_ctl.quiet();
          mem_ctl.latency = 2;
        end
        1: begin
          mem_ctl.in_order = 1'b0;
          mem_ctl.noisy();
          mem_ctl.latency = 200;
          mem_ctl.gap_percent = 90;
        end
        2: begin
          mem_ctl.quiet();
          mem_ctl.latency = 6;
          mem_ctl.ar_ready_percent = 20;
          mem_ctl.aw_ready_percent = 90;
          mem_ctl.w_ready_percent = 20;
        end
        default: begin
          mem_ctl.noisy();
          mem_ctl.latency = 40;
        end
      endcase
      if (r_gaps) mem_ctl.r_gap_percent = 50;
      $display("cycle %0d: memory phase %0d, latency %0d, %0s", cycle, phase, mem_ctl.latency,
               mem_ctl.in_order ? "in order" : "any order");

      // Failing reads with the error on beat 0, beat 1 or both, and failing writes, among clean ones
      for (int beats = 1; beats <= 3; beats++) begin
        for (int resp = 0; resp < 2; resp++) begin
          mem_ctl.error_beats = beats;
          mem_ctl.error_resp = resp ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
          txns.delete();
          for (int host = 0; host < 2; host++) begin
            txns.push_back(queue(host, 1'b0, int'(rng.below(3)), ras_line(host, 9)));
            txns.push_back(queue(host, 1'b0, REQ_RDNC, ras_line(host, 8)));
            txns.push_back(queue(host, 1'b1, RWD_WRNC, ras_line(host, 10), rng.line()));
            txns.push_back(queue(host, 1'b0, REQ_RDS, ras_line(host, 9)));
            txns.push_back(queue(host, 1'b1, RWD_WRNC, ras_line(host, 11 + host), rng.line()));
          end
          wait_list(txns, 50_000);
          for (int host = 0; host < 2; host++) begin
            expect_poison(txns[host * 5], $sformatf("read with an error on beats 0b%0b", beats));
            expect_clean(txns[host * 5 + 1], "clean neighbour of a failing line");
            expect_status(txns[host * 5 + 2], STATUS_WRITE_ERR, "write answered with an error");
            expect_poison(txns[host * 5 + 3], $sformatf("second read with an error on beats 0b%0b", beats));
            expect_status(txns[host * 5 + 4], STATUS_OK, "clean write beside failing ones");
          end
          drain_events();
          drain_records();
        end
      end
      mem_ctl.error_beats = 0;
      mem_ctl.error_resp = AXI_RESP_SLVERR;

      // Random traffic in this memory timing
      run_traffic(120, 1_000_000);
    end
    mem_ctl.r_gap_percent = 0;
    note_all();
    check_ras_logs(0);
  endtask

  // Lines on both sides of every granule edge at the start and end of each block of a group
  task test_edge_interleave_edges();
    int result;
    int group;
    int modes;
    slv_line_t written[longint];
    slv_model_txn txns[$];
    required = '{"read data checked", "write completions checked", "memory writes matched",
                 "memory reads matched", "directed checks", "command results checked"};
    modes = num_mports >= 4 ? 3 : 2;
    min_transactions = ((modes - 1) * (GRANULE_MAX + 1) + 1) * 40;
    setup_private(1, 1'b0, WAYS_1, 0, 1'b0, 16);
    group = 1000;
    set_range(0, 1, 1'b1, hpa_block(0, 1), hpa_block(0, 1) + num_mports - 1, group, result);
    for (int mode = 0; mode < modes; mode++) begin
      // One way maps a whole block to one channel, so its granule changes nothing
      for (int granule = 0; granule <= (mode == 0 ? 0 : GRANULE_MAX); granule++) begin
        int granule_lines;
        int lines;
        granule_lines = 4 << granule;
        lines = 1 << lines_shift;
        for (int block = group; block < group + num_mports; block++)
          if (model.blocks.state[block] != BLOCK_FREE) fm_command(CMD_RELEASE, block, '0, 1'b0, WAYS_1, 0, result);
        fm_command(CMD_SET_INTERLEAVE, group, '0, 1'b0, ways_e'(mode), granule, result);
        model.bump("directed checks");
        if (result != CMD_DONE) model.error($sformatf("SET_INTERLEAVE of a free group gave %0d", result));
        for (int block = group; block < group + num_mports; block++) add_block(block, 8'b1);

        // Write both sides of three granule edges at each end of every block, then read them
        written.delete();
        txns.delete();
        for (int block = 0; block < num_mports; block++) begin
          int offsets[$];
          for (int edge_index = 0; edge_index < 3; edge_index++) begin
            offsets.push_back(edge_index * granule_lines);
            offsets.push_back(edge_index * granule_lines + granule_lines - 1);
            offsets.push_back(lines - (edge_index + 1) * granule_lines);
            offsets.push_back(lines - (edge_index + 1) * granule_lines + granule_lines - 1);
          end
          foreach (offsets[i]) begin
            longint addr;
            slv_line_t data;
            addr = line_addr(hpa_block(0, 1) + block, offsets[i]);
            data = rng.line();
            written[addr] = data;
            txns.push_back(queue(0, 1'b1, RWD_WRNC, addr, data));
          end
        end
        wait_list(txns, 50_000);
        foreach (txns[i]) expect_status(txns[i], STATUS_OK, "write at a granule edge");
        txns.delete();
        foreach (written[addr]) txns.push_back(queue(0, 1'b0, REQ_RDNC, addr));
        wait_list(txns, 50_000);
        foreach (txns[i])
          expect_data(txns[i], written[longint'(txns[i].addr)],
                      $sformatf("read at a granule edge, %0d ways, granule %0d B",
                                model.blocks.ways_count(ways_e'(mode)), 256 << granule));
      end
    end
    sent_all.delete();
    check_logs();
  endtask

  // A tag reused in the cycle after every kind of response, on REQ and on RWD
  task test_edge_tag_reuse_errors();
    int result;
    int port;
    longint channel_addr;
    int want;
    slv_model_txn first;
    slv_model_txn second;
    required = '{"read data checked", "write completions checked", "refusals checked",
                 "poisoned reads checked", "directed checks", "error record fields checked"};
    min_transactions = 40;
    setup_ras(1'b0, 16);
    set_range(0, 2, 1'b1, hpa_block(0, 2), hpa_block(0, 2), host_first_block[1], result);
    poison_in_memory(9, port, channel_addr);
    model.map.to_channel(ras_device_line(10), port, channel_addr);
    model.inject_write_error(port, channel_addr);
    host_ctl[0].quiet();
    for (int round = 0; round < 2 * (REQ_KINDS - 1 + RWD_KINDS - 1); round++) begin
      bit first_rwd;
      int kind;
      int tag;
      bit second_rwd;
      int index;
      index = round / 2;
      first_rwd = index >= REQ_KINDS - 1;
      kind = first_rwd ? index - (REQ_KINDS - 1) : index;
      second_rwd = round[0];
      tag = (3 + 9 * round) % NUM_TAGS;

      // Hold the answer until the reuse is queued, then let it go
      host_ctl[0].ndr_ready_percent = 0;
      host_ctl[0].drs_ready_percent = 0;
      first = error_kind(0, first_rwd, kind, want);
      first.want_tag = tag;
      while (!first.issued) @(posedge vif.clk);
      second = queue(0, second_rwd, second_rwd ? RWD_WRNC : REQ_RDNC, ras_line(0, 40 + round % 8),
                     rng.line());
      second.want_tag = tag;
      repeat (120) @(posedge vif.clk);
      host_ctl[0].ndr_ready_percent = 100;
      host_ctl[0].drs_ready_percent = 100;
      wait_txn(first, 20_000);
      wait_txn(second, 20_000);
      expect_outcome(first, want, $sformatf("%0s row %0d before a tag reuse", first_rwd ? "RWD" : "REQ", kind));
      model.bump("directed checks");
      if (second.issue_cycle != first.resp_cycle + 1)
        model.error($sformatf("tag %0d: %0s row %0d answered at cycle %0d, reuse on %0s transferred at cycle %0d, expected the next cycle",
                              tag, first_rwd ? "RWD" : "REQ", kind, first.resp_cycle,
                              second_rwd ? "RWD" : "REQ", second.issue_cycle));
      expect_outcome(second, second_rwd ? int'(STATUS_OK) : WANT_DRS, "request that reuses a tag");
    end
    host_ctl[0].ndr_ready_percent = -1;
    host_ctl[0].drs_ready_percent = -1;
    note_all();
    check_ras_logs(0);
  endtask

  // Stage and commit a range without the read-back, so that a request can follow at once
  task commit_range_now(input int host, input int index, input bit enable, input longint hpa_base,
                        input int dpa_base);
    range_t value;
    value = '{enable: enable, hpa_base: HPA_BLOCK_W'(hpa_base), hpa_limit: HPA_BLOCK_W'(hpa_base),
              dpa_base: BLOCK_IDX_W'(dpa_base)};
    reg_write(REG_RANGE_HPA_BASE_LO, hpa_base[31:0]);
    reg_write(REG_RANGE_HPA_BASE_HI, 32'(hpa_base[35:32]));
    reg_write(REG_RANGE_HPA_LIMIT_LO, hpa_base[31:0]);
    reg_write(REG_RANGE_HPA_LIMIT_HI, 32'(hpa_base[35:32]));
    reg_write(REG_RANGE_DPA_BASE, 32'(dpa_base));
    reg_write(REG_RANGE_ENABLE, 32'(enable));
    reg_write(REG_RANGE_SELECT, (32'(host) << 8) | 32'(index));
    model.bump("directed checks");
    if (model.range_commit(host, index, value) != 0) model.error("model refuses a range the test means to commit");
    reg_write(REG_RANGE_COMMIT, 32'h1);
  endtask

  // Requests right after a decoder range commit use the new range, under traffic
  task test_edge_range_commit();
    int result;
    int targets[2];
    slv_line_t marks[2][8];
    slv_model_txn txn;
    slv_model_txn txns[$];
    bit [31:0] word;
    required = '{"read data checked", "write completions checked", "refusals checked",
                 "directed checks", "range commits checked"};
    min_transactions = 400;
    setup_private(1, 1'b0, WAYS_1, 0, 1'b0, 64);
    targets[0] = free_block + 1;
    targets[1] = free_block + 2;
    foreach (targets[i]) add_block(targets[i], 8'b1);

    // Mark eight lines of each block through range 1
    foreach (targets[i]) begin
      set_range(0, 1, 1'b1, hpa_block(0, 1), hpa_block(0, 1), targets[i], result);
      for (int offset = 0; offset < 8; offset++) begin
        marks[i][offset] = rng.line();
        do_request(0, 1'b1, RWD_WRNC, line_addr(hpa_block(0, 1), offset), marks[i][offset], txn);
      end
    end
    start_hosts(0, num_hosts - 1);

    // Move range 1 between the blocks, to another HPA block and off, reading at once
    for (int round = 0; round < 18; round++) begin
      int choice;
      longint window;
      longint old_window;
      bit old_enable;
      old_window = model.ranges.ranges[0][1].hpa_base;
      old_enable = model.ranges.ranges[0][1].enable;
      choice = round % 3;
      window = hpa_block(0, 1) + (round % 2);
      commit_range_now(0, 1, choice != 2, window, targets[choice == 2 ? 0 : choice]);
      txns.delete();
      for (int offset = 0; offset < 4; offset++) begin
        txn = new();
        txn.host = 0;
        txn.rwd = 1'b0;
        txn.opcode = REQ_RDNC;
        txn.addr = HPA_LINE_W'(line_addr(window, (round + offset) % 8));
        host_ctl[0].req_queue.push_front(txn);
        txns.push_back(txn);
      end
      if (old_enable && old_window != window) begin
        txn = new();
        txn.host = 0;
        txn.rwd = 1'b0;
        txn.opcode = REQ_RDS;
        txn.addr = HPA_LINE_W'(line_addr(old_window, 1));
        host_ctl[0].req_queue.push_front(txn);
        txns.push_back(txn);
      end
      wait_list(txns, 20_000);
      for (int i = 0; i < 4; i++) begin
        if (choice == 2) expect_status(txns[i], STATUS_DECODE_ERR, "read right after the range was disabled");
        else expect_data(txns[i], marks[choice][(round + i) % 8], "read right after a range commit");
      end
      if (txns.size() > 4) expect_status(txns[4], STATUS_DECODE_ERR, "read of the old window right after a commit");
      reg_read(REG_RANGE_COMMIT, word);
      model.bump("range commits checked");
      if (word[3:0] != 0) model.error($sformatf("range commit result %0d, expected accepted", word[3:0]));
      check_range_view(0, 1);
    end
    stop_generators();
    wait_idle(50_000);
    check_logs();
  endtask

  // Beat 1 of every RWD carries a different tag, opcode and address
  task test_edge_rwd_beat1_header();
    int per_host;
    required = '{"read data checked", "write completions checked", "memory reads matched",
                 "memory writes matched", "refusals checked", "poisoned reads checked"};
    per_host = 400;
    min_transactions = num_hosts * per_host * 9 / 10;
    setup_private(2, 1'b1, WAYS_1, 0, 1'b1, 64);
    for (int host = 0; host < num_hosts; host++) begin
      gens[host].bad_opcode_per_mille = 20;
      gens[host].decode_per_mille = 20;
      gens[host].access_per_mille = 20;
      gens[host].poison_per_mille = 40;
      gens[host].wrback_percent = 20;
      gens[host].read_percent = 40;
      host_ctl[host].rwd_beat1_noise = 1'b1;
      host_ctl[host].ready_percent = int'(rng.range(60, 100));
    end
    drain_logs = 1'b1;
    run_traffic(per_host, 2_000_000);
    check_logs();
  endtask

  // No credit before INIT_DONE, exactly the granted counts after it, after every global reset
  task init_credits(input string what);
    bit [31:0] status;
    longint last_clear;
    longint started;
    last_clear = -1;
    started = cycle;
    do begin
      reg_read(REG_STATUS, status);
      if (!status[STATUS_INIT_DONE]) last_clear = cycle;
      if (cycle - started > 100_000) fail_now("INIT_DONE did not rise");
    end while (!status[STATUS_INIT_DONE]);
    if (last_clear >= 0) model.bump("INIT_DONE seen clear");
    repeat (60) @(posedge vif.clk);
    for (int host = 0; host < num_hosts; host++) begin
      model.bump("directed checks");
      if (host_ctl[host].first_credit_cycle < 0) begin
        model.error($sformatf("%0s: host %0d got no REQ credit", what, host));
        continue;
      end
      // The read that still showed INIT_DONE clear sampled the register up to 2 cycles earlier
      if (host_ctl[host].first_credit_cycle < last_clear - 2)
        model.error($sformatf("%0s: host %0d got its first credit at cycle %0d, while STATUS read INIT_DONE clear at cycle %0d",
                              what, host, host_ctl[host].first_credit_cycle, last_clear));
      if (host_ctl[host].full_credit_cycle - host_ctl[host].first_credit_cycle != REQ_CREDITS - 1)
        model.error($sformatf("%0s: host %0d REQ credits took %0d cycles, not one a cycle", what, host,
                              host_ctl[host].full_credit_cycle - host_ctl[host].first_credit_cycle + 1));
    end
    expect_credits_home(what);
  endtask

  task test_edge_init_credits();
    slv_model_txn txns[$];
    required = '{"directed checks", "credit returns checked", "read data checked",
                 "INIT_DONE seen clear"};
    min_transactions = 100;
    for (int host = 0; host < num_hosts; host++) host_ctl[host].first_credit_cycle = -1;
    init_credits("after power-on reset");
    for (int round = 0; round < 3; round++) begin
      int result;

      // Blocks and ranges again after a reset; the generators keep their random streams
      if (round == 0) begin
        setup_private(1, 1'b0, WAYS_1, 0, 1'b0, 32);
      end else begin
        wait_init();
        for (int host = 0; host < num_hosts; host++) begin
          set_range(host, 0, 1'b1, hpa_block(host, 0), hpa_block(host, 0), host_first_block[host],
                    result);
          add_block(host_first_block[host], 8'(1 << host));
        end
      end
      start_hosts(0, num_hosts - 1);
      repeat (1500 + 700 * round) @(posedge vif.clk);
      for (int host = 0; host < num_hosts; host++) host_ctl[host].gen = null;
      global_reset(1'b1, 3 + 5 * round);
      clear_tallies();
      for (int host = 0; host < num_hosts; host++) begin
        host_ctl[host].first_credit_cycle = -1;
        txns.push_back(queue(host, 1'b0, REQ_RDNC, line_addr(hpa_block(host, 0), 3)));
      end
      init_credits($sformatf("after global reset %0d", round + 1));
      wait_list(txns, 20_000);
      foreach (txns[i]) expect_status(txns[i], STATUS_DECODE_ERR, "read sent before any range after a reset");
      txns.delete();
      if (round < 2) begin
        global_reset(1'b1, 4);
        clear_tallies();
        init_credits("after a reset of an idle device");
      end
    end
    sent_all.delete();
    check_logs();
  endtask

  // Bad BIAcks of one host until the event log and the error record queue overflow
  task test_edge_event_log_full();
    localparam int LOG_DEPTH = 16;
    localparam int SENT = 20;
    bit [31:0] word;
    bit [31:0] high;
    bit [31:0] low;
    int host;
    longint started;
    required = '{"directed checks"};
    min_transactions = 0;
    wait_init();
    host = num_hosts - 1;

    // Tags with bit 6 set name no back-invalidate in any build
    for (int index = 0; index < SENT; index++) host_ctl[host].biack_ready.push_back('h40 + index);
    started = cycle;
    while (host_ctl[host].biack_ready.size() > 0 || host_ctl[host].birsp_credits != BIRSP_CREDITS) begin
      @(posedge vif.clk);
      if (cycle - started > 5_000) fail_now("the bad BIAcks were not sent");
    end
    repeat (50) @(posedge vif.clk);
    $display("cycle %0d: %0d bad BIAcks sent by host %0d", cycle, SENT, host);

    // Counts, overflow counters and the port's protocol error counter
    expect_register(REG_EVENT_COUNT, 5, LOG_DEPTH, "EVENT_COUNT");
    expect_register(REG_EVENT_OVERFLOW, 16, SENT - LOG_DEPTH, "EVENT_OVERFLOW");
    expect_register(REG_ERROR_COUNT, 5, LOG_DEPTH, "ERROR_COUNT");
    expect_register(REG_ERROR_OVERFLOW, 16, SENT - LOG_DEPTH, "ERROR_OVERFLOW");
    reg_read(REG_PORT_ERR_BASE + APB_ADDR_W'(host) * PORT_ERR_HOST_STRIDE + PORT_ERR_COUNT1, word);
    model.bump("directed checks");
    if (int'(word[15:8]) != SENT)
      model.error($sformatf("PORT_ERR_COUNT1 counts %0d bad BIRSPs, expected %0d", word[15:8], SENT));

    // The first sixteen of each, in order
    for (int index = 0; index <= LOG_DEPTH; index++) begin
      reg_read(REG_EVENT, word);
      model.bump("directed checks");
      if (index == LOG_DEPTH) begin
        if (word[31]) model.error("the event log holds more than 16 events");
      end else if (!word[31] || int'(word[30:27]) != int'(EVT_BAD_BIRSP) || int'(word[26:24]) != host) begin
        model.error($sformatf("event %0d reads 0x%08h, expected BAD_BIRSP of host %0d", index, word, host));
      end
      reg_read(REG_ERROR_LO, low);
      reg_read(REG_ERROR_HI, high);
      model.bump("directed checks");
      if (index == LOG_DEPTH) begin
        if (high[31]) model.error("the error record queue holds more than 16 records");
      end else if (!high[31] || int'(high[30:28]) != int'(ERR_PROTOCOL) || int'(high[26:24]) != host
                   || int'(high[22:16]) != 'h40 + index) begin
        model.error($sformatf("record %0d reads 0x%08h, expected PROTOCOL of host %0d tag 0x%0h",
                              index, high, host, 'h40 + index));
      end
    end
  endtask

  task expect_register(input bit [APB_ADDR_W-1:0] addr, input int width, input int expected,
                       input string name);
    bit [31:0] word;
    reg_read(addr, word);
    model.bump("directed checks");
    if (int'(word & ((32'd1 << width) - 1)) != expected)
      model.error($sformatf("%0s reads %0d, expected %0d", name, word & ((32'd1 << width) - 1), expected));
  endtask

  // Every opcode written to a full command queue, known and unknown
  task test_edge_cmd_queue_refusals();
    typedef struct {
      int opcode;
      int block;
      bit [7:0] owners;
      int ways;
      int granule;
    } refused_t;
    bit [31:0] words[$];
    bit [31:0] expected[$];
    refused_t refused[$];
    dcm_cmd_t command;
    longint started;
    int result;
    slv_model_txn txn;
    required = '{"register values checked", "command results checked", "directed checks"};
    min_transactions = 3;
    wait_init();
    set_range(0, 0, 1'b1, hpa_block(0, 0), hpa_block(0, 0) + 7, 40, result);

    // Five ADDs, the first sanitizing while four wait
    for (int index = 0; index < 5; index++) begin
      command = '{opcode: CMD_ADD, block: BLOCK_IDX_W'(40 + index), owners: 8'b1,
                  coherent: 1'b0, ways: WAYS_1, granule: '0};
      expected.push_back(result_event(int'(model.cmd_issue(command)), 40 + index));
      reg_write(REG_CMD, cmd_word(3'(CMD_ADD), 11'(40 + index), 8'b1, 1'b0, 2'(WAYS_1), 3'd0));
    end
    expect_read(REG_CMD_COUNT, 32'd4, "CMD_COUNT with four commands behind a running one");

    // Writes of each other opcode to the full queue
    refused.push_back('{opcode: CMD_SET_INTERLEAVE, block: 1024, owners: 8'b0, ways: 1, granule: 2});
    refused.push_back('{opcode: CMD_RELEASE, block: 40, owners: 8'b0, ways: 0, granule: 0});
    refused.push_back('{opcode: CMD_MOVE, block: 41, owners: 8'b10, ways: 0, granule: 0});
    refused.push_back('{opcode: CMD_ADD, block: 45, owners: 8'b1, ways: 0, granule: 0});
    refused.push_back('{opcode: 4, block: 46, owners: 8'b1, ways: 0, granule: 0});
    refused.push_back('{opcode: 7, block: 47, owners: 8'b0, ways: 3, granule: 7});
    foreach (refused[i]) begin
      reg_write(REG_CMD, cmd_word(3'(refused[i].opcode), 11'(refused[i].block), refused[i].owners,
                                  1'b0, 2'(refused[i].ways), 3'(refused[i].granule)));
      expect_read(REG_CMD_COUNT, 32'd4, $sformatf("CMD_COUNT after opcode %0d was written to the full queue",
                                                   refused[i].opcode));
      pop_events(words);
      model.bump("directed checks");
      if (words.size() != 1 || !same_event(words[0], result_event(CMD_RESULT_QUEUE_FULL, refused[i].block)))
        model.error($sformatf("opcode %0d to the full queue: the log holds %0d events, first 0x%08h, expected one QUEUE_FULL event 0x%08h",
                              refused[i].opcode, words.size(), words.size() > 0 ? words[0] : 0,
                              result_event(CMD_RESULT_QUEUE_FULL, refused[i].block)));
    end
    $display("cycle %0d: %0d commands refused by the full queue", cycle, refused.size());

    // The five ADDs end in order
    started = cycle;
    while (expected.size() > 0) begin
      repeat (16) @(posedge vif.clk);
      pop_events(words);
      foreach (words[i]) begin
        model.bump("directed checks");
        if (expected.size() == 0) begin
          model.error($sformatf("event 0x%08h after every command had its result", words[i]));
          continue;
        end
        if (!same_event(words[i], expected[0]))
          model.error($sformatf("result event 0x%08h, expected 0x%08h", words[i], expected[0]));
        model.cmd_result(cmd_result_e'((words[i] >> 11) & 'hF), int'(words[i] & 'h7FF));
        void'(expected.pop_front());
      end
      if (cycle - started > 2_000_000) begin
        model.error($sformatf("%0d commands without a result", expected.size()));
        break;
      end
    end
    expect_read(REG_CMD_COUNT, 32'd0, "CMD_COUNT after every command ran");

    // The refused RELEASE and MOVE left host 0 its blocks
    do_request(0, 1'b0, REQ_RDNC, line_addr(hpa_block(0, 0), 5), '0, txn);
    expect_data(txn, '0, "read of the block whose RELEASE was refused");
    do_request(0, 1'b0, REQ_RDNC, line_addr(hpa_block(0, 0) + 1, 5), '0, txn);
    expect_data(txn, '0, "read of the block whose MOVE was refused");
    do_request(0, 1'b0, REQ_RDNC, line_addr(hpa_block(0, 0) + 5, 5), '0, txn);
    expect_status(txn, STATUS_ACCESS_ERR, "read of the block whose ADD was refused");

    // The group of the refused SET_INTERLEAVE takes one normally
    fm_command(CMD_SET_INTERLEAVE, 1024, '0, 1'b0, (num_mports >= 4) ? WAYS_4 : WAYS_2, 1, result);
    model.bump("directed checks");
    if (result != CMD_DONE) model.error($sformatf("SET_INTERLEAVE after the refusals gave %0d", result));
    check_logs();
  endtask

  // Tell the host model that the port may drop ready from the cycle after the register write
  task request_by_register(input int host);
    reg_write(REG_PORT_RESET, 32'(1 << host));
    host_ctl[host].reset_requested = 1'b1;
  endtask

  // Hold a port reset by one source while the other comes and goes
  task hold_second_source(input int host, input bit register_first, input string stage);
    longint started;
    if (register_first) request_by_register(host);
    else vif.port_reset_req[host] <= 1'b1;
    repeat (40) @(posedge vif.clk);
    if (register_first) vif.port_reset_req[host] <= 1'b1;
    else reg_write(REG_PORT_RESET, 32'(1 << host));
    repeat (20) @(posedge vif.clk);
    if (register_first) reg_write(REG_PORT_RESET, 32'h0);
    else vif.port_reset_req[host] <= 1'b0;
    repeat (300) @(posedge vif.clk);
    model.bump("directed checks");
    if (!vif.port_reset_active[host])
      model.error($sformatf("%0s: the port left reset while the %0s still requested it", stage,
                            register_first ? "link" : "PORT_RESET register"));
    port_release(host, !register_first, stage);
  endtask

  // The port works at full credit after a reset
  task expect_port_back(input int host, input int round, input string stage);
    slv_model_txn txn;
    slv_line_t data;
    while (!host_ctl[host].idle()) @(posedge vif.clk);
    expect_credits_home_one(host, stage);
    data = rng.line();
    do_request(host, 1'b1, RWD_WRNC, line_addr(hpa_block(host, 0), 500 + round), data, txn);
    do_request(host, 1'b0, REQ_RDNC, line_addr(hpa_block(host, 0), 500 + round), '0, txn);
    expect_data(txn, data, {"write and read after a port reset ", stage});
  endtask

  // Port resets from both sources in one cycle, a second source during a reset, a reset before
  // INIT_DONE and one between the beats of an RWD line
  task test_edge_port_reset_sources();
    slv_model_txn txns[$];
    bit [31:0] status;
    bit both_seen;
    int round;
    longint started;
    string stage;
    required = '{"read data checked", "write completions checked", "directed checks",
                 "credit returns checked", "reset requested before INIT_DONE",
                 "reset request in the cycle after an RWD first beat"};
    min_transactions = 500;

    // A link reset request while the block table is cleared, once the reset synchronizer lets go
    stage = "requested before INIT_DONE";
    repeat (4) @(posedge vif.clk);
    vif.port_reset_req[0] <= 1'b1;
    @(posedge vif.clk);
    @(posedge vif.clk);
    model.bump("directed checks");
    if (!vif.port_reset_active[0])
      model.error($sformatf("%0s: port reset active did not rise the cycle after the request", stage));
    reg_read(REG_STATUS, status);
    if (!status[STATUS_INIT_DONE]) model.bump("reset requested before INIT_DONE");
    wait_init();
    repeat (100) @(posedge vif.clk);
    model.bump("directed checks");
    if (!vif.port_reset_active[0] || host_ctl[0].req_credits != 0)
      model.error($sformatf("%0s: port 0 reset active %0d with %0d REQ credits after INIT_DONE", stage,
                            vif.port_reset_active[0], host_ctl[0].req_credits));
    for (int host = 1; host < num_hosts; host++) begin
      model.bump("directed checks");
      if (host_ctl[host].req_credits != REQ_CREDITS)
        model.error($sformatf("%0s: host %0d holds %0d REQ credits after INIT_DONE", stage, host,
                              host_ctl[host].req_credits));
    end
    port_release(0, 1'b0, stage);
    expect_credits_home_one(0, stage);

    setup_private(1, 1'b0, (num_mports >= 4) ? WAYS_4 : WAYS_2, 0, 1'b0, 128);
    start_hosts(1, num_hosts - 1);
    repeat (500) @(posedge vif.clk);
    round = 0;

    // Both sources rise in one cycle at one of these offsets from the APB write
    for (int offset = 1; offset <= 5; offset++) begin
      stage = $sformatf("from the link %0d cycles into the PORT_RESET write", offset);
      txns.delete();
      for (int index = 0; index < 20; index++)
        txns.push_back(queue(0, index % 2, index % 2 ? RWD_WRNC : REQ_RDNC,
                             line_addr(hpa_block(0, 0), 20 * offset + index), rng.line()));
      repeat (int'(rng.range(2, 30))) @(posedge vif.clk);
      fork
        request_by_register(0);
        begin
          repeat (offset) @(posedge vif.clk);
          vif.port_reset_req[0] <= 1'b1;
        end
      join
      @(posedge vif.clk);
      @(posedge vif.clk);
      model.bump("directed checks");
      if (!vif.port_reset_active[0]) model.error($sformatf("%0s: port reset active is low", stage));
      repeat (60) @(posedge vif.clk);
      if (offset[0]) begin
        vif.port_reset_req[0] <= 1'b0;
        repeat (200) @(posedge vif.clk);
        model.bump("directed checks");
        if (!vif.port_reset_active[0])
          model.error($sformatf("%0s: the port left reset while PORT_RESET still requested it", stage));
        port_release(0, 1'b1, stage);
      end else begin
        reg_write(REG_PORT_RESET, 32'h0);
        repeat (200) @(posedge vif.clk);
        model.bump("directed checks");
        if (!vif.port_reset_active[0])
          model.error($sformatf("%0s: the port left reset while the link still requested it", stage));
        port_release(0, 1'b0, stage);
      end
      wait_list(txns, 100_000);
      expect_port_back(0, round++, stage);
    end

    // A second source while the first holds the port in reset
    for (int order = 0; order < 2; order++) begin
      stage = order ? "with the link joining PORT_RESET" : "with PORT_RESET joining the link";
      txns.delete();
      for (int index = 0; index < 20; index++)
        txns.push_back(queue(0, index % 2, index % 2 ? RWD_WRNC : REQ_RDNC,
                             line_addr(hpa_block(0, 0), 140 + 20 * order + index), rng.line()));
      hold_second_source(0, order[0], stage);
      wait_list(txns, 100_000);
      expect_port_back(0, round++, stage);
    end

    // A link reset request in the cycle after the first beat of a WrNC
    stage = "between the beats of an RWD line";
    for (int attempt = 0; attempt < 4; attempt++) begin
      txns.delete();
      for (int index = 0; index < 8; index++)
        txns.push_back(queue(0, 1'b1, RWD_WRNC, line_addr(hpa_block(0, 0), 600 + 8 * attempt + index),
                             rng.line()));
      vif.reset_in_rwd_line[0] <= 1'b1;
      started = cycle;
      while (!vif.port_reset_req[0]) begin
        @(posedge vif.clk);
        if (cycle - started > 20_000) fail_now($sformatf("%0s: no RWD first beat was seen", stage));
      end
      model.bump("reset request in the cycle after an RWD first beat");
      @(posedge vif.clk);
      @(posedge vif.clk);
      model.bump("directed checks");
      if (!vif.port_reset_active[0])
        model.error($sformatf("%0s: port reset active did not rise the cycle after the request", stage));
      repeat (100) @(posedge vif.clk);
      port_release(0, 1'b0, stage);
      wait_list(txns, 100_000);
      expect_port_back(0, round++, stage);
    end

    stop_generators();
    wait_idle(100_000);
    sent_all.delete();
    expect_credits_home("after the port resets");
    expect_device_empty("after the port resets");
    check_logs();
  endtask

  // Back-invalidates pile up for a host that drains no BISNP, and its port is reset
  task test_edge_reset_bisnp_waiting();
    localparam int LINES = 24;
    slv_model_txn txn;
    slv_model_txn taken[$];
    slv_line_t values[LINES];
    int owner;
    int taker;
    longint started;
    required = '{"coherent fills checked", "BISNP checked", "back-invalidates answered",
                 "directed checks", "lines read back"};
    min_transactions = 100;

    // The link grants the device all 16 BISNP credits it can hold
    for (int host = 0; host < num_hosts; host++) host_ctl[host].link_bisnp_credits = 16;
    setup_coherent(2, 8'((1 << num_hosts) - 1), 1'b0);
    owner = 0;
    taker = 1;
    for (int index = 0; index < LINES; index++) begin
      take(owner, 0, 300 + index, REQ_RDE, txn);
      values[index] = current_value(0, 300 + index);
    end
    wait_quiet(10_000, "owner fills");

    // RdE of every line from the other host while the owner drains nothing
    host_ctl[owner].bisnp_ready_percent = 0;
    for (int index = 0; index < LINES; index++)
      taken.push_back(caches[taker].request(shared_line(taker, 0, 300 + index), REQ_RDE));
    started = cycle;
    while (!host_ctl[owner].bisnp_offered) begin
      @(posedge vif.clk);
      if (cycle - started > 5_000) fail_now("no BIInv offered to the owner");
    end
    repeat (400) @(posedge vif.clk);
    model.bump("directed checks");
    foreach (taken[i])
      if (taken[i].done)
        model.error($sformatf("%0s answered while the owner had not answered its BIInv", taken[i].describe()));
    $display("cycle %0d: %0d RdEs wait for BIInvs to host %0d, which drains nothing", cycle, LINES, owner);

    // The owner's port is reset, and the device answers every BIInv for it
    vif.port_reset_req[owner] <= 1'b1;
    started = cycle;
    while (!host_ctl[owner].in_reset) begin
      @(posedge vif.clk);
      if (cycle - started > 100) fail_now("the owner's port did not enter reset");
    end
    host_ctl[owner].bisnp_ready_percent = -1;
    wait_all(taken, 40_000);
    model.bump("directed checks");
    if (!vif.port_reset_active[owner]) model.error("the owner's port left reset before the RdEs completed");
    foreach (taken[i]) expect_data(taken[i], values[i], "RdE answered while the owner's port is in reset");
    vif.port_reset_req[owner] <= 1'b0;
    started = cycle;
    while (vif.port_reset_active[owner] || host_ctl[owner].in_reset) begin
      @(posedge vif.clk);
      if (cycle - started > 100_000) fail_now("the owner's port stayed in reset");
    end

    // Traffic on the same lines after the reset
    for (int host = 0; host < num_hosts; host++)
      for (int index = 0; index < LINES; index++)
        caches[host].lines.push_back(shared_line(host, 0, 300 + index));
    run_coherent(80, 0, 1_000_000);
    for (int index = 0; index < 4; index++) read_current(owner, 0, 300 + index);
    wait_quiet(20_000, "read-back");
    repeat (40) @(posedge vif.clk);
    check_credits(owner);
    record_cache_counts();
    check_logs();
  endtask

  // Bad BIAcks, the first of them offered as the port leaves a reset and before its BIRSP
  // credits come back
  task test_edge_birsp_overrun();
    localparam int LATE = 4;
    localparam int WITH_CREDIT = 8;
    bit [31:0] word;
    int host;
    int sent;
    int seen;
    longint started;
    required = '{"directed checks", "credit returns checked", "BIRSP overrun sent"};
    min_transactions = 0;
    wait_init();
    host = num_hosts - 1;

    // Queue the BIAcks while the port is in reset, so they wait for it to open
    vif.port_reset_req[host] <= 1'b1;
    started = cycle;
    while (!host_ctl[host].in_reset) begin
      @(posedge vif.clk);
      if (cycle - started > 100) fail_now("the port did not enter reset");
    end
    host_ctl[host].birsp_overrun_requests = 1;
    for (int index = 0; index < LATE; index++) host_ctl[host].biack_ready.push_back('h40 + index);
    sent = LATE;
    repeat (20) @(posedge vif.clk);
    port_release(host, 1'b0, "BIAcks queued in reset");

    // Tags with bit 6 set name no back-invalidate in any build
    started = cycle;
    while (host_ctl[host].biack_ready.size() > 0 || host_ctl[host].birsp_credits != BIRSP_CREDITS) begin
      @(posedge vif.clk);
      if (cycle - started > 5_000) fail_now("the BIAcks queued in reset were not sent");
    end
    $display("cycle %0d: %0d bad BIAcks sent by host %0d after its reset, %0d of them without a credit",
             cycle, LATE, host, host_ctl[host].overruns_sent);
    if (host_ctl[host].overruns_sent == 1) model.bump("BIRSP overrun sent");
    else model.error($sformatf("host %0d sent %0d BIAcks without a credit, expected 1", host,
                               host_ctl[host].overruns_sent));

    // Back to back with credits
    for (int index = 0; index < WITH_CREDIT; index++)
      host_ctl[host].biack_ready.push_back('h40 + (LATE + index) % 64);
    sent += WITH_CREDIT;
    started = cycle;
    while (host_ctl[host].biack_ready.size() > 0 || host_ctl[host].birsp_credits != BIRSP_CREDITS) begin
      @(posedge vif.clk);
      if (cycle - started > 5_000) fail_now("the bad BIAcks were not sent");
    end
    repeat (50) @(posedge vif.clk);
    drain_events();
    drain_records();
    $display("cycle %0d: %0d bad BIAcks sent by host %0d", cycle, sent, host);

    // Each BIAck was dropped and logged, and the overrun once more
    seen = events_seen.exists(EVT_BAD_BIRSP) ? events_seen[EVT_BAD_BIRSP] : 0;
    model.bump("directed checks");
    if (seen != sent) model.error($sformatf("%0d BAD_BIRSP events, expected %0d", seen, sent));
    check_event_count(EVT_CREDIT_OVERRUN, host, host_ctl[host].overruns_sent);
    seen = records_seen.exists(ERR_PROTOCOL) ? records_seen[ERR_PROTOCOL] : 0;
    model.bump("directed checks");
    if (seen != sent + host_ctl[host].overruns_sent)
      model.error($sformatf("%0d PROTOCOL records, expected %0d", seen, sent + host_ctl[host].overruns_sent));
    reg_read(REG_PORT_ERR_BASE + APB_ADDR_W'(host) * PORT_ERR_HOST_STRIDE + PORT_ERR_COUNT1, word);
    model.bump("directed checks");
    if (int'(word[7:0]) != host_ctl[host].overruns_sent || int'(word[15:8]) != sent)
      model.error($sformatf("PORT_ERR_COUNT1 counts %0d BIRSP overruns and %0d bad BIRSPs, expected %0d and %0d",
                            word[7:0], word[15:8], host_ctl[host].overruns_sent, sent));
    expect_register(REG_EVENT_OVERFLOW, 16, 0, "EVENT_OVERFLOW");
    expect_register(REG_ERROR_OVERFLOW, 16, 0, "ERROR_OVERFLOW");
    expect_credits_home("after the BIRSP overrun");
  endtask

  // Reads of every line of a set while the eviction of one of them waits for its owner
  task test_edge_sf_marked_way();
    int owner;
    int follower;
    int evicter;
    int opcodes[3];
    string names[3];
    required = '{"coherent fills checked", "BISNP checked", "back-invalidates answered",
                 "directed checks", "lines read back"};
    min_transactions = 100;
    setup_coherent(12, 8'((1 << num_hosts) - 1), 1'b0);
    owner = 0;
    follower = 1;
    evicter = other_host(owner, follower);
    opcodes = '{REQ_RDNC, REQ_RDS, REQ_RDE};
    names = '{"RdNC", "RdS", "RdE"};
    foreach (opcodes[round]) begin
      slv_model_txn txns[$];
      slv_model_txn follow[$];
      slv_model_txn evict;
      slv_line_t values[8];
      longint offset;
      longint started;
      offset = longint'(11 + 13 * round);

      // Fill the set with the owner's modified lines
      for (int index = 0; index < 8; index++)
        txns.push_back(caches[owner].request(shared_line(owner, index, offset), REQ_RDE));
      wait_all(txns, 20_000);
      for (int index = 0; index < 8; index++) begin
        caches[owner].store(shared_line(owner, index, offset));
        values[index] = cached_data(owner, index, offset);
      end

      // Start an eviction whose BIInv the owner leaves at its port. The ninth line's RdS does
      // not wait for it, so only the victim's way stays marked.
      host_ctl[owner].bisnp_ready_percent = 0;
      evict = caches[evicter].request(shared_line(evicter, 8, offset), REQ_RDS);
      started = cycle;
      while (!host_ctl[owner].bisnp_offered) begin
        @(posedge vif.clk);
        if (cycle - started > 5_000) fail_now("a ninth line of a full set offered the owner no BIInv");
      end

      // Read every line of the set, the victim among them
      for (int index = 0; index < 8; index++)
        follow.push_back(caches[follower].request(shared_line(follower, index, offset), opcodes[round]));
      repeat (400) @(posedge vif.clk);
      model.bump("directed checks");
      foreach (follow[index])
        if (follow[index].done)
          model.error($sformatf("%0s answered while the owner had not answered its BIInv",
                                follow[index].describe()));
      host_ctl[owner].bisnp_ready_percent = -1;
      wait_all(follow, 40_000);
      wait_txn(evict, 40_000);
      wait_quiet(20_000, "marked-way round");
      foreach (follow[index])
        expect_data(follow[index], values[index], $sformatf("%0s of a line of a set under eviction",
                                                            names[round]));
      $display("cycle %0d: round %0d (%0s) at line offset %0d done", cycle, round,
               names[round], offset);
    end

    // Read the lines back through a host that gave its copies up
    for (int round = 0; round < 3; round++)
      for (int index = 0; index < 9; index++) read_current(evicter, index, longint'(11 + 13 * round));
    wait_quiet(20_000, "read-back");
    record_cache_counts();
    check_logs();
  endtask

  // Lines of the set at an offset on which the owner saw a BIInv
  function string snooped_text(int host, longint offset);
    string text;
    text = "";
    for (int index = 0; index < 9; index++)
      if (snoops_at(host, index, offset) > 0)
        text = {text, $sformatf(" %0d (%0d BIInvs)", index, snoops_at(host, index, offset))};
    return text == "" ? " none" : text;
  endfunction

  // Reads that reach the filter right behind the miss that picks their line as its victim
  task test_edge_sf_victim_read();
    localparam int ROUNDS = 3;
    slv_model_txn txn;
    int owner;
    int reader;
    int pointer;
    int opcodes[ROUNDS];
    string names[ROUNDS];
    longint offsets[ROUNDS + 1];
    required = '{"coherent fills checked", "coherent RdNC data checked", "BISNP checked",
                 "back-invalidates answered", "forced write-backs", "evictions seen",
                 "directed checks", "lines read back"};
    min_transactions = 60;
    setup_coherent(12, 8'((1 << num_hosts) - 1), 1'b0);
    owner = 0;
    reader = 1;
    opcodes = '{REQ_RDNC, REQ_RDS, REQ_RDE};
    names = '{"RdNC", "RdS", "RdE"};

    // Use sets of one filter half, because the half has one victim pointer
    offsets = '{3, 5, 6, 9};

    // Find the victim pointer from one eviction in a set filled in way order
    for (int index = 0; index < 8; index++) own_modified(owner, index, offsets[0]);
    take(reader, 8, offsets[0], REQ_RDS, txn);
    wait_quiet(20_000, "first eviction");
    pointer = -1;
    for (int index = 0; index < 8; index++)
      if (snoops_at(owner, index, offsets[0]) > 0) begin
        if (pointer < 0) pointer = (index + 1) % 8;
        else pointer = -2;
      end
    model.bump("directed checks");
    if (pointer < 0)
      fail_now($sformatf("a ninth line of a full set evicted lines%0s, expected exactly one",
                         snooped_text(owner, offsets[0])));
    model.bump("evictions seen");
    $display("cycle %0d: first eviction took line %0d of the set, victim pointer now %0d", cycle,
             (pointer + 7) % 8, pointer);

    foreach (opcodes[round]) begin
      slv_model_txn miss;
      slv_model_txn read;
      slv_line_t values[8];
      longint offset;
      longint started;
      int victim;
      int evicted;
      bit wrong;
      offset = offsets[round + 1];
      victim = pointer;

      // Fill a fresh set with the owner's modified lines
      for (int index = 0; index < 8; index++) begin
        own_modified(owner, index, offset);
        values[index] = cached_data(owner, index, offset);
      end

      // Send the miss and the victim's read back to back, so that the read looks up while its
      // way is marked. The owner leaves the eviction's BIInv at its port for a while.
      host_ctl[owner].bisnp_ready_percent = 0;
      miss = caches[reader].request(shared_line(reader, 8, offset), REQ_RDS);
      read = caches[reader].request(shared_line(reader, victim, offset), opcodes[round]);
      started = cycle;
      while (!host_ctl[owner].bisnp_offered) begin
        @(posedge vif.clk);
        if (cycle - started > 5_000) fail_now("a ninth line of a full set offered the owner no BIInv");
      end
      repeat (300) @(posedge vif.clk);
      model.bump("directed checks");
      if (read.done)
        model.error($sformatf("%0s of the eviction's victim answered while the owner held its BIInv",
                              read.describe()));
      host_ctl[owner].bisnp_ready_percent = -1;
      wait_txn(read, 40_000);
      wait_txn(miss, 40_000);
      wait_quiet(20_000, "victim read round");
      expect_data(read, values[victim], $sformatf("%0s of the victim of an eviction", names[round]));

      // Check the evicted lines. A retried RdS or RdE of the victim misses in the full set and
      // evicts the next way.
      evicted = (opcodes[round] == REQ_RDNC) ? 1 : 2;
      wrong = 1'b0;
      for (int index = 0; index < 8; index++) begin
        int distance;
        distance = (index - victim + 8) % 8;
        if (snoops_at(owner, index, offset) != ((distance < evicted) ? 1 : 0)) wrong = 1'b1;
      end
      model.bump("directed checks");
      if (wrong)
        model.error($sformatf("round %0d (%0s): the owner saw BIInvs for lines%0s of the set, expected lines %0d to %0d",
                              round, names[round], snooped_text(owner, offset), victim,
                              (victim + evicted - 1) % 8));
      else model.bump("evictions seen");
      pointer = (victim + evicted) % 8;
      $display("cycle %0d: round %0d (%0s) at line offset %0d read victim line %0d, evicted%0s",
               cycle, round, names[round], offset, victim, snooped_text(owner, offset));
    end

    // Read every line back
    for (int round = 0; round < ROUNDS; round++)
      for (int index = 0; index < 9; index++) read_current(reader, index, offsets[round + 1]);
    wait_quiet(20_000, "read-back");
    record_cache_counts();
    check_logs();
  endtask

  // Random coherent traffic of every host over three blocks of lines, three times the reduced
  // build's filter, so that misses keep evicting lines that the hosts still hold. With 64 KB
  // blocks a full-size set sees one line of each block, so the full build needs +blocks=24.
  task test_edge_sf_overflow();
    int per_host;
    int blocks;
    int value;
    required = '{"coherent fills checked", "coherent RdNC data checked", "BISNP checked",
                 "back-invalidates answered", "write-backs accepted", "stores", "forced write-backs",
                 "evictions seen"};
    per_host = 30_000;
    if ($value$plusargs("requests=%d", value)) per_host = value;
    blocks = 3;
    if ($value$plusargs("blocks=%d", value)) blocks = value;
    min_transactions = num_hosts * per_host;
    setup_coherent(blocks, 8'((1 << num_hosts) - 1), 1'b0);
    shake_hosts();
    for (int host = 0; host < num_hosts; host++)
      for (int index = 0; index < blocks; index++)
        for (longint offset = 0; offset < (longint'(1) << lines_shift); offset++)
          caches[host].lines.push_back(shared_line(host, index, offset));
    $display("cycle %0d: %0d lines a host, %0d requests a host", cycle, caches[0].lines.size(),
             per_host);
    run_coherent(per_host, 0, 8_000_000);
    wait_quiet(50_000, "at the end");

    // Count the filter's evictions, which the lines' number forces
    model.count["evictions seen"] = slv_tb_lookup_counts::evictions[0] +
                                    slv_tb_lookup_counts::evictions[1];
    notes.push_back($sformatf("filter evictions %0d and %0d in the two pipelines",
                              slv_tb_lookup_counts::evictions[0],
                              slv_tb_lookup_counts::evictions[1]));
    record_cache_counts();
    check_logs();
  endtask

  // Reads whose DRS the host holds back keep their slots, and writes then use the RWD reserve
  task test_edge_slot_pool_full();
    localparam int READS = 40;
    localparam int WRITES = 16;
    required = '{"directed checks", "read data checked", "write completions checked"};
    min_transactions = 2 * (READS + WRITES);
    setup_private(1, 1'b0, WAYS_1, 0, 1'b0, 64);
    for (int pipe = 0; pipe < 2; pipe++) begin
      slv_model_txn reads[$];
      slv_model_txn writes[$];
      longint offset;

      // Send reads of one pipeline's lines while host 0 takes no DRS
      host_ctl[0].drs_ready_percent = 0;
      offset = 0;
      while (reads.size() < READS) begin
        if (pipe_of(offset) == pipe)
          reads.push_back(host_ctl[0].send(1'b0, REQ_RDNC,
                                           HPA_LINE_W'(line_addr(hpa_block(0, 0), offset))));
        offset++;
      end
      repeat (600) @(posedge vif.clk);
      $display("cycle %0d: %0d reads of host 0 to pipeline %0d sent, its DRS held", cycle, READS,
               pipe);

      // Write lines of the same pipeline from host 1 while the reads hold the shared slots
      offset = 0;
      while (writes.size() < WRITES) begin
        if (pipe_of(offset) == pipe)
          writes.push_back(host_ctl[1].send(1'b1, RWD_WRNC,
                                            HPA_LINE_W'(line_addr(hpa_block(1, 0), offset)),
                                            rng.line()));
        offset++;
      end
      wait_list(writes, 20_000);
      model.bump("directed checks");
      $display("cycle %0d: %0d writes of host 1 answered beside the held reads", cycle, WRITES);

      // Release the DRS and drain
      host_ctl[0].drs_ready_percent = -1;
      wait_list(reads, 20_000);
      wait_idle(20_000);
      $display("cycle %0d: every read of pipeline %0d answered", cycle, pipe);
    end
    check_logs();
  endtask

  // Memory completions of every port in one cycle while a request to one of their lines is allocated
  task test_completion_burst();
    localparam int EARLIEST = -12;
    localparam int LATEST = 5;
    localparam int WINDOW_LOW = -8;
    localparam int WINDOW_HIGH = 2;
    int result;
    int block;
    int rounds;
    int full_bursts;
    bit [MAX_MPORTS-1:0] all_ports;
    longint offsets[2][MAX_MPORTS][$];
    int next_offset[2][MAX_MPORTS];
    int hits[2][int];
    required = '{"read data checked", "write completions checked", "memory writes matched",
                 "memory reads matched", "directed checks"};
    min_transactions = 1_000;
    setup_private(1, 1'b0, WAYS_1, 0, 1'b0, 16);

    // A block of hosts 0 and 1 striped over every memory port
    block = free_block;
    set_interleave(block, (num_mports >= 4) ? WAYS_4 : WAYS_2, 0);
    fm_command(CMD_ADD, block, 8'b11, 1'b0, WAYS_1, 0, result);
    set_range(0, 1, 1'b1, hpa_block(0, 1), hpa_block(0, 1), block, result);
    set_range(1, 1, 1'b1, hpa_block(1, 1), hpa_block(1, 1), block, result);
    for (longint offset = 0; offset < (longint'(1) << lines_shift); offset++) begin
      int port;
      longint channel_addr;
      channel_of(0, line_addr(hpa_block(0, 1), offset), port, channel_addr);
      offsets[pipe_of(offset)][port].push_back(offset);
    end
    all_ports = MAX_MPORTS'((1 << num_mports) - 1);
    mem_ctl.quiet();
    mem_ctl.latency = 16;
    mem_ctl.check_line_overlap = 1'b1;
    for (int host = 0; host < 2; host++) host_ctl[host].quiet();

    rounds = 0;
    full_bursts = 0;
    for (int kind = 0; kind < 2; kind++) begin
      for (int pipe = 0; pipe < 2; pipe++) begin
        for (int port = 0; port < num_mports; port++) begin
          for (int delay = EARLIEST; delay <= LATEST; delay++) begin
            longint target;
            longint release_cycle;
            longint wanted;
            int reader;
            int offset;
            int b_ports;
            int r_ports;
            slv_line_t last_data;
            string seen;
            slv_model_txn txns[$];
            slv_model_txn second;
            slv_model_txn racer;
            slv_model_txn final_read;
            reader = (delay + port) & 1;

            // Hold every response, then load one write or read of this pipeline on each port
            mem_ctl.hold(all_ports);
            target = next_line(offsets[pipe][port], next_offset[pipe][port]);
            for (int other = 0; other < num_mports; other++) begin
              longint write_offset;
              longint read_offset;
              if (other == port) write_offset = target;
              else write_offset = next_line(offsets[pipe][other], next_offset[pipe][other]);
              read_offset = next_line(offsets[pipe][other], next_offset[pipe][other]);
              txns.push_back(queue(0, 1'b1, RWD_WRNC, line_addr(hpa_block(0, 1), write_offset),
                                   rng.line()));
              txns.push_back(queue(1, 1'b0, REQ_RDNC, line_addr(hpa_block(1, 1), read_offset)));
            end
            wait_held(2_000);

            // A second write of the line waits behind the held one
            last_data = rng.line();
            second = queue(0, 1'b1, RWD_WRNC, line_addr(hpa_block(0, 1), target), last_data);
            txns.push_back(second);
            while (!second.issued) @(posedge vif.clk);
            repeat (30) @(posedge vif.clk);
            model.bump("directed checks");
            if (mem_ctl.outstanding[port] != 2)
              model.error($sformatf("port %0d has %0d bursts outstanding while its responses are held, expected 2",
                                    port, mem_ctl.outstanding[port]));

            // Release every port in one cycle and send the same-line request around it
            release_cycle = cycle + 30;
            mem_ctl.release_at(all_ports, release_cycle);
            while (cycle < release_cycle + delay) @(posedge vif.clk);
            if (kind == 1) begin
              last_data = rng.line();
              txns.push_back(queue(0, 1'b1, RWD_WRNC, line_addr(hpa_block(0, 1), target), last_data));
            end
            racer = queue(reader, 1'b0, REQ_RDNC, line_addr(hpa_block(reader, 1), target));
            txns.push_back(racer);
            wait_list(txns, 5_000);

            // Count the ports that handed over their completion in the release cycle
            b_ports = 0;
            r_ports = 0;
            seen = "";
            for (int other = 0; other < num_mports; other++) begin
              if (mem_ctl.first_b_cycle[other] == release_cycle) b_ports++;
              if (mem_ctl.first_r_done_cycle[other] == release_cycle) r_ports++;
              seen = {seen, $sformatf(" port %0d B %0d R %0d;", other,
                                      mem_ctl.first_b_cycle[other] - release_cycle,
                                      mem_ctl.first_r_done_cycle[other] - release_cycle)};
            end
            rounds++;
            model.bump("directed checks");
            if (b_ports == num_mports && r_ports == num_mports) begin
              full_bursts++;
              wanted = racer.issue_cycle - release_cycle;
              hits[kind][int'(wanted)] = hits[kind].exists(int'(wanted)) ? hits[kind][int'(wanted)] + 1 : 1;
            end else begin
              model.error($sformatf("round %0d: %0d ports gave B and %0d gave their last R beat in release cycle %0d, expected %0d each (cycles after it:%0s)",
                                    rounds, b_ports, r_ports, release_cycle, num_mports, seen));
            end
            mem_ctl.release_at(all_ports, 0);
            if (verbose)
              $display("cycle %0d: round %0d, %0s, pipeline %0d, line on port %0d, request %0d cycles from the burst",
                       cycle, rounds, kind ? "write and read" : "read", pipe, port,
                       racer.issue_cycle - release_cycle);

            // Every write answered, and the last write in allocation order is read back
            foreach (txns[i]) begin
              if (txns[i].rwd) expect_status(txns[i], STATUS_OK, "write around the burst");
            end
            final_read = queue(0, 1'b0, REQ_RDNC, line_addr(hpa_block(0, 1), target));
            wait_txn(final_read, 5_000);
            expect_data(final_read, last_data, "read after every write of the line was answered");
          end
        end
      end
    end

    // The burst met the same-line request at every offset of the window
    for (int kind = 0; kind < 2; kind++) begin
      string text;
      int missing;
      text = "";
      missing = 0;
      for (int wanted = WINDOW_LOW; wanted <= WINDOW_HIGH; wanted++) begin
        text = {text, $sformatf(" %0d:%0d", wanted, hits[kind].exists(wanted) ? hits[kind][wanted] : 0)};
        if (!hits[kind].exists(wanted)) missing++;
      end
      $display("%0s: rounds by request cycle minus burst cycle%0s", kind ? "write and read" : "read",
               text);
      notes.push_back($sformatf("%0s: rounds by request cycle minus burst cycle%0s",
                                kind ? "write and read" : "read", text));
      model.bump("directed checks");
      if (missing > 0)
        model.error($sformatf("%0s: %0d offsets from %0d to %0d cycles around the burst never met it",
                              kind ? "write and read" : "read", missing, WINDOW_LOW, WINDOW_HIGH));
    end
    $display("%0d of %0d rounds had B on all %0d ports and the last R beat on all of them in one cycle, %0d same-line overlaps at memory",
             full_bursts, rounds, num_mports, mem_ctl.line_overlaps);
    notes.push_back($sformatf("%0d of %0d rounds with B and last R beats on all %0d ports in one cycle",
                              full_bursts, rounds, num_mports));
    check_logs();
  endtask

  function longint next_line(ref longint lines[$], ref int index);
    next_line = lines[index % lines.size()];
    index++;
  endfunction

  // Wait until every port holds one write response and one read
  task wait_held(input longint limit);
    longint started;
    bit ready;
    started = cycle;
    do begin
      @(posedge vif.clk);
      ready = 1'b1;
      for (int port = 0; port < num_mports; port++)
        if (mem_ctl.responses_waiting[port] != 1 || mem_ctl.reads_waiting[port] != 1) ready = 1'b0;
      if (cycle - started > limit)
        fail_now($sformatf("the memory ports did not each hold one write and one read within %0d cycles",
                           limit));
    end while (!ready);
  endtask

  // The port's own credits after it opens: one a cycle from the cycle after it opened
  function void check_opening(int host, longint opened, string what);
    string names[3] = '{"REQ", "RWD", "BIRSP"};
    int counts[3] = '{REQ_CREDITS, RWD_CREDITS, BIRSP_CREDITS};
    for (int channel = 0; channel < 3; channel++) begin
      longint strobes[$];
      strobes = host_ctl[host].credit_log[channel];
      model.bump("opening credits checked");
      if (strobes.size() < counts[channel]) begin
        model.error($sformatf("%0s: host %0d got %0d %0s credits after the port opened at cycle %0d, expected %0d",
                              what, host, strobes.size(), names[channel], opened, counts[channel]));
        continue;
      end
      if (strobes[0] != opened + 1)
        model.error($sformatf("%0s: host %0d first %0s credit at cycle %0d, the port opened at cycle %0d, expected cycle %0d",
                              what, host, names[channel], strobes[0], opened, opened + 1));
      for (int index = 1; index < counts[channel]; index++) begin
        if (strobes[index] != strobes[0] + index) begin
          model.error($sformatf("%0s: host %0d %0s credit %0d at cycle %0d, not one a cycle from cycle %0d",
                                what, host, names[channel], index + 1, strobes[index], strobes[0]));
          break;
        end
      end
    end
  endfunction

  function string cycles_text(longint cycles[$]);
    string text;
    text = "";
    foreach (cycles[index]) text = {text, (index > 0) ? " " : "", $sformatf("%0d", cycles[index])};
    return (cycles.size() == 0) ? "none" : text;
  endfunction

  // Credits of a port that opened and was asked to reset again: one a cycle up to the request, then none
  function void check_reopen(int host, longint opened, longint requested, string what);
    string names[3] = '{"REQ", "RWD", "BIRSP"};
    int counts[3] = '{REQ_CREDITS, RWD_CREDITS, BIRSP_CREDITS};
    for (int channel = 0; channel < 3; channel++) begin
      longint expected[$];
      longint strobes[$];
      bit same;
      for (longint at = opened + 1; at <= requested && expected.size() < counts[channel]; at++)
        expected.push_back(at);
      strobes = host_ctl[host].credit_log[channel];
      same = (strobes.size() == expected.size());
      foreach (expected[index]) if (same && strobes[index] != expected[index]) same = 1'b0;
      model.bump("reopen credits checked");
      if (!same)
        model.error($sformatf("%0s: host %0d opened at cycle %0d and was asked to reset in cycle %0d, %0s credits at cycles %0s, expected %0s",
                              what, host, opened, requested, names[channel], cycles_text(strobes),
                              cycles_text(expected)));
    end
  endfunction

  // Wait for the port to open and check its credits
  task finish_reset(input int host, input string what);
    longint started;

    // Skip the edge at which a request of one cycle is still going in
    @(posedge vif.clk);
    started = cycle;
    while (vif.port_reset_active[host] || host_ctl[host].in_reset) begin
      @(posedge vif.clk);
      if (cycle - started > 100_000) fail_now($sformatf("%0s: host port %0d stayed in reset", what, host));
    end
    repeat (REQ_CREDITS + 8) @(posedge vif.clk);
    $display("cycle %0d: %0s: host %0d opened at cycle %0d, first REQ, RWD and BIRSP credits at cycles %0d, %0d and %0d",
             cycle, what, host, host_ctl[host].reset_end_cycle,
             host_ctl[host].credit_log[0].size() > 0 ? host_ctl[host].credit_log[0][0] : -1,
             host_ctl[host].credit_log[1].size() > 0 ? host_ctl[host].credit_log[1][0] : -1,
             host_ctl[host].credit_log[2].size() > 0 ? host_ctl[host].credit_log[2][0] : -1);
    check_opening(host, host_ctl[host].reset_end_cycle, what);
  endtask

  // Port reset with the given tags outstanding and held, released after hold cycles
  task start_reset(input int host, input bit by_register, input int reads, input int hold,
                   input string what);
    slv_model_txn txns[$];
    if (reads > 0) begin
      stop_responses_of(host);
      for (int index = 0; index < reads; index++)
        txns.push_back(host_ctl[host].send(1'b0, REQ_RDNC,
                                           HPA_LINE_W'(line_addr(hpa_block(host, 0), index))));
      wait_issued(txns, 5_000, {what, ": reads before the reset"});
    end
    if (by_register) request_by_register(host);
    else vif.port_reset_req[host] <= 1'b1;
    repeat (hold) @(posedge vif.clk);
    host_ctl[host].ndr_ready_percent = -1;
    host_ctl[host].drs_ready_percent = -1;
    if (by_register) reg_write(REG_PORT_RESET, 32'h0);
    else vif.port_reset_req[host] <= 1'b0;
  endtask

  task reset_for_credits(input int host, input bit by_register, input int reads, input int hold,
                         input string what);
    start_reset(host, by_register, reads, hold, what);
    finish_reset(host, what);
    drain_events();
  endtask

  function void stop_responses_of(int host);
    host_ctl[host].ndr_ready_percent = 0;
    host_ctl[host].drs_ready_percent = 0;
  endfunction

  // First cycle in which the port's reset is seen low, sampled between clock edges
  task watch_opening(input int host, output longint opened, input string what);
    longint started;
    @(negedge vif.clk);
    if (!vif.port_reset_active[host])
      fail_now($sformatf("%0s: host port %0d already open when watched", what, host));
    started = cycle;
    do begin
      @(negedge vif.clk);
      if (cycle - started > 100_000) fail_now($sformatf("%0s: host port %0d stayed in reset", what, host));
    end while (vif.port_reset_active[host]);
    opened = cycle;
  endtask

  // Raise the link's request again in the cycle the port opens, or gap cycles later
  // Drive between clock edges, so that the request is high in the cycle that shows the port open.
  task request_at_reopen(input int host, input int gap, input int hold, input string what);
    longint opened;
    longint requested;
    watch_opening(host, opened, what);
    repeat (gap) @(negedge vif.clk);
    requested = cycle;
    vif.port_reset_req[host] <= 1'b1;

    // Reset active from the next cycle, and no credit from then on
    @(negedge vif.clk);
    model.bump("directed checks");
    if (!vif.port_reset_active[host])
      model.error($sformatf("%0s: host %0d port reset active low in cycle %0d, after a request in cycle %0d",
                            what, host, cycle, requested));
    @(negedge vif.clk);
    check_reopen(host, opened, requested, what);
    if (requested == opened) model.bump("link request in the opening cycle");
    $display("cycle %0d: %0s: host %0d opened at cycle %0d, link request in cycle %0d, REQ credits at cycles %0s",
             cycle, what, host, opened, requested, cycles_text(host_ctl[host].credit_log[0]));
    repeat (hold) @(posedge vif.clk);
    vif.port_reset_req[host] <= 1'b0;
    finish_reset(host, {what, ", second reset"});
  endtask

  // Link reset of an idle port: the cycles from the release to the opening
  task time_link_reset(input int host, input int hold, output longint delay, input string what);
    longint released;
    longint opened;
    vif.port_reset_req[host] <= 1'b1;
    repeat (hold) @(posedge vif.clk);
    vif.port_reset_req[host] <= 1'b0;
    released = cycle;
    watch_opening(host, opened, what);
    delay = opened - released;
    finish_reset(host, what);
  endtask

  // Hold a link reset and write PORT_RESET so that its request starts gap cycles after the opening
  // The aim uses the delay of a link reset just timed and the four cycles from a write's call to its
  // request. The check uses the cycles seen, whatever the aim.
  task register_at_reopen(input int host, input int hold, input longint delay, input int gap,
                          input string what);
    longint lead;
    longint opened;
    longint requested;
    bit risen;
    vif.port_reset_req[host] <= 1'b1;
    repeat (hold) @(posedge vif.clk);
    lead = delay + gap - 4;
    opened = -1;
    requested = -1;
    risen = 1'b0;
    fork
      begin
        repeat (int'((lead > 0) ? lead : 0)) @(posedge vif.clk);
        request_by_register(host);
        requested = cycle + 1;
      end
      begin
        repeat (int'((lead < 0) ? -lead : 0)) @(posedge vif.clk);
        vif.port_reset_req[host] <= 1'b0;
      end
      begin
        do begin
          @(negedge vif.clk);
          if (!vif.port_reset_active[host] && opened < 0) opened = cycle;
          if (requested >= 0 && cycle == requested + 1) risen = vif.port_reset_active[host];
        end while (requested < 0 || cycle <= requested);
      end
    join
    @(negedge vif.clk);
    model.bump("directed checks");
    if (!risen)
      model.error($sformatf("%0s: host %0d port reset active low in cycle %0d, after PORT_RESET from cycle %0d",
                            what, host, requested + 1, requested));
    if (opened >= 0) begin
      check_reopen(host, opened, requested, what);
      if (requested == opened) model.bump("PORT_RESET in the opening cycle");
    end
    $display("cycle %0d: %0s: host %0d %0s, PORT_RESET from cycle %0d, REQ credits at cycles %0s",
             cycle, what, host,
             (opened >= 0) ? $sformatf("opened at cycle %0d", opened) : "did not open before it",
             requested, (opened >= 0) ? cycles_text(host_ctl[host].credit_log[0]) : "not checked");
    repeat (int'(rng.range(1, 20))) @(posedge vif.clk);
    reg_write(REG_PORT_RESET, 32'h0);
    host_ctl[host].reset_requested = 1'b0;
    finish_reset(host, {what, ", second reset"});
    drain_events();
  endtask

  // First credits after INIT_DONE, within the cycles that the STATUS reads around its rise allow
  task measure_init_credits(input string what, input int delay);
    bit [31:0] status;
    longint last_clear;
    longint first_set;
    longint started;
    longint earliest;
    longint latest;
    longint first;
    repeat (delay) @(posedge vif.clk);
    last_clear = -1;
    started = cycle;

    // A read returns after its access phase and takes INIT_DONE in the setup cycle before it
    do begin
      reg_read(REG_STATUS, status);
      if (!status[STATUS_INIT_DONE]) last_clear = cycle - 1;
      if (cycle - started > 100_000) fail_now("INIT_DONE did not rise");
    end while (!status[STATUS_INIT_DONE]);
    first_set = cycle - 1;
    if (last_clear < 0)
      fail_now($sformatf("%0s: the first STATUS read showed INIT_DONE set, so its rise is not bounded", what));
    repeat (REQ_CREDITS + 60) @(posedge vif.clk);

    // INIT_DONE rose after last_clear and by first_set, and the first credit is two cycles after it
    earliest = last_clear + 3;
    latest = first_set + 2;
    first = host_ctl[0].credit_log[0].size() > 0 ? host_ctl[0].credit_log[0][0] : -1;
    model.bump("directed checks");
    if (first < earliest || first > latest)
      model.error($sformatf("%0s: host 0 first REQ credit at cycle %0d, STATUS setup cycles showed INIT_DONE clear at %0d and set at %0d, expected cycle %0d to %0d",
                            what, first, last_clear, first_set, earliest, latest));
    for (int host = 0; host < num_hosts; host++) check_opening(host, first - 1, what);
    $display("%0s: host 0 first REQ credit at cycle %0d, rst_n high from cycle %0d, STATUS setup cycles with INIT_DONE clear at %0d and set at %0d",
             what, first, host_ctl[0].reset_end_cycle, last_clear, first_set);
    notes.push_back($sformatf("%0s: first credit %0d cycles after rst_n, at position %0d of cycles %0d to %0d allowed by the STATUS reads",
                              what, first - host_ctl[0].reset_end_cycle, first - earliest + 1,
                              earliest, latest));
  endtask

  // The first REQ, RWD and BIRSP credits after a port reset and after INIT_DONE
  task test_edge_credit_reset_cycle();
    required = '{"opening credits checked", "reopen credits checked", "read data checked",
                 "requests abandoned", "directed checks", "link request in the opening cycle",
                 "PORT_RESET in the opening cycle"};
    min_transactions = 2;
    for (int host = 0; host < MAX_HOSTS; host++) host_ctl[host].log_credits = 1'b1;
    measure_init_credits("after power-on reset", 0);
    setup_private(1, 1'b0, WAYS_1, 0, 1'b0, 64);
    for (int host = 0; host < num_hosts; host++) host_ctl[host].quiet();

    // Each host idle, then with reads outstanding, from the link and from PORT_RESET
    for (int host = 0; host < num_hosts; host++) begin
      for (int round = 0; round < 4; round++) begin
        bit by_register;
        int reads;
        int hold;
        by_register = round[0];
        reads = round[1] ? int'(rng.range(1, 12)) : 0;
        hold = int'(rng.range(1, 40));
        reset_for_credits(host, by_register, reads, hold,
                          $sformatf("port reset of host %0d %0s, %0d reads outstanding, request held %0d cycles",
                                    host, by_register ? "by PORT_RESET" : "from the link", reads,
                                    hold));
      end
    end

    // A link request in the cycle the port opens, and one and two cycles later, on the first and last host
    for (int pick = 0; pick < 2; pick++) begin
      int host;
      host = pick ? num_hosts - 1 : 0;
      for (int round = 0; round < 4; round++) begin
        bit by_register;
        int reads;
        int gap;
        string what;
        by_register = round[0];
        reads = round[1] ? int'(rng.range(1, 12)) : 0;
        gap = (round < 2) ? 0 : round - 1;
        what = $sformatf("port reset of host %0d %0s, %0d reads outstanding, link request %0d cycles after it opens",
                         host, by_register ? "by PORT_RESET" : "from the link", reads, gap);
        start_reset(host, by_register, reads, int'(rng.range(1, 40)), what);
        request_at_reopen(host, gap, int'(rng.range(1, 20)), what);
        drain_events();
      end
    end

    // PORT_RESET from the cycle before a link reset lets the port open, from that cycle, and after
    for (int pick = 0; pick < 2; pick++) begin
      int host;
      int hold;
      longint delay;
      host = pick ? num_hosts - 1 : 0;
      hold = int'(rng.range(4, 40));
      time_link_reset(host, hold, delay,
                      $sformatf("link reset of host %0d held %0d cycles, timed", host, hold));
      for (int gap = -1; gap <= 2; gap++)
        register_at_reopen(host, hold, delay, gap,
                           $sformatf("link reset of host %0d held %0d cycles, PORT_RESET aimed %0d cycles after it opens",
                                     host, hold, gap));
    end

    // Every port at once, then every port again in its opening cycle
    for (int host = 0; host < num_hosts; host++) vif.port_reset_req[host] <= 1'b1;
    repeat (3) @(posedge vif.clk);
    for (int host = 0; host < num_hosts; host++) vif.port_reset_req[host] <= 1'b0;
    for (int host = 0; host < num_hosts; host++) finish_reset(host, "every port reset together");
    for (int host = 0; host < num_hosts; host++) vif.port_reset_req[host] <= 1'b1;
    repeat (3) @(posedge vif.clk);
    for (int host = 0; host < num_hosts; host++) vif.port_reset_req[host] <= 1'b0;
    for (int host = 0; host < num_hosts; host++) begin
      automatic int port = host;
      fork
        request_at_reopen(port, 0, 4, "every port reset together and again as it opens");
      join_none
    end
    wait fork;
    drain_events();
    for (int host = 0; host < num_hosts; host++) begin
      slv_model_txn txn;
      do_request(host, 1'b0, REQ_RDNC, line_addr(hpa_block(host, 0), 33), '0, txn);
      expect_clean(txn, "read after the ports reopened");
    end

    // Global resets, with the STATUS reads started 0, 1 and 2 cycles later in turn
    for (int round = 0; round < 3; round++) begin
      global_reset(1'b1, 3 + 4 * round);
      clear_tallies();
      measure_init_credits($sformatf("after global reset %0d", round + 1), round);
    end
    sent_all.delete();
    check_logs();
  endtask

  // Line beats one after the other under random backpressure, with idle cycles inside RWD lines
  task test_edge_beat_order();
    int paired;
    int reads;
    int gapped;
    required = '{"read data checked", "write completions checked", "memory writes matched",
                 "DRS lines paired", "RWD lines with gaps"};
    min_transactions = 2_000;
    setup_private(1, 1'b1, WAYS_1, 0, 1'b0, 48);
    for (int host = 0; host < num_hosts; host++) begin
      host_ctl[host].rwd_gap_percent = 50;
      host_ctl[host].rwd_gap_max = 6;
      host_ctl[host].drs_ready_percent = int'(rng.range(10, 90));
      host_ctl[host].ndr_ready_percent = int'(rng.range(30, 100));
      gens[host].read_percent = 50;
      $display("host %0d: DRS ready %0d%%, NDR ready %0d%%, half of the RWD lines with up to 6 idle cycles between beats",
               host, host_ctl[host].drs_ready_percent, host_ctl[host].ndr_ready_percent);
    end
    run_traffic((num_hosts >= 8) ? 400 : 1200, 2_000_000);
    paired = 0;
    reads = 0;
    gapped = 0;
    for (int host = 0; host < num_hosts; host++) begin
      paired += host_ctl[host].drs_lines_paired;
      reads += host_ctl[host].reads_done;
      gapped += host_ctl[host].rwd_gap_lines;
      host_ctl[host].rwd_gap_percent = 0;
    end
    model.count["DRS lines paired"] = paired;
    model.count["RWD lines with gaps"] = gapped;
    $display("cycle %0d: %0d DRS lines with both beats in turn of %0d reads answered, %0d RWD lines sent with idle cycles between beats",
             cycle, paired, reads, gapped);
    model.bump("directed checks");
    if (paired != reads)
      model.error($sformatf("%0d DRS lines paired, but %0d reads were answered with DRS", paired, reads));
    check_logs();
  endtask

endclass
