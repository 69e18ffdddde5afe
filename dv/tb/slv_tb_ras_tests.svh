// Top-level tests of poison, scrub, sanitize and the error record queue

class slv_tb_ras_tests extends slv_tb_regs_tests;

  // Patrol scrub registers
  localparam bit [15:0] SCRUB_START_LO = 16'h0A8;
  localparam bit [15:0] SCRUB_START_HI = 16'h0AC;
  localparam bit [15:0] SCRUB_END_LO = 16'h0B0;
  localparam bit [15:0] SCRUB_END_HI = 16'h0B4;
  localparam bit [15:0] SCRUB_POSITION_LO = 16'h0B8;
  localparam bit [15:0] SCRUB_POSITION_HI = 16'h0BC;

  // Cycles by which a scrub AR may trail its step: the port's RAS turn and AR ready
  localparam int SCRUB_AR_SLACK = 16;

  typedef struct {
    int code;
    int host;
    int tag;
    int port;
    longint line;
    bit by_host;
  } wanted_t;

  wanted_t wanted[$];
  int bad_birsp_sent[MAX_HOSTS];
  int ras_block;
  longint scrub_first;
  longint scrub_last;
  int scrub_interval;

  function new(virtual slv_tb_ctrl_if vif, int num_hosts, int num_mports, int block_shift);
    super.new(vif, num_hosts, num_mports, block_shift);
    foreach (bad_birsp_sent[host]) bad_birsp_sent[host] = 0;
  endfunction

  task run_test(string name);
    case (name)
      "ras_poison_read": test_ras_poison_read();
      "ras_poison_write_read": test_ras_poison_write_read();
      "ras_poison_coherent": test_ras_poison_coherent();
      "ras_scrub_find": test_ras_scrub_find();
      "ras_scrub_rate": test_ras_scrub_rate();
      "ras_scrub_blocks": test_ras_scrub_blocks();
      "ras_scrub_disable_between": test_ras_scrub_disable(1'b0);
      "ras_scrub_disable_inside": test_ras_scrub_disable(1'b1);
      "ras_sanitize_write_error": test_ras_sanitize_write_error();
      "ras_record_queue": test_ras_record_queue();
      "ras_inject_mem_errors": test_ras_inject_mem_errors();
      "ras_inject_dup_tag": test_ras_inject_dup_tag();
      "ras_inject_overrun": test_ras_inject_overrun();
      "ras_inject_bad_opcode": test_ras_inject_bad_opcode();
      "ras_inject_bad_birsp": test_ras_inject_bad_birsp();
      default: super.run_test(name);
    endcase
  endtask

  // One interleaved block shared by hosts 0 and 1, and private blocks for background traffic
  task setup_ras(input bit coherent, input int background_lines);
    int result;
    if (background_lines > 0) setup_private(1, 1'b0, WAYS_1, 0, 1'b0, background_lines);
    else wait_init();
    ras_block = free_block;
    set_interleave(ras_block, (num_mports >= 4) ? WAYS_4 : WAYS_2, 1);
    for (int host = 0; host < 2; host++)
      set_range(host, 1, 1'b1, hpa_block(host, 1), hpa_block(host, 1), ras_block, result);
    fm_command(CMD_ADD, ras_block, 8'b11, coherent, WAYS_1, 0, result);
    if (result != CMD_DONE) model.error($sformatf("ADD of block %0d gave %0d", ras_block, result));
    $display("cycle %0d: block %0d for hosts 0 and 1 (%0s), %0d-way interleave", cycle, ras_block,
             coherent ? "shared-coherent" : "private", model.blocks.ways_count(
             model.blocks.group_ways[model.blocks.group_of(ras_block)]));
  endtask

  function longint ras_line(int host, longint offset);
    return line_addr(hpa_block(host, 1), offset);
  endfunction

  function longint ras_device_line(longint offset);
    return (longint'(ras_block) << lines_shift) | offset;
  endfunction

  // Make every read of a line of the shared block fail in memory
  task poison_in_memory(input longint offset, output int port, output longint channel_addr);
    model.map.to_channel(ras_device_line(offset), port, channel_addr);
    model.inject_read_error(port, channel_addr);
  endtask

  // Records the run must leave, by host and tag or by memory port and line
  function void want_host(error_code_e code, int host, int tag);
    wanted_t entry;
    entry = '{code: int'(code), host: host, tag: tag, port: 0, line: 0, by_host: 1'b1};
    wanted.push_back(entry);
  endfunction

  function void want_place(error_code_e code, int port, longint line);
    wanted_t entry;
    entry = '{code: int'(code), host: 0, tag: 0, port: port, line: line, by_host: 1'b0};
    wanted.push_back(entry);
  endfunction

  // Note the record that an answered request must leave
  function void note(slv_model_txn txn);
    if (!txn.done) return;
    if (txn.resp_drs && txn.resp_poison) want_host(ERR_POISON_READ, txn.host, int'(txn.tag));
    if (!txn.resp_drs && txn.resp_status == STATUS_WRITE_ERR)
      want_host(ERR_WRITE, txn.host, int'(txn.tag));
  endfunction

  task request(input int host, input bit rwd, input int opcode, input longint addr,
               input slv_line_t data, input bit [1:0] poison_beats, output slv_model_txn txn);
    txn = host_ctl[host].send(rwd, 3'(opcode), HPA_LINE_W'(addr), data, poison_beats);
    wait_txn(txn, 20_000);
    note(txn);
  endtask

  function void expect_poison(slv_model_txn txn, string what);
    model.bump("directed checks");
    if (!txn.done || !txn.resp_drs || !txn.resp_poison)
      model.error($sformatf("%0s: %0s, expected a poisoned DRS, got %0s%0s", txn.describe(), what,
                            txn.resp_drs ? "DRS" : "NDR ",
                            txn.resp_drs ? (txn.resp_poison ? " (poisoned)" : " (clean)")
                                         : status_name(txn.resp_status)));
  endfunction

  function void expect_clean(slv_model_txn txn, string what);
    model.bump("directed checks");
    if (!txn.done || !txn.resp_drs || txn.resp_poison)
      model.error($sformatf("%0s: %0s, expected clean DRS data", txn.describe(), what));
  endfunction

  // Every record drained must be wanted, and every wanted record drained
  function void match_records();
    bit used[];
    int unmatched;
    used = new[records.size()];
    unmatched = 0;
    foreach (wanted[w]) begin
      bit found;
      found = 1'b0;
      foreach (records[r]) begin
        if (used[r] || records[r].code != wanted[w].code) continue;
        if (wanted[w].by_host ? (records[r].host == wanted[w].host && records[r].tag == wanted[w].tag)
                              : (records[r].port == wanted[w].port && records[r].line == wanted[w].line)) begin
          used[r] = 1'b1;
          found = 1'b1;
          break;
        end
      end
      if (!found) begin
        unmatched++;
        if (wanted[w].by_host)
          model.error($sformatf("no error record of code %0d for host %0d tag %0d", wanted[w].code,
                                wanted[w].host, wanted[w].tag));
        else
          model.error($sformatf("no error record of code %0d for memory port %0d line 0x%0h",
                                wanted[w].code, wanted[w].port, wanted[w].line));
      end
    end
    foreach (records[r]) begin
      if (!used[r])
        model.error($sformatf("unexpected error record code %0d host %0d tag %0d port %0d line 0x%0h",
                              records[r].code, records[r].host, records[r].tag, records[r].port,
                              records[r].line));
    end
    if (unmatched == 0 && wanted.size() > 0) model.bump("error record fields checked");
  endfunction

  function int wanted_count(error_code_e code);
    int total;
    total = 0;
    foreach (wanted[w]) if (wanted[w].code == int'(code)) total++;
    return total;
  endfunction

  // Compare the event log and the error records with what the run caused
  task check_ras_logs(input int overflow_expected);
    bit [31:0] word;
    int seen;
    drain_events();
    drain_records();
    reg_read(REG_EVENT_OVERFLOW, word);
    if (word[15:0] != 0) model.error($sformatf("%0d events lost to a full log", word[15:0]));
    for (int host = 0; host < num_hosts; host++) begin
      check_event_count(EVT_DUP_TAG, host, host_ctl[host].dups_sent);
      check_event_count(EVT_CREDIT_OVERRUN, host, host_ctl[host].overruns_sent);
      check_event_count(EVT_PORT_RESET, host, host_ctl[host].resets_seen);
      check_event_count(EVT_BAD_BIRSP, host, bad_birsp_sent[host]);
    end
    seen = events_seen.exists(EVT_RANGE_REFUSED) ? events_seen[EVT_RANGE_REFUSED] : 0;
    if (seen != 0) model.error($sformatf("%0d RANGE_REFUSED events, expected none", seen));
    if (model.commands.size() != 0)
      model.error($sformatf("%0d commands have no result event", model.commands.size()));
    model.bump("event log checked");

    // Record counts against the memory model, then every record's fields
    reg_read(REG_ERROR_OVERFLOW, word);
    if (int'(word[15:0]) != overflow_expected)
      model.error($sformatf("ERROR_OVERFLOW reads %0d, expected %0d", word[15:0], overflow_expected));
    foreach (model.ras.expected[i])
      want_place(error_code_e'(model.ras.expected[i].code), model.ras.expected[i].port,
                 model.ras.expected[i].line);
    model.ras.expected.delete();
    if (wanted_count(ERR_POISON_READ) != mem_ctl.read_errors)
      model.error($sformatf("%0d poisoned DRS lines for %0d failed host reads in memory",
                            wanted_count(ERR_POISON_READ), mem_ctl.read_errors));
    if (wanted_count(ERR_WRITE) != mem_ctl.write_errors)
      model.error($sformatf("%0d failed writes expected a record, memory failed %0d",
                            wanted_count(ERR_WRITE), mem_ctl.write_errors));
    if (overflow_expected == 0) match_records();
    reg_read(REG_ERROR_COUNT, word);
    if (word[4:0] != 0) model.error($sformatf("ERROR_COUNT reads %0d after draining", word[4:0]));
    model.bump("error records checked");
  endtask

  task start_background();
    for (int host = 0; host < num_hosts; host++) begin
      gens[host].limit = -1;
      host_ctl[host].gen = gens[host];
    end
  endtask

  task stop_background();
    stop_generators();
    wait_idle(50_000);
  endtask

  // A line that fails in memory reaches only its readers, each read logged once
  task test_ras_poison_read();
    slv_model_txn txn;
    slv_model_txn batch[$];
    int port;
    longint channel_addr;
    slv_line_t data;
    required = '{"poisoned reads checked", "read data checked", "directed checks",
                 "error record fields checked"};
    min_transactions = 200;
    setup_ras(1'b0, 64);
    poison_in_memory(5, port, channel_addr);
    $display("cycle %0d: reads of device line 0x%0h (port %0d channel 0x%0h) fail in memory", cycle,
             ras_device_line(5), port, channel_addr);
    data = rng.line();
    request(0, 1'b1, RWD_WRNC, ras_line(0, 6), data, 2'b00, txn);
    expect_status(txn, STATUS_OK, "write next to the failing line");
    start_background();

    // Each opcode from both hosts, one at a time
    for (int host = 0; host < 2; host++) begin
      for (int opcode = REQ_RDNC; opcode <= REQ_RDE; opcode++) begin
        request(host, 1'b0, opcode, ras_line(host, 5), '0, 2'b00, txn);
        expect_poison(txn, "read of a line that fails in memory");
      end
    end

    // Failing and clean reads interleaved, and DECERR in place of SLVERR
    for (int round = 0; round < 2; round++) begin
      mem_ctl.error_resp = round ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
      batch.delete();
      for (int index = 0; index < 8; index++) begin
        int host;
        host = index % 2;
        batch.push_back(host_ctl[host].send(1'b0, REQ_RDNC,
                                            HPA_LINE_W'(ras_line(host, index[1] ? 5 : 6))));
        batch.push_back(host_ctl[host].send(1'b0, REQ_RDS, HPA_LINE_W'(ras_line(host, 4))));
      end
      foreach (batch[i]) begin
        wait_txn(batch[i], 20_000);
        note(batch[i]);
        if (batch[i].addr[5:0] == 6'd5) expect_poison(batch[i], "read of the failing line in a batch");
        else expect_clean(batch[i], "read of a neighbouring line in a batch");
      end
    end
    mem_ctl.error_resp = AXI_RESP_SLVERR;
    request(0, 1'b0, REQ_RDNC, ras_line(0, 6), '0, 2'b00, txn);
    expect_data(txn, data, "neighbour of the failing line");
    stop_background();
    check_ras_logs(0);
  endtask

  // A poisoned write reads back poisoned to every reader until a clean write
  task test_ras_poison_write_read();
    slv_model_txn txn;
    slv_line_t data;
    required = '{"poisoned reads checked", "read data checked", "directed checks",
                 "memory writes matched", "error record fields checked"};
    min_transactions = 25;
    setup_ras(1'b0, 0);
    for (int beats = 1; beats <= 3; beats++) begin
      longint offset;
      offset = longint'(16 + beats);
      request(0, 1'b1, RWD_WRNC, ras_line(0, offset), rng.line(), 2'(beats), txn);
      expect_status(txn, STATUS_OK, $sformatf("write with poison on beats %0b", beats));
      for (int round = 0; round < 2; round++) begin
        for (int host = 0; host < 2; host++) begin
          request(host, 1'b0, (round == 0) ? REQ_RDNC : REQ_RDS, ras_line(host, offset), '0,
                  2'b00, txn);
          expect_poison(txn, $sformatf("read after a write poisoned on beats %0b", beats));
        end
      end
      request(0, 1'b0, REQ_RDNC, ras_line(0, offset + 8), '0, 2'b00, txn);
      expect_data(txn, '0, "line next to a poisoned one");

      // A clean write ends the poison, from either owner
      data = rng.line();
      request(beats % 2, 1'b1, RWD_WRNC, ras_line(beats % 2, offset), data, 2'b00, txn);
      expect_status(txn, STATUS_OK, "clean write over a poisoned line");
      for (int host = 0; host < 2; host++) begin
        request(host, 1'b0, REQ_RDE, ras_line(host, offset), '0, 2'b00, txn);
        expect_data(txn, data, "read after the clean write");
      end
    end
    check_ras_logs(0);
  endtask

  // A coherent read of a failing line, with back-invalidates on the way
  task test_ras_poison_coherent();
    slv_model_txn txn;
    int port;
    longint channel_addr;
    longint offsets[2];
    required = '{"poisoned reads checked", "read data checked", "directed checks",
                 "error record fields checked"};
    min_transactions = 16;
    setup_ras(1'b1, 0);
    for (int host = 0; host < 2; host++) host_ctl[host].allow_bisnp = 1'b1;
    offsets = '{33, 34};
    poison_in_memory(offsets[0], port, channel_addr);
    for (int round = 0; round < 2; round++) begin
      foreach (offsets[i]) begin
        int bisnp_before;
        longint offset;
        offset = offsets[i];

        // Host 0 shares, host 1 takes ownership over it, host 0 reads without a copy
        request(0, 1'b0, REQ_RDS, ras_line(0, offset), '0, 2'b00, txn);
        if (i == 0) expect_poison(txn, "RdS of a line that fails in memory");
        else expect_clean(txn, "RdS of a clean line");
        bisnp_before = host_ctl[0].bisnp_seen;
        request(1, 1'b0, REQ_RDE, ras_line(1, offset), '0, 2'b00, txn);
        if (i == 0) expect_poison(txn, "RdE over a sharer of a line that fails in memory");
        else expect_clean(txn, "RdE over a sharer of a clean line");
        model.bump("directed checks");
        if (host_ctl[0].bisnp_seen == bisnp_before)
          model.error($sformatf("RdE of host 1 over host 0's shared copy of line %0d sent no BIInv", offset));
        bisnp_before = host_ctl[1].bisnp_seen;
        request(0, 1'b0, REQ_RDNC, ras_line(0, offset), '0, 2'b00, txn);
        if (i == 0) expect_poison(txn, "RdNC of a line owned by another host that fails in memory");
        else expect_clean(txn, "RdNC of a clean line owned by another host");
        model.bump("directed checks");
        if (host_ctl[1].bisnp_seen == bisnp_before)
          model.error($sformatf("RdNC of host 0 against host 1's ownership of line %0d sent no BIInv",
                                offset));
        request(1, 1'b0, REQ_RDS, ras_line(1, offset), '0, 2'b00, txn);
        if (i == 0) expect_poison(txn, "RdS by the recorded owner of a failing line");
        else expect_clean(txn, "RdS by the recorded owner of a clean line");
      end
    end
    check_ras_logs(0);
  endtask

  // Scrub registers and the model's copy of them
  task program_scrub(input bit enable, input longint first, input longint last, input int interval);
    scrub_first = first;
    scrub_last = last;
    scrub_interval = interval;
    reg_write(SCRUB_START_LO, first[31:0]);
    reg_write(SCRUB_START_HI, 32'(first[32]));
    reg_write(SCRUB_END_LO, last[31:0]);
    reg_write(SCRUB_END_HI, 32'(last[32]));
    reg_write(REG_SCRUB_INTERVAL, 32'(interval));
    reg_write(REG_SCRUB_CTRL, 32'(enable));
    model.ras.set_registers(enable, first, last, interval, cycle);
    $display("cycle %0d: scrub %0s over device lines 0x%0h to 0x%0h every %0d cycles", cycle,
             enable ? "on" : "off", first, last, interval);
  endtask

  task scrub_enable(input bit enable);
    reg_write(REG_SCRUB_CTRL, 32'(enable));
    model.ras.set_registers(enable, scrub_first, scrub_last, scrub_interval, cycle);
  endtask

  task scrub_set_interval(input int interval);
    scrub_interval = interval;
    reg_write(REG_SCRUB_INTERVAL, 32'(interval));
    model.ras.set_registers(model.ras.enabled, scrub_first, scrub_last, interval, cycle);
  endtask

  task read_position(output longint position);
    bit [31:0] low;
    bit [31:0] high;
    reg_read(SCRUB_POSITION_LO, low);
    reg_read(SCRUB_POSITION_HI, high);
    position = {high[0], low};
  endtask

  task wait_scrub_reads(input int count, input longint limit);
    longint started;
    started = cycle;
    while (model.ras.reads.size() < count) begin
      @(posedge vif.clk);
      if (cycle - started > limit)
        fail_now($sformatf("%0d scrub reads after %0d cycles, waiting for %0d", model.ras.reads.size(),
                           limit, count));
    end
  endtask

  task wait_scrub_idle(input longint limit);
    longint started;
    started = cycle;
    while (model.ras.outstanding > 0) begin
      @(posedge vif.clk);
      if (cycle - started > limit) fail_now($sformatf("scrub read outstanding after %0d cycles", limit));
    end
  endtask

  // Stop the walk between reads: pause at interval 0, let the read finish, clear ENABLE
  task scrub_stop();
    scrub_set_interval(0);
    repeat (SCRUB_AR_SLACK) @(posedge vif.clk);
    wait_scrub_idle(5_000);
    scrub_enable(1'b0);
  endtask

  // The scrub finds lines that fail in memory and logs each failing read
  task test_ras_scrub_find();
    slv_model_txn txn;
    int port;
    longint channel_addr;
    longint position;
    int passes;
    required = '{"scrub reads checked", "poisoned reads checked", "directed checks",
                 "error record fields checked"};
    min_transactions = 2;
    setup_ras(1'b0, 0);
    poison_in_memory(5, port, channel_addr);
    request(0, 1'b1, RWD_WRNC, ras_line(0, 40), rng.line(), 2'b01, txn);
    expect_status(txn, STATUS_OK, "poisoned write");

    // From the last lines of a free block into the first 64 lines of the shared block
    program_scrub(1'b1, ras_device_line(0) - 8, ras_device_line(47), 4);
    passes = 0;
    for (int pass = 0; pass < 2; pass++) begin
      wait_scrub_reads(48 * (pass + 1), 40_000);
      read_position(position);
      model.bump("directed checks");
      if (position < scrub_first || position > scrub_last)
        model.error($sformatf("SCRUB_POSITION reads 0x%0h, outside 0x%0h to 0x%0h", position,
                              scrub_first, scrub_last));
      if (pass == 0) begin
        request(1, 1'b0, REQ_RDNC, ras_line(1, 5), '0, 2'b00, txn);
        expect_poison(txn, "host read of a line the scrub also reads");
      end
      passes++;
    end
    scrub_stop();
    model.bump("directed checks");
    if (model.ras.expected.size() < 2 * passes)
      model.error($sformatf("%0d failing scrub reads in %0d passes over two failing lines",
                            model.ras.expected.size(), passes));
    notes.push_back($sformatf("%0d scrub reads, %0d failed", model.ras.reads.size(),
                              model.ras.expected.size()));
    check_ras_logs(0);
  endtask

  // The walk looks each block up, skips a free one and maps every block through its own group
  task test_ras_scrub_blocks();
    int result;
    int blocks[2];
    longint offsets[2];
    required = '{"scrub reads checked", "directed checks", "error record fields checked"};
    min_transactions = 0;
    setup_ras(1'b0, 0);
    blocks = '{ras_block + 2, ras_block + 4};
    offsets = '{longint'((1 << lines_shift) - 3), 3};
    set_interleave(blocks[1], WAYS_2, 2);
    foreach (blocks[i]) begin
      int port;
      longint channel_addr;
      fm_command(CMD_ADD, blocks[i], 8'b01, 1'b0, WAYS_1, 0, result);
      model.map.to_channel((longint'(blocks[i]) << lines_shift) | offsets[i], port, channel_addr);
      model.inject_read_error(port, channel_addr);
    end

    // The last lines of one block, a free block, the first lines of a block of the next group
    program_scrub(1'b1, (longint'(blocks[0] + 1) << lines_shift) - 8,
                  (longint'(blocks[1]) << lines_shift) + 7, 2);
    for (int pass = 1; pass <= 3; pass++) begin
      longint position;
      wait_scrub_reads(16 * pass, 40_000);
      read_position(position);
      model.bump("directed checks");
      if (position < scrub_first || position > scrub_last)
        model.error($sformatf("SCRUB_POSITION reads 0x%0h, outside 0x%0h to 0x%0h", position,
                              scrub_first, scrub_last));
    end
    scrub_stop();
    model.bump("directed checks");
    if (model.ras.expected.size() < 4)
      model.error($sformatf("%0d failing scrub reads in three passes over two failing lines",
                            model.ras.expected.size()));
    notes.push_back($sformatf("%0d scrub reads, %0d failed", model.ras.reads.size(),
                              model.ras.expected.size()));
    check_ras_logs(0);
  endtask

  // Scrub reads per port stay within one per interval
  task test_ras_scrub_rate();
    int intervals[$];
    required = '{"scrub reads checked", "directed checks"};
    min_transactions = 0;
    setup_ras(1'b0, 0);
    intervals = '{1, 150, 400, 1000};
    foreach (intervals[i]) begin
      longint window;
      longint started;
      int bound;
      int floor_reads;
      int total;
      window = 6_000;
      program_scrub(1'b1, ras_device_line(0), ras_device_line(255), intervals[i]);
      repeat (300) @(posedge vif.clk);
      started = cycle;
      repeat (window) @(posedge vif.clk);
      bound = int'((window + SCRUB_AR_SLACK) / intervals[i]) + 1;
      floor_reads = int'(window / (intervals[i] + 200)) - 2;
      total = model.ras.reads_between(started, cycle, -1);
      $display("interval %0d: %0d scrub reads in %0d cycles (at most %0d allowed)", intervals[i],
               total, window, bound);
      notes.push_back($sformatf("interval %0d: %0d scrub reads in %0d cycles", intervals[i], total,
                                window));
      for (int port = -1; port < num_mports; port++) begin
        int count;
        count = model.ras.reads_between(started, cycle, port);
        model.bump("directed checks");
        if (count > bound)
          model.error($sformatf("interval %0d: %0d scrub reads %0s in %0d cycles, at most %0d allowed",
                                intervals[i], count,
                                port < 0 ? "in all" : $sformatf("on port %0d", port), window, bound));
        if (port >= 0) $display("  port %0d: %0d scrub reads", port, count);
      end
      if (total < floor_reads)
        model.error($sformatf("interval %0d: only %0d scrub reads in %0d cycles", intervals[i], total,
                              window));
      scrub_stop();
    end
    check_ras_logs(0);
  endtask

  // Clearing ENABLE returns the walk to its first line, with or without a read in flight. With
  // a read in flight, every other round sets ENABLE again before that read has completed.
  task test_ras_scrub_disable(input bit in_flight);
    longint position;
    int interval;
    required = '{"scrub reads checked", "directed checks"};
    min_transactions = 0;
    setup_ras(1'b0, 0);
    interval = in_flight ? 1 : 600;
    program_scrub(1'b1, ras_device_line(0) - 4, ras_device_line(127), interval);
    for (int round = 0; round < 4; round++) begin
      int reads_before;
      longint read_cycle;
      reads_before = model.ras.reads.size();
      wait_scrub_reads(reads_before + 2 + round, 100_000);

      // Inside: a few cycles into a read. Between: once the read has finished.
      if (in_flight) begin
        read_cycle = model.ras.reads[model.ras.reads.size() - 1].cycle;
        while (cycle < read_cycle + 4 + round) @(posedge vif.clk);
      end else begin
        wait_scrub_idle(5_000);
        repeat (20) @(posedge vif.clk);
      end
      model.bump("directed checks");
      if ((model.ras.outstanding > 0) != in_flight)
        model.error($sformatf("round %0d: a scrub read is%0s in flight when ENABLE is cleared",
                              round, in_flight ? " not" : ""));
      $display("cycle %0d: clearing ENABLE after %0d scrub reads, %0d in flight", cycle,
               model.ras.reads.size(), model.ras.outstanding);
      scrub_enable(1'b0);
      read_position(position);
      model.bump("directed checks");
      if (position != scrub_first)
        model.error($sformatf("round %0d: SCRUB_POSITION reads 0x%0h right after ENABLE was cleared, expected the first line 0x%0h",
                              round, position, scrub_first));
      if (in_flight && round % 2 == 1) begin
        reads_before = model.ras.reads.size();
        scrub_enable(1'b1);
        model.bump("directed checks");
        if (model.ras.outstanding == 0)
          model.error($sformatf("round %0d: the scrub read finished before ENABLE was set again",
                                round));
        $display("cycle %0d: ENABLE set again with %0d scrub read in flight", cycle,
                 model.ras.outstanding);
        wait_scrub_reads(reads_before + 2, 20_000);
        continue;
      end
      wait_scrub_idle(5_000);
      repeat (300) @(posedge vif.clk);
      read_position(position);
      model.bump("directed checks");
      if (position != scrub_first)
        model.error($sformatf("round %0d: SCRUB_POSITION reads 0x%0h with the scrub stopped, expected the first line 0x%0h",
                              round, position, scrub_first));
      reads_before = model.ras.reads.size();
      scrub_enable(1'b1);
      wait_scrub_reads(reads_before + 1, 20_000);
    end
    scrub_stop();
    check_ras_logs(0);
  endtask

  // Device line of the shared block on a port, past the first lines of that port
  function longint line_on_port(int port, longint from);
    for (longint offset = from; offset < (longint'(1) << lines_shift); offset++) begin
      int line_port;
      longint channel_addr;
      model.map.to_channel(ras_device_line(offset), line_port, channel_addr);
      if (line_port == port) return offset;
    end
    return -1;
  endfunction

  task fail_sanitize_lines(input longint from, ref longint keys[$]);
    keys.delete();
    for (int port = 0; port < num_mports; port += (num_mports >= 4) ? 2 : 1) begin
      longint offset;
      int line_port;
      longint channel_addr;
      offset = line_on_port(port, from + port * 17);
      model.map.to_channel(ras_device_line(offset), line_port, channel_addr);
      model.inject_write_error(line_port, channel_addr);
      keys.push_back(channel_key(line_port, channel_addr >> LINE_SHIFT));
      $display("cycle %0d: sanitize write of device line 0x%0h (port %0d channel 0x%0h) will fail",
               cycle, ras_device_line(offset), line_port, channel_addr);
    end
  endtask

  task heal(ref longint keys[$]);
    foreach (keys[i]) model.write_error_lines.delete(keys[i]);
    keys.delete();
  endtask

  // A failed sanitize write is logged with its port and block, and the command completes
  task test_ras_sanitize_write_error();
    int result;
    slv_model_txn txn;
    longint keys[$];
    required = '{"sanitize write errors", "sanitized blocks checked", "directed checks",
                 "error record fields checked"};
    min_transactions = 3;
    wait_init();
    ras_block = free_block;
    set_interleave(ras_block, (num_mports >= 4) ? WAYS_4 : WAYS_2, 0);
    for (int host = 0; host < 2; host++)
      set_range(host, 1, 1'b1, hpa_block(host, 1), hpa_block(host, 1), ras_block, result);

    // ADD of a block not sanitized since reset
    fail_sanitize_lines(100, keys);
    fm_command(CMD_ADD, ras_block, 8'b01, 1'b0, WAYS_1, 0, result);
    model.bump("directed checks");
    if (result != CMD_DONE) model.error($sformatf("ADD with a failing sanitize write gave %0d", result));
    heal(keys);
    request(0, 1'b1, RWD_WRNC, ras_line(0, 3), rng.line(), 2'b00, txn);
    expect_status(txn, STATUS_OK, "write after the ADD");

    // MOVE, then RELEASE
    fail_sanitize_lines(300, keys);
    fm_command(CMD_MOVE, ras_block, 8'b10, 1'b0, WAYS_1, 0, result);
    model.bump("directed checks");
    if (result != CMD_DONE) model.error($sformatf("MOVE with a failing sanitize write gave %0d", result));
    heal(keys);
    request(1, 1'b0, REQ_RDNC, ras_line(1, 3), '0, 2'b00, txn);
    expect_data(txn, '0, "gaining host reads a sanitized line");
    fail_sanitize_lines(700, keys);
    fm_command(CMD_RELEASE, ras_block, 8'b0, 1'b0, WAYS_1, 0, result);
    model.bump("directed checks");
    if (result != CMD_DONE) model.error($sformatf("RELEASE with a failing sanitize write gave %0d", result));
    heal(keys);
    request(1, 1'b0, REQ_RDNC, ras_line(1, 3), '0, 2'b00, txn);
    expect_status(txn, STATUS_ACCESS_ERR, "read of the released block");
    notes.push_back($sformatf("%0d failed sanitize writes", model.ras.sanitize_errors));
    check_ras_logs(0);
  endtask

  // Sixteen records fill the queue, later ones are counted as lost, and the interrupt follows
  task test_ras_record_queue();
    slv_model_txn reads[$];
    slv_model_txn txn;
    int port;
    longint channel_addr;
    bit [31:0] word;
    bit [31:0] low;
    int total;
    required = '{"poisoned reads checked", "directed checks"};
    min_transactions = 20;
    total = 20;
    setup_ras(1'b0, 0);
    check_ras_logs(0);
    poison_in_memory(7, port, channel_addr);
    reg_write(REG_IRQ_STATUS, 32'hF);
    reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_ERROR));
    repeat (4) @(posedge vif.clk);
    model.bump("directed checks");
    if (vif.irq) model.error("irq is high with the error record queue empty");

    // One read at a time, so the records keep the order of the reads
    for (int index = 0; index < total; index++) begin
      request(index % 2, 1'b0, REQ_RDNC, ras_line(index % 2, 7), '0, 2'b00, txn);
      expect_poison(txn, "read of a failing line");
      reads.push_back(txn);
      repeat (8) @(posedge vif.clk);
      reg_read(REG_ERROR_COUNT, word);
      model.bump("directed checks");
      if (int'(word[4:0]) != ((index + 1 < 16) ? index + 1 : 16))
        model.error($sformatf("ERROR_COUNT reads %0d after %0d failed reads", word[4:0], index + 1));
      if (index == 0) begin
        repeat (2) @(posedge vif.clk);
        if (!vif.irq) model.error("irq is low with a record queued and ERROR enabled");
      end
    end
    reg_read(REG_ERROR_OVERFLOW, word);
    model.bump("directed checks");
    if (int'(word[15:0]) != total - 16)
      model.error($sformatf("ERROR_OVERFLOW reads %0d after %0d records into a queue of 16", word[15:0],
                            total));

    // The status bit sets again at once while records are queued
    reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_ERROR));
    reg_read(REG_IRQ_STATUS, word);
    model.bump("directed checks");
    if (!word[IRQ_ERROR]) model.error("IRQ_STATUS.ERROR stays clear after W1C with records queued");
    if (!vif.irq) model.error("irq fell after W1C with records still queued");

    // Pop the first sixteen in order; ERROR_LO alone pops nothing
    for (int index = 0; index < 16; index++) begin
      reg_read(REG_ERROR_LO, low);
      reg_read(REG_ERROR_LO, low);
      reg_read(REG_ERROR_COUNT, word);
      model.bump("directed checks");
      if (int'(word[4:0]) != 16 - index)
        model.error($sformatf("ERROR_COUNT reads %0d before pop %0d", word[4:0], index));
      reg_read(REG_ERROR_HI, word);
      if (!word[31] || word[30:28] != 3'(ERR_POISON_READ) || int'(word[26:24]) != reads[index].host
          || int'(word[22:16]) != int'(reads[index].tag))
        model.error($sformatf("record %0d reads 0x%0h, expected VALID POISON_READ host %0d tag %0d",
                              index, word, reads[index].host, reads[index].tag));
      else model.bump("queued records checked");
    end
    reg_read(REG_ERROR_HI, word);
    model.bump("directed checks");
    if (word[31]) model.error($sformatf("ERROR_HI reads 0x%0h with the queue drained", word));
    reg_read(REG_ERROR_COUNT, word);
    if (word[4:0] != 0) model.error($sformatf("ERROR_COUNT reads %0d with the queue drained", word[4:0]));
    reg_read(REG_ERROR_OVERFLOW, word);
    if (int'(word[15:0]) != total - 16)
      model.error($sformatf("ERROR_OVERFLOW reads %0d after draining, expected %0d", word[15:0],
                            total - 16));

    // W1C now clears, and irq follows a cycle later
    reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_ERROR));
    reg_read(REG_IRQ_STATUS, word);
    model.bump("directed checks");
    if (word[IRQ_ERROR]) model.error("IRQ_STATUS.ERROR still set after W1C with the queue empty");
    repeat (2) @(posedge vif.clk);
    if (vif.irq) model.error("irq still high after IRQ_STATUS.ERROR was cleared");

    // With ERROR disabled the status bit sets but irq stays low
    reg_write(REG_IRQ_ENABLE, 32'h0);
    request(0, 1'b0, REQ_RDNC, ras_line(0, 7), '0, 2'b00, txn);
    expect_poison(txn, "read of a failing line with the interrupt disabled");
    repeat (8) @(posedge vif.clk);
    reg_read(REG_IRQ_STATUS, word);
    model.bump("directed checks");
    if (!word[IRQ_ERROR]) model.error("IRQ_STATUS.ERROR clear with a record queued");
    if (vif.irq) model.error("irq high with IRQ_ENABLE.ERROR clear");
    reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_ERROR));
    repeat (2) @(posedge vif.clk);
    if (!vif.irq) model.error("irq low after IRQ_ENABLE.ERROR was set with a record queued");
    records.delete();
    records_seen.delete();
    drain_records();
    model.bump("directed checks");
    if (records.size() != 1 || records[0].code != int'(ERR_POISON_READ) || records[0].host != 0
        || records[0].tag != int'(txn.tag))
      model.error($sformatf("%0d records after the last read, expected one POISON_READ for host 0 tag %0d",
                            records.size(), txn.tag));
    reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_ERROR));
    repeat (2) @(posedge vif.clk);
    if (vif.irq) model.error("irq still high after the last record was popped and cleared");
    reg_write(REG_IRQ_ENABLE, 32'h0);
    drain_events();
  endtask

  // Read and write failures in memory, SLVERR and DECERR
  task test_ras_inject_mem_errors();
    slv_model_txn txn;
    int port;
    longint channel_addr;
    slv_line_t data;
    required = '{"poisoned reads checked", "write completions checked", "directed checks",
                 "error record fields checked"};
    min_transactions = 16;
    setup_ras(1'b0, 0);
    poison_in_memory(9, port, channel_addr);
    model.map.to_channel(ras_device_line(10), port, channel_addr);
    model.inject_write_error(port, channel_addr);
    data = rng.line();
    request(0, 1'b1, RWD_WRNC, ras_line(0, 11), data, 2'b00, txn);
    for (int round = 0; round < 2; round++) begin
      mem_ctl.error_resp = round ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
      for (int host = 0; host < 2; host++) begin
        request(host, 1'b0, REQ_RDNC, ras_line(host, 9), '0, 2'b00, txn);
        expect_poison(txn, "read answered with an error response");
        request(host, 1'b1, RWD_WRNC, ras_line(host, 10), rng.line(), 2'b00, txn);
        expect_status(txn, STATUS_WRITE_ERR, "write answered with an error response");
        request(host, 1'b1, RWD_WRNC, ras_line(host, 10), rng.line(), 2'b11, txn);
        expect_status(txn, STATUS_WRITE_ERR, "poisoned write answered with an error response");
        request(host, 1'b0, REQ_RDNC, ras_line(host, 11), '0, 2'b00, txn);
        expect_data(txn, data, "line next to the failing ones");
      end
    end
    mem_ctl.error_resp = AXI_RESP_SLVERR;
    check_ras_logs(0);
  endtask

  // A duplicate tag is dropped, logged and its credit returned
  task test_ras_inject_dup_tag();
    slv_model_txn first;
    slv_model_txn dup;
    slv_model_txn txn;
    bit [31:0] word;
    required = '{"read data checked", "write completions checked", "directed checks",
                 "error record fields checked"};
    min_transactions = 10;
    setup_ras(1'b0, 0);
    reg_write(REG_IRQ_STATUS, 32'hF);
    for (int round = 0; round < 4; round++) begin
      bit first_rwd;
      bit dup_rwd;
      int answered_before;
      first_rwd = round[0];
      dup_rwd = round[1];

      // Hold the first request's response back so that its tag stays outstanding
      host_ctl[0].ndr_ready_percent = 0;
      host_ctl[0].drs_ready_percent = 0;
      first = host_ctl[0].send(first_rwd, first_rwd ? RWD_WRNC : REQ_RDNC,
                               HPA_LINE_W'(ras_line(0, round)), rng.line());
      while (!first.issued) @(posedge vif.clk);
      dup = host_ctl[0].send(dup_rwd, dup_rwd ? RWD_WRNC : REQ_RDNC,
                             HPA_LINE_W'(ras_line(0, 8 + round)), rng.line());
      dup.want_tag = int'(first.tag);
      dup.dup = 1'b1;
      while (!dup.issued) @(posedge vif.clk);
      want_host(ERR_PROTOCOL, 0, int'(first.tag));
      repeat (100) @(posedge vif.clk);
      reg_read(REG_IRQ_STATUS, word);
      model.bump("directed checks");
      if (!word[IRQ_EVENT] || !word[IRQ_ERROR])
        model.error($sformatf("IRQ_STATUS reads 0x%0h after a duplicate tag, expected EVENT and ERROR",
                              word));
      host_ctl[0].ndr_ready_percent = -1;
      host_ctl[0].drs_ready_percent = -1;
      answered_before = host_ctl[0].reads_done + host_ctl[0].writes_done;
      wait_txn(first, 20_000);
      repeat (200) @(posedge vif.clk);
      model.bump("directed checks");
      if (dup.done) model.error($sformatf("duplicate of tag %0d was answered", first.tag));
      if (host_ctl[0].reads_done + host_ctl[0].writes_done != answered_before + 1)
        model.error($sformatf("tag %0d answered %0d times", first.tag,
                              host_ctl[0].reads_done + host_ctl[0].writes_done - answered_before));
      if (host_ctl[0].req_credits != REQ_CREDITS || host_ctl[0].rwd_credits != RWD_CREDITS)
        model.error($sformatf("host 0 holds %0d REQ and %0d RWD credits after a dropped duplicate",
                              host_ctl[0].req_credits, host_ctl[0].rwd_credits));
      drain_events();
      drain_records();
      reg_write(REG_IRQ_STATUS, 32'hF);
    end

    // The tags and credits still serve a full burst
    for (int index = 0; index < 3 * REQ_CREDITS; index++)
      void'(host_ctl[0].send(1'b0, REQ_RDNC, HPA_LINE_W'(ras_line(0, index))));
    wait_idle(20_000);
    check_ras_logs(0);
  endtask

  // A message sent without a credit waits, is logged once and is then served
  task test_ras_inject_overrun();
    slv_model_txn sent[$];
    required = '{"read data checked", "write completions checked", "directed checks",
                 "error record fields checked"};
    min_transactions = 60;
    setup_ras(1'b0, 0);

    // Throttle host 0's grants so that its credits run out, on REQ and then on RWD
    set_qos(0, 1, 16, 1, 0, 0);
    for (int channel = 0; channel < 2; channel++) begin
      bit rwd;
      rwd = channel[0];
      sent.delete();
      if (rwd) host_ctl[0].rwd_overrun_requests = 1;
      else host_ctl[0].overrun_requests = 1;
      for (int index = 0; index < 30; index++)
        sent.push_back(host_ctl[0].send(rwd, rwd ? RWD_WRNC : REQ_RDNC,
                                        HPA_LINE_W'(ras_line(0, index % 16)), rng.line()));
      foreach (sent[i]) wait_txn(sent[i], 40_000);
      model.bump("directed checks");
      if (host_ctl[0].overruns_sent != channel + 1)
        model.error($sformatf("host 0 sent %0d messages without a credit by the %0s round, the test needs %0d",
                              host_ctl[0].overruns_sent, rwd ? "RWD" : "REQ", channel + 1));
      foreach (sent[i]) if (sent[i].overrun) want_host(ERR_PROTOCOL, 0, int'(sent[i].tag));
      repeat (50) @(posedge vif.clk);
      model.bump("directed checks");
      if (host_ctl[0].req_credits != REQ_CREDITS || host_ctl[0].rwd_credits != RWD_CREDITS)
        model.error($sformatf("host 0 holds %0d REQ and %0d RWD credits after the %0s overrun",
                              host_ctl[0].req_credits, host_ctl[0].rwd_credits, rwd ? "RWD" : "REQ"));
    end
    set_qos(0, 1, 0, 16, 0, 0);
    check_ras_logs(0);
  endtask

  // Unknown opcodes are refused without an event or a record
  task test_ras_inject_bad_opcode();
    slv_model_txn txn;
    required = '{"refusals checked", "read data checked", "directed checks"};
    min_transactions = 20;
    setup_ras(1'b0, 0);
    for (int opcode = 3; opcode < 8; opcode++) begin
      request(0, 1'b0, opcode, ras_line(0, opcode), '0, 2'b00, txn);
      expect_status(txn, STATUS_OPCODE_ERR, "REQ with an unknown opcode");
      request(1, 1'b0, opcode, line_addr(hpa_block(1, 3), opcode), '0, 2'b00, txn);
      expect_status(txn, STATUS_OPCODE_ERR, "REQ with an unknown opcode outside every range");
    end
    for (int opcode = 2; opcode < 8; opcode++) begin
      request(1, 1'b1, opcode, ras_line(1, opcode), rng.line(), 2'b00, txn);
      expect_status(txn, STATUS_OPCODE_ERR, "RWD with an unknown opcode");
      request(0, 1'b1, opcode, ras_line(0, opcode), rng.line(), 2'b11, txn);
      expect_status(txn, STATUS_OPCODE_ERR, "poisoned RWD with an unknown opcode");
    end

    // Nothing was written by the refused writes
    for (int opcode = 2; opcode < 8; opcode++) begin
      request(0, 1'b0, REQ_RDNC, ras_line(0, opcode), '0, 2'b00, txn);
      expect_data(txn, '0, "line named by a refused RWD");
    end
    check_ras_logs(0);
  endtask

  // A BIRSP whose tag names no pending back-invalidate
  task test_ras_inject_bad_birsp();
    slv_model_txn txn;
    int tags[$];
    required = '{"read data checked", "directed checks", "error record fields checked"};
    min_transactions = 4;
    setup_ras(1'b0, 0);
    tags = '{0, 17, 31, 96};
    foreach (tags[i]) begin
      int host;
      host = i % 2;
      host_ctl[host].biack_ready.push_back(tags[i]);
      bad_birsp_sent[host]++;
      want_host(ERR_PROTOCOL, host, tags[i]);
      repeat (100) @(posedge vif.clk);
      model.bump("directed checks");
      if (host_ctl[host].birsp_credits != BIRSP_CREDITS)
        model.error($sformatf("host %0d holds %0d BIRSP credits after a BIRSP with tag %0d", host,
                              host_ctl[host].birsp_credits, tags[i]));
      request(host, 1'b0, REQ_RDNC, ras_line(host, i), '0, 2'b00, txn);
      expect_data(txn, '0, "read after a BIRSP with an unknown tag");
    end
    check_ras_logs(0);
  endtask

endclass
