// Register access, checks and verdict of a run

class slv_tb_env;
  virtual slv_tb_ctrl_if vif;
  slv_tb_apb apb;
  int num_hosts;
  int num_mports;
  int block_shift;
  int lines_shift;

  function new(virtual slv_tb_ctrl_if vif, int num_hosts, int num_mports, int block_shift);
    this.vif = vif;
    this.num_hosts = num_hosts;
    this.num_mports = num_mports;
    this.block_shift = block_shift;
    this.lines_shift = block_shift - LINE_SHIFT;
    apb = new(vif);
    rng = new(seed, 7);
  endfunction

  typedef struct {
    int code;
    int host;
    int info;
    longint cycle;
  } tb_event_t;

  typedef struct {
    int code;
    int host;
    int tag;
    int port;
    longint line;
  } tb_record_t;

  tb_event_t events[$];
  tb_record_t records[$];
  int events_seen[int];
  int events_expected[int];
  int records_seen[int];
  int cmd_results_seen;
  int cmd_last_result;
  int cmd_last_block;
  longint cmd_timeout = 2_000_000;

  task reg_write(input bit [APB_ADDR_W-1:0] addr, input bit [APB_DATA_W-1:0] data);
    bit error;
    apb.write(addr, data, error);
    if (error) model.error($sformatf("APB write of 0x%0h to 0x%0h answered with pslverr", data, addr));
  endtask

  task reg_read(input bit [APB_ADDR_W-1:0] addr, output bit [APB_DATA_W-1:0] data);
    bit error;
    apb.read(addr, data, error);
    if (error) model.error($sformatf("APB read of 0x%0h answered with pslverr", addr));
  endtask

  // Wait for the block table to be cleared after a global reset
  task wait_init();
    bit [31:0] status;
    longint started;
    started = cycle;
    do begin
      reg_read(REG_STATUS, status);
      if (cycle - started > 100_000) begin
        model.error("INIT_DONE did not rise within 100000 cycles");
        return;
      end
    end while (!status[STATUS_INIT_DONE]);
    $display("cycle %0d: INIT_DONE after %0d cycles", cycle, cycle - started);
  endtask

  task count_event(int code, int host);
    events_expected[code] = (events_expected.exists(code) ? events_expected[code] : 0) + 1;
  endtask

  // Pop the event log
  task drain_events();
    bit [31:0] word;
    forever begin
      tb_event_t entry;
      reg_read(REG_EVENT, word);
      if (!word[31]) break;
      entry.code = int'(word[30:27]);
      entry.host = int'(word[26:24]);
      entry.info = int'(word[23:0]);
      entry.cycle = cycle;
      events.push_back(entry);
      events_seen[entry.code] = (events_seen.exists(entry.code) ? events_seen[entry.code] : 0) + 1;
      if (verbose)
        $display("cycle %0d: event code %0d host %0d info 0x%0h", cycle, entry.code, entry.host,
                 entry.info);
      if (entry.code == int'(EVT_CMD_RESULT)) begin
        cmd_results_seen++;
        cmd_last_result = (entry.info >> 11) & 'hF;
        cmd_last_block = entry.info & 'h7FF;
        if (cmd_last_result == CMD_RESULT_QUEUE_FULL)
          model.error($sformatf("command for block %0d refused with QUEUE_FULL", cmd_last_block));
        else model.cmd_result(cmd_result_e'(cmd_last_result), cmd_last_block);
      end
    end
  endtask

  // Pop the error record queue
  task drain_records();
    bit [31:0] low;
    bit [31:0] high;
    forever begin
      tb_record_t entry;
      reg_read(REG_ERROR_LO, low);
      reg_read(REG_ERROR_HI, high);
      if (!high[31]) break;
      entry.code = int'(high[30:28]);
      entry.host = int'(high[26:24]);
      entry.tag = int'(high[22:16]);
      entry.port = int'(high[13:12]);
      entry.line = {high[1:0], low};
      records.push_back(entry);
      records_seen[entry.code] = (records_seen.exists(entry.code) ? records_seen[entry.code] : 0) + 1;
      if (verbose)
        $display("cycle %0d: error record code %0d host %0d tag %0d port %0d line 0x%0h", cycle,
                 entry.code, entry.host, entry.tag, entry.port, entry.line);
    end
  endtask

  // Run one fabric manager command and wait for its result event
  task fm_command(input cmd_opcode_e opcode, input int block, input bit [7:0] owners,
                  input bit coherent, input ways_e ways, input int granule,
                  output int result);
    dcm_cmd_t command;
    cmd_result_e expected;
    int results_before;
    longint started;
    command = '{opcode: opcode, block: BLOCK_IDX_W'(block), owners: owners, coherent: coherent,
                ways: ways, granule: GRANULE_W'(granule)};
    expected = model.cmd_issue(command);
    results_before = cmd_results_seen;
    started = cycle;
    reg_write(REG_CMD, cmd_word(3'(opcode), 11'(block), owners, coherent, 2'(ways), 3'(granule)));
    if (verbose || opcode == CMD_MOVE || opcode == CMD_RELEASE)
      $display("cycle %0d: command %0d on block %0d written", cycle, opcode, block);
    while (cmd_results_seen == results_before) begin
      repeat (8) @(posedge vif.clk);
      drain_events();
      if (cycle - started > cmd_timeout) begin
        model.error($sformatf("command %0d on block %0d has no result after %0d cycles", opcode,
                              block, cmd_timeout));
        result = -1;
        return;
      end
    end
    result = cmd_last_result;
    if (verbose || result != int'(expected))
      $display("cycle %0d: command %0d on block %0d: %0s in %0d cycles (expected %0s)", cycle,
               opcode, block, cmd_result_name(cmd_result_e'(result)), cycle - started,
               cmd_result_name(expected));
  endtask

  task add_block(input int block, input bit [7:0] owners);
    int result;
    fm_command(CMD_ADD, block, owners, 1'b0, WAYS_1, 0, result);
  endtask

  task set_interleave(input int block, input ways_e ways, input int granule);
    int result;
    fm_command(CMD_SET_INTERLEAVE, block, '0, 1'b0, ways, granule, result);
  endtask

  // Stage and commit one decoder range, then read it back
  task set_range(input int host, input int index, input bit enable,
                 input longint hpa_base, input longint hpa_limit, input int dpa_base,
                 output int result);
    range_t value;
    int expected;
    bit [31:0] word;
    value = '{enable: enable, hpa_base: HPA_BLOCK_W'(hpa_base), hpa_limit: HPA_BLOCK_W'(hpa_limit),
              dpa_base: BLOCK_IDX_W'(dpa_base)};
    expected = model.range_commit(host, index, value);
    reg_write(REG_RANGE_HPA_BASE_LO, hpa_base[31:0]);
    reg_write(REG_RANGE_HPA_BASE_HI, 32'(hpa_base[35:32]));
    reg_write(REG_RANGE_HPA_LIMIT_LO, hpa_limit[31:0]);
    reg_write(REG_RANGE_HPA_LIMIT_HI, 32'(hpa_limit[35:32]));
    reg_write(REG_RANGE_DPA_BASE, 32'(dpa_base));
    reg_write(REG_RANGE_ENABLE, 32'(enable));
    reg_write(REG_RANGE_SELECT, (32'(host) << 8) | 32'(index));
    reg_write(REG_RANGE_COMMIT, 32'h1);
    reg_read(REG_RANGE_COMMIT, word);
    result = int'(word[3:0]);
    model.bump("range commits checked");
    if (result != expected)
      model.error($sformatf("range %0d of host %0d: commit result %0d, expected %0d", index, host,
                            result, expected));
    if (expected != RANGE_ACCEPTED) count_event(EVT_RANGE_REFUSED, host);
    if (host < num_hosts) check_range_view(host, index);
  endtask

  // Compare the range registers with the model
  task check_range_view(input int host, input int index);
    bit [APB_ADDR_W-1:0] base;
    bit [31:0] word;
    range_t expected;
    longint hpa_value;
    expected = model.ranges.ranges[host][index];
    base = REG_RANGE_VIEW_BASE + APB_ADDR_W'(host) * RANGE_VIEW_HOST_STRIDE
           + APB_ADDR_W'(index) * RANGE_VIEW_STRIDE;
    reg_read(base + RANGE_VIEW_ENABLE, word);
    if (word[0] != expected.enable)
      model.error($sformatf("range %0d of host %0d reads enable %0d, expected %0d", index, host,
                            word[0], expected.enable));
    if (!expected.enable) return;
    reg_read(base + RANGE_VIEW_HPA_BASE_LO, word);
    hpa_value = longint'(word);
    reg_read(base + RANGE_VIEW_HPA_BASE_HI, word);
    hpa_value |= longint'(word[3:0]) << 32;
    if (hpa_value != longint'(expected.hpa_base))
      model.error($sformatf("range %0d of host %0d reads HPA base 0x%0h, expected 0x%0h", index,
                            host, hpa_value, expected.hpa_base));
    reg_read(base + RANGE_VIEW_HPA_LIMIT_LO, word);
    hpa_value = longint'(word);
    reg_read(base + RANGE_VIEW_HPA_LIMIT_HI, word);
    hpa_value |= longint'(word[3:0]) << 32;
    if (hpa_value != longint'(expected.hpa_limit))
      model.error($sformatf("range %0d of host %0d reads HPA limit 0x%0h, expected 0x%0h", index,
                            host, hpa_value, expected.hpa_limit));
    reg_read(base + RANGE_VIEW_DPA_BASE, word);
    if (word[10:0] != expected.dpa_base)
      model.error($sformatf("range %0d of host %0d reads DPA base %0d, expected %0d", index, host,
                            word[10:0], expected.dpa_base));
  endtask

  task set_qos(input int host, input int weight, input int rate, input int burst,
               input int min_entries, input int min_slots);
    bit [APB_ADDR_W-1:0] base;
    base = REG_QOS_BASE + APB_ADDR_W'(host) * QOS_HOST_STRIDE;
    reg_write(base + QOS_WEIGHT, 32'(weight));
    reg_write(base + QOS_RATE, 32'(rate));
    reg_write(base + QOS_BURST, 32'(burst));
    reg_write(base + QOS_MIN, (32'(min_slots) << 8) | 32'(min_entries));
  endtask

  // Global reset, with or without the memory contents
  task global_reset(input bit keep_memory, input int cycles);
    mem_ctl.keep_on_reset = keep_memory;
    @(posedge vif.clk);
    vif.rst_n <= 1'b0;
    repeat (cycles) @(posedge vif.clk);
    model.global_reset();
    vif.rst_n <= 1'b1;
    @(posedge vif.clk);
  endtask

  string test_name;
  slv_tb_rng rng;
  int watchdog_cycles = 20_000;
  longint max_cycles = 20_000_000;
  string required[$];
  int min_transactions = 1;
  bit test_done = 1'b0;
  string notes[$];

  function int sum_hosts(string what);
    int total;
    total = 0;
    for (int host = 0; host < num_hosts; host++) begin
      case (what)
        "lines": total += host_ctl[host].lines_delivered;
        "sent": total += host_ctl[host].requests_sent;
        "outstanding": total += host_ctl[host].outstanding.size();
        "dups": total += host_ctl[host].dups_sent;
        "overruns": total += host_ctl[host].overruns_sent;
        "resets": total += host_ctl[host].resets_seen;
        default: total += 0;
      endcase
    end
    return total;
  endfunction

  function string memory_text();
    string text;
    text = "";
    for (int port = 0; port < num_mports; port++)
      text = {text, $sformatf(" port %0d: %0d bursts in flight;", port, mem_ctl.outstanding[port])};
    return text;
  endfunction

  function void fail_now(string reason);
    $display("ERROR: %0s", reason);
    for (int host = 0; host < num_hosts; host++) begin
      if (host_ctl[host].outstanding.size() > 0 || host_ctl[host].req_queue.size() > 0
          || host_ctl[host].rwd_queue.size() > 0)
        $display("  host %0d: %0d outstanding, %0d REQ and %0d RWD queued, credits REQ %0d RWD %0d, last progress at cycle %0d%0s",
                 host, host_ctl[host].outstanding.size(), host_ctl[host].req_queue.size(),
                 host_ctl[host].rwd_queue.size(), host_ctl[host].req_credits,
                 host_ctl[host].rwd_credits, host_ctl[host].last_progress,
                 host_ctl[host].outstanding_text());
    end
    $display("  memory:%0s", memory_text());
    $display("FAIL %0s seed %0d at cycle %0d: %0s", test_name, seed, cycle, reason);
    $finish;
  endfunction

  // Compare the event log and error records with what the run caused
  task check_logs();
    bit [31:0] word;
    int expected;
    int seen;
    int overflow;
    drain_events();
    drain_records();
    reg_read(REG_EVENT_OVERFLOW, word);
    if (word[15:0] != 0)
      model.error($sformatf("%0d events were lost to a full log, so event counts cannot be checked",
                            word[15:0]));
    for (int host = 0; host < num_hosts; host++) begin
      check_event_count(EVT_DUP_TAG, host, host_ctl[host].dups_sent);
      check_event_count(EVT_CREDIT_OVERRUN, host, host_ctl[host].overruns_sent);
      check_event_count(EVT_PORT_RESET, host, host_ctl[host].resets_seen);
    end
    expected = events_expected.exists(EVT_RANGE_REFUSED) ? events_expected[EVT_RANGE_REFUSED] : 0;
    seen = events_seen.exists(EVT_RANGE_REFUSED) ? events_seen[EVT_RANGE_REFUSED] : 0;
    if (seen != expected) model.error($sformatf("%0d RANGE_REFUSED events, expected %0d", seen, expected));
    seen = events_seen.exists(EVT_BAD_BIRSP) ? events_seen[EVT_BAD_BIRSP] : 0;
    if (seen != 0) model.error($sformatf("%0d BAD_BIRSP events, expected none", seen));
    if (model.commands.size() != 0)
      model.error($sformatf("%0d commands have no result event", model.commands.size()));
    model.bump("event log checked");

    // Error records, one per detection
    reg_read(REG_ERROR_OVERFLOW, word);
    overflow = int'(word[15:0]);
    check_records(ERR_POISON_READ, mem_ctl.read_errors, overflow);
    check_records(ERR_WRITE, mem_ctl.write_errors, overflow);
    check_records(ERR_PROTOCOL, sum_hosts("dups") + sum_hosts("overruns"), overflow);
    seen = records_seen.exists(ERR_SCRUB) ? records_seen[ERR_SCRUB] : 0;
    if (seen != 0) model.error($sformatf("%0d SCRUB records with the scrub off", seen));
    model.bump("error records checked");
  endtask

  task check_event_count(event_code_e code, int host, int expected);
    int seen;
    seen = 0;
    foreach (events[i]) if (events[i].code == int'(code) && events[i].host == host) seen++;
    if (seen != expected)
      model.error($sformatf("host %0d: %0d events of code %0d, expected %0d", host, seen, code,
                            expected));
  endtask

  task check_records(error_code_e code, int expected, int overflow);
    int seen;
    seen = records_seen.exists(code) ? records_seen[code] : 0;
    if (seen == expected || (seen < expected && seen + overflow >= expected)) return;
    model.error($sformatf("%0d error records of code %0d, expected %0d (%0d lost to overflow)",
                          seen, code, expected, overflow));
  endtask

  // Wait until every host has nothing outstanding or queued
  task wait_idle(input longint limit);
    longint started;
    bit busy;
    started = cycle;
    do begin
      repeat (16) @(posedge vif.clk);
      busy = 1'b0;
      for (int host = 0; host < num_hosts; host++) if (!host_ctl[host].idle()) busy = 1'b1;
      if (cycle - started > limit) begin
        fail_now($sformatf("hosts still busy %0d cycles after traffic stopped", limit));
      end
    end while (busy);
  endtask

  task finish_test();
    string missing;
    int transactions;
    test_done = 1'b1;
    missing = "";
    foreach (required[i]) if (model.counted(required[i]) == 0) missing = {missing, " '", required[i], "'"};
    transactions = model.counted("responses");
    notes.push_back($sformatf("duplicate tags %0d, overruns %0d, port resets %0d, SLVERR reads %0d, SLVERR writes %0d",
                              sum_hosts("dups"), sum_hosts("overruns"), sum_hosts("resets"),
                              mem_ctl.read_errors, mem_ctl.write_errors));
    $display("summary of %0s after %0d cycles:", test_name, cycle);
    model.summary();
    foreach (notes[i]) $display("  %0s", notes[i]);
    if (missing != "") $display("ERROR: checks that never ran:%0s", missing);
    if (transactions < min_transactions)
      $display("ERROR: %0d transactions checked, the test needs at least %0d", transactions,
               min_transactions);
    if (model.errors == 0 && missing == "" && transactions >= min_transactions)
      $display("PASS %0s seed %0d: %0d transactions checked", test_name, seed, transactions);
    else
      $display("FAIL %0s seed %0d: %0d errors, %0d transactions checked", test_name, seed,
               model.errors, transactions);
    $finish;
  endtask
endclass
