// Top-level tests of dynamic capacity under traffic

class slv_tb_capacity_tests extends slv_tb_filter_tests;
  int queue_full_blocks[$];
  int queue_full_seen;

  function new(virtual slv_tb_ctrl_if vif, int num_hosts, int num_mports, int block_shift);
    super.new(vif, num_hosts, num_mports, block_shift);
    queue_full_seen = 0;
  endfunction

  task run_test(string name);
    case (name)
      "release_add_private": test_release_add_private();
      "release_add_coherent": test_release_add_coherent();
      "cmd_quiesce": test_cmd_quiesce();
      "cmd_queue_full": test_cmd_queue_full();
      "interleave_traffic": test_interleave_traffic();
      "interleave_sanitize": test_interleave_sanitize();
      "range_coherent_refused": test_range_coherent_refused();
      "capacity_random": test_capacity_random();
      "capacity_random_refusals": test_capacity_random_refusals();
      "capacity_random_coherent": test_capacity_random_coherent();
      "move_drain_all": test_move_drain_all();
      default: super.run_test(name);
    endcase
  endtask

  function void start_traffic();
    for (int host = 0; host < num_hosts; host++) begin
      gens[host].limit = -1;
      host_ctl[host].gen = gens[host];
    end
  endfunction

  // Write one command without waiting; a command the full queue refuses is not given to the model
  task issue_command(input cmd_opcode_e opcode, input int block, input bit [7:0] owners,
                     input bit coherent, input ways_e ways, input int granule,
                     input bit queue_full = 1'b0);
    dcm_cmd_t command;
    command = '{opcode: opcode, block: BLOCK_IDX_W'(block), owners: owners, coherent: coherent,
                ways: ways, granule: GRANULE_W'(granule)};
    if (queue_full) queue_full_blocks.push_back(block);
    else void'(model.cmd_issue(command));
    reg_write(REG_CMD, cmd_word(3'(opcode), 11'(block), owners, coherent, 2'(ways), 3'(granule)));
    $display("cycle %0d: command %0d on block %0d written%0s", cycle, opcode, block,
             queue_full ? ", the queue is full" : "");
  endtask

  // Pop the event log, taking QUEUE_FULL results that a test caused on purpose
  task collect_events();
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
      if (entry.code != int'(EVT_CMD_RESULT)) continue;
      cmd_last_result = (entry.info >> 11) & 'hF;
      cmd_last_block = entry.info & 'h7FF;
      if (cmd_last_result == CMD_RESULT_QUEUE_FULL) begin
        queue_full_seen++;
        model.bump("directed checks");
        if (queue_full_blocks.size() == 0 || queue_full_blocks[0] != cmd_last_block)
          model.error($sformatf("QUEUE_FULL for block %0d at cycle %0d, none expected", cmd_last_block,
                                cycle));
        else void'(queue_full_blocks.pop_front());
      end else begin
        cmd_results_seen++;
        model.cmd_result(cmd_result_e'(cmd_last_result), cmd_last_block);
      end
    end
  endtask

  task wait_results(input int count, input longint limit);
    longint started;
    started = cycle;
    while (cmd_results_seen < count) begin
      repeat (8) @(posedge vif.clk);
      collect_events();
      if (cycle - started > limit)
        fail_now($sformatf("%0d command results after %0d cycles, expected %0d", cmd_results_seen,
                           limit, count));
    end
  endtask

  // Wait until the manager has taken every queued command
  task wait_taken(input longint limit);
    bit [31:0] word;
    longint started;
    started = cycle;
    do begin
      reg_read(REG_CMD_COUNT, word);
      if (cycle - started > limit) fail_now("the command queue was not taken");
    end while (word[2:0] != 0);
  endtask

  task expect_cmd_count(input int expected, input string what);
    bit [31:0] word;
    reg_read(REG_CMD_COUNT, word);
    model.bump("directed checks");
    if (int'(word[2:0]) != expected)
      model.error($sformatf("CMD_COUNT reads %0d %0s, expected %0d", word[2:0], what, expected));
  endtask

  task expect_busy(input string what);
    bit [31:0] word;
    reg_read(REG_STATUS, word);
    model.bump("directed checks");
    if (!word[STATUS_DCM_BUSY]) model.error($sformatf("STATUS.DCM_BUSY is clear %0s", what));
  endtask

  // Sanitize of one block ends before that of the next command starts
  function void expect_sanitized_in_order(int first, int second);
    model.bump("directed checks");
    if (!model.sanitize_last.exists(first) || !model.sanitize_first.exists(second)) begin
      model.error($sformatf("no sanitize writes seen for block %0d or block %0d", first, second));
      return;
    end
    if (model.sanitize_first[second] <= model.sanitize_last[first])
      model.error($sformatf("sanitize of block %0d started at cycle %0d, before that of block %0d ended at cycle %0d",
                            second, model.sanitize_first[second], first, model.sanitize_last[first]));
  endfunction

  // Read every line of a host block and expect zeros
  task read_zeros(input int host, input longint hpa, input string what);
    slv_model_txn reads[$];
    for (longint offset = 0; offset < (longint'(1) << lines_shift); offset++)
      reads.push_back(host_ctl[host].send(1'b0, REQ_RDNC, HPA_LINE_W'(line_addr(hpa, offset))));
    foreach (reads[i]) begin
      wait_txn(reads[i], 200_000);
      expect_data(reads[i], '0, what);
    end
  endtask

  // Write and read back lines of a host block
  task write_read(input int host, input longint hpa, input int count);
    slv_model_txn txn;
    for (int index = 0; index < count; index++) begin
      longint offset;
      slv_line_t data;
      offset = longint'(rng.below(1 << lines_shift));
      data = rng.line();
      do_request(host, 1'b1, RWD_WRNC, line_addr(hpa, offset), data, txn);
      expect_status(txn, STATUS_OK, "write after the command");
      do_request(host, 1'b0, REQ_RDNC, line_addr(hpa, offset), '0, txn);
      expect_data(txn, data, "read of its own write");
    end
  endtask

  // Tally the finished requests of a host to a block around a command
  function void tally_command(int host, int block, longint written, longint result_cycle,
                              string what);
    int in_flight;
    int refused;
    int late;
    slv_model_txn txn;
    in_flight = 0;
    refused = 0;
    late = 0;
    foreach (host_ctl[host].finished[i]) begin
      txn = host_ctl[host].finished[i];
      if (!txn.decoded || txn.block != block) continue;
      if (txn.issue_cycle < written && txn.resp_cycle > written) begin
        in_flight++;
        if (!txn.resp_drs && txn.resp_status == STATUS_ACCESS_ERR) refused++;
      end
      if (txn.issue_cycle > result_cycle) begin
        late++;
        model.bump("directed checks");
        if (txn.resp_drs || txn.resp_status != STATUS_ACCESS_ERR)
          model.error($sformatf("%0s sent at cycle %0d after the %0s result was not refused",
                                txn.describe(), txn.issue_cycle, what));
      end
    end
    $display("host %0d, block %0d: %0d requests in flight at the %0s (%0d refused), %0d sent after its result",
             host, block, in_flight, what, refused, late);
    notes.push_back($sformatf("host %0d: %0d requests in flight at the %0s, %0d of them refused, %0d sent after the result",
                              host, in_flight, what, refused, late));
    model.bump("directed checks");
    if (in_flight == 0)
      model.error($sformatf("no request of host %0d to block %0d was in flight at the %0s", host,
                            block, what));
    if (late == 0)
      model.error($sformatf("host %0d sent nothing to block %0d after the %0s result", host, block,
                            what));
  endfunction

  // ADD of a released block after its group's interleave changed, on block 255 and on the
  // last block of the table
  task test_interleave_sanitize();
    int targets[$];
    required = '{"read data checked", "write completions checked", "sanitized blocks checked",
                 "command results checked", "directed checks"};
    targets = '{255, NUM_BLOCKS - 1};
    min_transactions = targets.size() * ((1 << lines_shift) + 64);
    wait_init();
    $display("cycle %0d: memory fill %0s", cycle,
             mem_ctl.fill ? "on, unwritten lines hold stale data" : "off, unwritten lines read as zeros");
    if (!mem_ctl.fill) notes.push_back("memory fill off, so stale lines would read as zeros");
    foreach (targets[i]) add_after_interleave(targets[i]);
    check_logs();
  endtask

  task add_after_interleave(input int block);
    int result;
    int group;
    int lines;
    int writes_before;
    int stale;
    longint hpa;
    ways_e ways;
    slv_model_txn reads[$];
    group = block / num_mports;
    lines = 1 << lines_shift;
    hpa = hpa_block(0, 0);
    ways = (num_mports >= 4) ? WAYS_4 : WAYS_2;
    $display("cycle %0d: block %0d, group %0d of blocks %0d to %0d", cycle, block, group,
             group * num_mports, group * num_mports + num_mports - 1);
    set_range(0, 0, 1'b1, hpa, hpa, block, result);

    // Add, write and release at one way
    fm_command(CMD_ADD, block, 8'b1, 1'b0, WAYS_1, 0, result);
    expect_result(result, CMD_DONE, "first ADD");
    write_read(0, hpa, 32);
    fm_command(CMD_RELEASE, block, '0, 1'b0, WAYS_1, 0, result);
    expect_result(result, CMD_DONE, "RELEASE");
    $display("cycle %0d: block %0d written and released", cycle, block);

    // Spread the group over every port
    fm_command(CMD_SET_INTERLEAVE, block, '0, 1'b0, ways, 0, result);
    expect_result(result, CMD_DONE, "SET_INTERLEAVE");

    // Add again, which sanitizes the whole block because the rest of the group never was
    writes_before = mem_ctl.sanitize_writes;
    fm_command(CMD_ADD, block, 8'b1, 1'b0, WAYS_1, 0, result);
    expect_result(result, CMD_DONE, "ADD after SET_INTERLEAVE");
    $display("cycle %0d: ADD of block %0d at %0d ways done with %0d sanitize writes", cycle,
             block, model.blocks.ways_count(ways), mem_ctl.sanitize_writes - writes_before);
    model.bump("directed checks");
    if (mem_ctl.sanitize_writes - writes_before != lines)
      model.error($sformatf("ADD of block %0d after SET_INTERLEAVE: %0d sanitize writes, expected %0d",
                            block, mem_ctl.sanitize_writes - writes_before, lines));

    // Read every line and expect zeros
    for (longint offset = 0; offset < lines; offset++)
      reads.push_back(host_ctl[0].send(1'b0, REQ_RDNC, HPA_LINE_W'(line_addr(hpa, offset))));
    stale = 0;
    foreach (reads[i]) begin
      wait_txn(reads[i], 200_000);
      if (reads[i].resp_drs && reads[i].resp_data != '0) stale++;
      expect_data(reads[i], '0, "read after SET_INTERLEAVE and ADD");
    end
    $display("cycle %0d: block %0d, %0d of %0d lines read non-zero", cycle, block, stale, lines);
    notes.push_back($sformatf("block %0d: %0d sanitize writes on the second ADD, %0d of %0d lines non-zero",
                              block, mem_ctl.sanitize_writes - writes_before, stale, lines));
  endtask

  // RELEASE of a private block written by two hosts, then ADD to a third
  task test_release_add_private();
    int result;
    int block;
    int gainer;
    int first_new;
    longint written;
    longint result_cycle;
    required = '{"read data checked", "write completions checked", "refusals checked",
                 "sanitized blocks checked", "directed checks"};
    min_transactions = 3_000;
    setup_private(1, 1'b1, WAYS_1, 0, 1'b0, 64);
    block = first_block + ((num_hosts + num_mports - 1) / num_mports) * num_mports;
    gainer = (num_hosts > 2) ? 2 : 1;
    set_interleave(block, random_ways(), int'(rng.below(GRANULE_MAX + 1)));
    fm_command(CMD_ADD, block, 8'b11, 1'b0, WAYS_1, 0, result);
    for (int host = 0; host < 2; host++) begin
      set_range(host, 1, 1'b1, hpa_block(host, 1), hpa_block(host, 1), block, result);
      gens[host].add_block(hpa_block(host, 1), block_shift, 64);
      host_ctl[host].keep_finished = 1'b1;
    end

    // The gaining host reads the block all along and is refused until the ADD
    if (gainer != 1) begin
      set_range(gainer, 1, 1'b1, hpa_block(gainer, 1), hpa_block(gainer, 1), block, result);
      first_new = gens[gainer].good_lines.size();
      gens[gainer].add_block(hpa_block(gainer, 1), block_shift, 32);
      for (int index = first_new; index < gens[gainer].good_lines.size(); index++)
        gens[gainer].read_only[gens[gainer].good_lines[index]] = 1'b1;
    end
    start_traffic();
    repeat (3000) @(posedge vif.clk);

    // Release under traffic
    written = cycle;
    fm_command(CMD_RELEASE, block, '0, 1'b0, WAYS_1, 0, result);
    result_cycle = cycle;
    model.bump("directed checks");
    if (result != CMD_DONE) model.error($sformatf("RELEASE gave result %0d", result));
    repeat (1500) @(posedge vif.clk);
    stop_generators();
    wait_idle(50_000);
    tally_command(0, block, written, result_cycle, "RELEASE");
    tally_command(1, block, written, result_cycle, "RELEASE");

    // ADD of the released block while the other hosts keep sending to it
    for (int host = 0; host < num_hosts; host++) begin
      host_ctl[host].keep_finished = 1'b0;
      host_ctl[host].finished.delete();
      if (host != gainer) gens[host].limit = -1;
    end
    fm_command(CMD_ADD, block, 8'(1 << gainer), 1'b0, WAYS_1, 0, result);
    model.bump("directed checks");
    if (result != CMD_DONE) model.error($sformatf("ADD of the released block gave result %0d", result));
    repeat (1000) @(posedge vif.clk);
    stop_generators();
    wait_idle(50_000);
    read_zeros(gainer, hpa_block(gainer, 1), "gaining host reads a released line");
    write_read(gainer, hpa_block(gainer, 1), 32);
    check_logs();
  endtask

  // RELEASE of a shared-coherent block under coherent traffic, then ADD to another owner set
  task test_release_add_coherent();
    bit [7:0] owners;
    int gainer;
    int result;
    int block;
    int modified;
    int forced_before;
    int forced_after;
    bit used[longint];
    longint offsets[$];
    slv_model_txn txn;
    required = '{"coherent fills checked", "BISNP checked", "back-invalidates answered",
                 "write-backs accepted", "sanitized blocks checked", "refusals checked",
                 "read data checked", "directed checks"};
    min_transactions = 500;
    owners = (num_hosts > 3) ? 8'b0111 : 8'b0011;
    gainer = (num_hosts > 3) ? 3 : 1;
    setup_coherent(2, owners, 1'b1);
    block = shared_base;
    while (offsets.size() < 16) begin
      longint offset;
      offset = longint'(rng.below(400));
      if (used.exists(offset)) continue;
      used[offset] = 1'b1;
      offsets.push_back(offset);
    end
    for (int host = 0; host < num_hosts; host++) begin
      caches[host].private_percent = 30;
      caches[host].wrback_percent = 0;
      if (!owners[host]) continue;
      foreach (offsets[i]) begin
        caches[host].lines.push_back(shared_line(host, 0, offsets[i]));
        caches[host].lines.push_back(shared_line(host, 1, offsets[i]));
      end
    end
    run_coherent(40, 20, 1_000_000);

    // Dirty copies that only the flush writes back, then traffic during the command
    for (int index = 0; index < 6; index++) own_modified(index % 2 == 0 ? 0 : 1, 0, 450 + index);
    modified = 0;
    forced_before = 0;
    for (int host = 0; host < num_hosts; host++) begin
      forced_before += caches[host].forced_wrbacks;
      for (int index = 0; index < 6; index++)
        if (model.coherent.copy_of(host, shared_device_line(0, 450 + index)) == COPY_MODIFIED) modified++;
    end
    for (int host = 0; host < num_hosts; host++) begin
      caches[host].limit = -1;
      gens[host].limit = -1;
    end
    repeat (1500) @(posedge vif.clk);
    fm_command(CMD_RELEASE, block, '0, 1'b0, WAYS_1, 0, result);
    model.bump("directed checks");
    if (result != CMD_DONE) model.error($sformatf("RELEASE of the shared block gave result %0d", result));
    repeat (1000) @(posedge vif.clk);
    for (int host = 0; host < num_hosts; host++) caches[host].limit = caches[host].issued;
    stop_generators();
    wait_quiet(50_000, "after the release");
    forced_after = 0;
    for (int host = 0; host < num_hosts; host++) begin
      forced_after += caches[host].forced_wrbacks;
      caches[host].forget_block(block);
    end
    $display("cycle %0d: block %0d released under traffic, %0d dirty copies, %0d forced WrBacks", cycle,
             block, modified, forced_after - forced_before);
    model.bump("directed checks");
    if (forced_after - forced_before < modified)
      model.error($sformatf("block %0d held %0d dirty copies but the flush drew %0d WrBacks", block,
                            modified, forced_after - forced_before));

    // Losing hosts are refused, then the block goes to the gaining host alone
    for (int host = 0; host < num_hosts; host++) begin
      if (!owners[host]) continue;
      txn = host_ctl[host].send(1'b0, REQ_RDNC, HPA_LINE_W'(shared_line(host, 0, offsets[0])));
      wait_txn(txn, 20_000);
      expect_status(txn, STATUS_ACCESS_ERR, "read of a released shared line");
    end
    fm_command(CMD_ADD, block, 8'(1 << gainer), 1'b1, WAYS_1, 0, result);
    model.bump("directed checks");
    if (result != CMD_DONE) model.error($sformatf("ADD of the released shared block gave result %0d", result));
    for (int host = 0; host < num_hosts; host++)
      host_ctl[host].allow_bisnp = (model.blocks.coherent[block] && model.blocks.owners[block][host])
                                   || (model.blocks.coherent[block + 1] && model.blocks.owners[block + 1][host]);
    read_zeros(gainer, hpa_block(gainer, 2), "gaining host reads a released shared line");
    for (int index = 0; index < 8; index++) begin
      take(gainer, 0, offsets[index], REQ_RDS, txn);
      expect_data(txn, '0, "gaining host takes a released shared line");
    end
    for (int host = 0; host < num_hosts; host++) begin
      if (host == gainer || !owners[host]) continue;
      txn = host_ctl[host].send(1'b0, REQ_RDS, HPA_LINE_W'(shared_line(host, 0, offsets[1])));
      wait_txn(txn, 20_000);
      expect_status(txn, STATUS_ACCESS_ERR, "former owner reads the added shared block");
    end
    wait_quiet(20_000, "after the ADD");
    record_cache_counts();
    check_logs();
  endtask

  // Old requests in the grant stage, decode and tracker finish before the sanitize, and a second
  // command waits behind the first
  task test_cmd_quiesce();
    int first;
    int second;
    int in_flight;
    int completed;
    int refused;
    int after_sanitize;
    longint written;
    slv_model_txn txn;
    required = '{"read data checked", "write completions checked", "refusals checked",
                 "sanitized blocks checked", "directed checks"};
    min_transactions = 2_000;
    setup_private(2, 1'b1, WAYS_1, 0, 1'b0, 64);
    first = host_first_block[0];
    second = host_first_block[0] + 1;

    // Host 0 is rate limited, so its requests queue at the grant stage, and drains slowly
    set_qos(0, 1, 24, 2, 0, 0);
    host_ctl[0].ready_percent = 30;
    host_ctl[0].keep_finished = 1'b1;
    start_traffic();
    repeat (3000) @(posedge vif.clk);
    $display("cycle %0d: host 0 has %0d requests outstanding", cycle, host_ctl[0].outstanding.size());
    model.bump("directed checks");
    if (host_ctl[0].outstanding.size() < 10)
      model.error($sformatf("host 0 has only %0d requests outstanding before the command",
                            host_ctl[0].outstanding.size()));

    // First command, then a second one while it runs
    written = cycle;
    issue_command(CMD_RELEASE, first, '0, 1'b0, WAYS_1, 0);
    wait_taken(200);
    expect_busy("while the first command runs");
    issue_command(CMD_RELEASE, second, '0, 1'b0, WAYS_1, 0);
    expect_cmd_count(1, "with one command waiting behind a running one");
    wait_results(cmd_results_seen + 2, 200_000);
    expect_sanitized_in_order(first, second);
    stop_generators();
    set_qos(0, 1, 0, 16, 0, 0);
    host_ctl[0].ready_percent = 85;
    wait_idle(50_000);

    // Every request in flight at the command was answered, and none touched memory during the sanitize
    in_flight = 0;
    completed = 0;
    refused = 0;
    after_sanitize = 0;
    foreach (host_ctl[0].finished[i]) begin
      txn = host_ctl[0].finished[i];
      if (!txn.decoded || (txn.block != first && txn.block != second) || txn.issue_cycle >= written)
        continue;
      if (txn.resp_cycle <= written) continue;
      in_flight++;
      if (txn.resp_drs || txn.resp_status == STATUS_OK) begin
        completed++;
        if (model.sanitize_first.exists(txn.block) && txn.resp_cycle > model.sanitize_first[txn.block])
          after_sanitize++;
      end else if (txn.resp_status == STATUS_ACCESS_ERR) begin
        refused++;
      end
    end
    $display("blocks %0d and %0d: %0d requests in flight at the commands, %0d completed, %0d refused, %0d answered after the sanitize started",
             first, second, in_flight, completed, refused, after_sanitize);
    notes.push_back($sformatf("%0d requests in flight at the commands: %0d completed, %0d refused, %0d completions delivered after the first sanitize write of their block",
                              in_flight, completed, refused, after_sanitize));
    model.bump("directed checks");
    if (in_flight < 8) model.error($sformatf("only %0d requests were in flight at the command", in_flight));
    if (completed + refused != in_flight)
      model.error($sformatf("%0d of %0d requests in flight ended with another status", in_flight
                            - completed - refused, in_flight));
    host_ctl[0].keep_finished = 1'b0;
    host_ctl[0].finished.delete();
    check_logs();
  endtask

  // Commands written while one runs are queued up to four, a fifth is refused and logged
  task test_cmd_queue_full();
    int result;
    int running;
    int refused_block;
    int group_block;
    int results_before;
    required = '{"read data checked", "write completions checked", "sanitized blocks checked",
                 "command results checked", "directed checks"};
    min_transactions = 500;
    setup_private(1, 1'b0, WAYS_1, 0, 1'b0, 32);
    start_traffic();
    repeat (1000) @(posedge vif.clk);
    running = host_first_block[0];
    group_block = 1024;
    refused_block = free_block + 2;
    results_before = cmd_results_seen;

    // A long command, then four more behind it
    issue_command(CMD_RELEASE, running, '0, 1'b0, WAYS_1, 0);
    wait_taken(200);
    expect_busy("while the first command runs");
    expect_cmd_count(0, "once the manager took the first command");
    issue_command(CMD_RELEASE, host_first_block[1], '0, 1'b0, WAYS_1, 0);
    expect_cmd_count(1, "with one command queued");
    issue_command(CMD_ADD, free_block, 8'b1, 1'b0, WAYS_1, 0);
    expect_cmd_count(2, "with two commands queued");
    issue_command(CMD_SET_INTERLEAVE, group_block, '0, 1'b0, (num_mports >= 4) ? WAYS_4 : WAYS_2, 3);
    expect_cmd_count(3, "with three commands queued");
    issue_command(CMD_ADD, free_block + 1, 8'b10, 1'b0, WAYS_1, 0);
    expect_cmd_count(4, "with four commands queued");
    issue_command(CMD_ADD, refused_block, 8'b1, 1'b0, WAYS_1, 0, 1'b1);
    expect_cmd_count(4, "after a write to the full queue");
    expect_busy("with the queue full");
    wait_results(results_before + 5, 400_000);
    model.bump("directed checks");
    if (queue_full_seen != 1 || queue_full_blocks.size() != 0)
      model.error($sformatf("%0d QUEUE_FULL results, %0d expected ones missing", queue_full_seen,
                            queue_full_blocks.size()));
    expect_sanitized_in_order(running, host_first_block[1]);
    expect_sanitized_in_order(host_first_block[1], free_block);
    expect_cmd_count(0, "after every command ended");

    // The refused command changed nothing, so the block is still free
    fm_command(CMD_ADD, refused_block, 8'b1, 1'b0, WAYS_1, 0, result);
    model.bump("directed checks");
    if (result != CMD_DONE) model.error($sformatf("ADD of the block refused by the full queue gave %0d", result));
    stop_generators();
    wait_idle(50_000);
    check_logs();
  endtask

  // Traffic through every interleave mode, changed at run time
  task test_interleave_traffic();
    int result;
    int group_base;
    int ways_codes;
    int only_ways;
    int modes;
    required = '{"read data checked", "write completions checked", "memory reads matched",
                 "memory writes matched", "sanitized blocks checked", "command results checked",
                 "directed checks"};
    setup_private(1, 1'b0, WAYS_1, 0, 1'b0, 64);
    group_base = first_block;
    ways_codes = (num_mports >= 4) ? 3 : 2;

    // One interleave width only with +ways=1, 2 or 4
    only_ways = -1;
    if ($value$plusargs("ways=%d", only_ways)) only_ways = (only_ways >= 4) ? 2 : only_ways / 2;
    modes = (only_ways >= 0) ? 1 : ways_codes;
    min_transactions = modes * (GRANULE_MAX + 1) * num_hosts * 90;
    for (int ways = 0; ways < ways_codes; ways++) begin
      if (only_ways >= 0 && ways != only_ways) continue;
      for (int granule = 0; granule <= GRANULE_MAX; granule++) begin
        // Refused while any block of the group is assigned
        fm_command(CMD_SET_INTERLEAVE, group_base + int'(rng.below(num_mports)), '0, 1'b0,
                   ways_e'(ways), granule, result);
        model.bump("directed checks");
        if (result != CMD_ERR_GROUP_BUSY)
          model.error($sformatf("SET_INTERLEAVE on an assigned group gave %0d", result));
        for (int block = group_base; block < group_base + num_mports - 1; block++)
          fm_command(CMD_RELEASE, block, '0, 1'b0, WAYS_1, 0, result);
        fm_command(CMD_SET_INTERLEAVE, group_base, '0, 1'b0, ways_e'(ways), granule, result);
        model.bump("directed checks");
        if (result != CMD_ERR_GROUP_BUSY)
          model.error($sformatf("SET_INTERLEAVE with one block assigned gave %0d", result));
        fm_command(CMD_RELEASE, group_base + num_mports - 1, '0, 1'b0, WAYS_1, 0, result);
        fm_command(CMD_SET_INTERLEAVE, group_base, '0, 1'b0, ways_e'(ways), granule, result);
        model.bump("directed checks");
        if (result != CMD_DONE)
          model.error($sformatf("SET_INTERLEAVE to %0d ways, granule %0d B on a free group gave %0d",
                                model.blocks.ways_count(ways_e'(ways)), 256 << granule, result));

        // Blocks back to their hosts, then traffic through the new mode
        for (int host = 0; host < num_hosts; host++) begin
          if (host_first_block[host] >= group_base && host_first_block[host] < group_base + num_mports)
            add_block(host_first_block[host], 8'(1 << host));
        end
        for (int block = group_base; block < group_base + num_mports; block++) begin
          if (model.blocks.state[block] == BLOCK_FREE) add_block(block, 8'b1);
        end
        $display("cycle %0d: group of block %0d at %0d ways, granule %0d B", cycle, group_base,
                 model.blocks.ways_count(ways_e'(ways)), 256 << granule);
        run_traffic(100, 500_000);
      end
    end
    check_logs();
  endtask

  // Range commits of a host that owns a shared-coherent block are refused
  task test_range_coherent_refused();
    int result;
    int block;
    int refused[$];
    slv_model_txn txn;
    bit [31:0] word;
    required = '{"range commits checked", "read data checked", "sanitized blocks checked",
                 "directed checks"};
    min_transactions = 2;
    setup_private(1, 1'b0, WAYS_1, 0, 1'b0, 16);
    reg_write(REG_IRQ_STATUS, 32'hF);
    block = free_block;
    set_range(0, 2, 1'b1, hpa_block(0, 2), hpa_block(0, 2), block, result);
    fm_command(CMD_ADD, block, 8'b1, 1'b1, WAYS_1, 0, result);

    // Any commit for the owner is refused, disabling and malformed ranges included
    set_range(0, 1, 1'b1, hpa_block(0, 1), hpa_block(0, 1), free_block + 1, result);
    refused.push_back(result);
    set_range(0, 0, 1'b0, 0, 0, 0, result);
    refused.push_back(result);
    set_range(0, 3, 1'b1, hpa_block(0, 3) + 1, hpa_block(0, 3), free_block + 1, result);
    refused.push_back(result);
    set_range(0, 1, 1'b1, hpa_block(0, 0), hpa_block(0, 0), free_block + 1, result);
    refused.push_back(result);
    foreach (refused[i]) begin
      model.bump("directed checks");
      if (refused[i] != RANGE_HOST_COHERENT)
        model.error($sformatf("commit %0d for the owner of a shared-coherent block gave %0d", i,
                              refused[i]));
    end
    reg_read(REG_IRQ_STATUS, word);
    model.bump("directed checks");
    if (!word[IRQ_RANGE_REFUSED]) model.error("IRQ_STATUS.RANGE_REFUSED not set after a refused commit");
    do_request(0, 1'b0, REQ_RDNC, line_addr(hpa_block(0, 0), 3), '0, txn);
    expect_data(txn, '0, "read through the range kept");

    // Another host is checked for overlap as usual
    set_range(1, 1, 1'b1, hpa_block(1, 0), hpa_block(1, 0) + 1, free_block + 1, result);
    model.bump("directed checks");
    if (result != RANGE_HPA_OVERLAP) model.error($sformatf("HPA overlap commit gave %0d", result));
    set_range(1, 1, 1'b1, hpa_block(1, 1), hpa_block(1, 1), host_first_block[1], result);
    model.bump("directed checks");
    if (result != RANGE_DPA_OVERLAP) model.error($sformatf("DPA overlap commit gave %0d", result));
    set_range(1, 1, 1'b1, hpa_block(1, 1), hpa_block(1, 1), free_block + 1, result);
    model.bump("directed checks");
    if (result != RANGE_ACCEPTED) model.error($sformatf("commit of a free range gave %0d", result));

    // Once the block is released the owner may commit again
    fm_command(CMD_RELEASE, block, '0, 1'b0, WAYS_1, 0, result);
    set_range(0, 1, 1'b1, hpa_block(0, 1), hpa_block(0, 1), free_block + 1, result);
    model.bump("directed checks");
    if (result != RANGE_ACCEPTED) model.error($sformatf("commit after the release gave %0d", result));
    do_request(0, 1'b0, REQ_RDNC, line_addr(hpa_block(0, 1), 3), '0, txn);
    expect_status(txn, STATUS_ACCESS_ERR, "read through the new range of a free block");

    // Each refusal logged with its range and reason
    drain_events();
    foreach (events[i]) begin
      if (events[i].code != int'(EVT_RANGE_REFUSED) || events[i].host != 0) continue;
      model.bump("directed checks");
      if ((events[i].info & 'hF) != RANGE_HOST_COHERENT)
        model.error($sformatf("RANGE_REFUSED of host 0 gives reason %0d", events[i].info & 'hF));
    end
    check_logs();
  endtask

  // Random commands under random traffic from every host
  task test_capacity_random();
    int result;
    int pool_base;
    int pool;
    int steps;
    int value;
    int done;
    slv_model_txn txn;
    required = '{"read data checked", "write completions checked", "refusals checked",
                 "memory reads matched", "memory writes matched", "sanitized blocks checked",
                 "command results checked"};
    steps = 40;
    if ($value$plusargs("commands=%d", value)) steps = value;
    min_transactions = num_hosts * 400;
    pool_base = 64;
    pool = 2 * num_mports;
    setup_private(1, 1'b1, WAYS_1, 0, 1'b0, 32);

    // Every host reaches the whole pool through range 1
    for (int host = 0; host < num_hosts; host++) begin
      set_range(host, 1, 1'b1, hpa_block(host, 1), hpa_block(host, 1) + pool - 1, pool_base, result);
      for (int index = 0; index < pool; index++)
        gens[host].add_block(hpa_block(host, 1) + index, block_shift, 12);
      gens[host].read_percent = 60;
      gens[host].wrback_percent = 5;
      host_ctl[host].lifo_tags = rng.percent(50);
      host_ctl[host].ready_percent = int'(rng.range(60, 100));
    end
    for (int index = 0; index < pool; index += 2)
      add_block(pool_base + index, 8'(1 << rng.below(num_hosts)));
    start_traffic();
    drain_logs = 1'b1;

    done = 0;
    for (int step = 0; step < steps; step++) begin
      int block;
      int roll;
      bit [7:0] owners;
      cmd_opcode_e opcode;
      bit group_free;
      block = pool_base + int'(rng.below(pool));
      roll = int'(rng.below(100));
      owners = 8'(rng.range(1, (1 << num_hosts) - 1));
      group_free = 1'b1;
      for (int other = block - block % num_mports; other < block - block % num_mports + num_mports; other++)
        if (model.blocks.state[other] != BLOCK_FREE) group_free = 1'b0;

      // Mostly commands that the block's state allows, the rest at random
      if (roll < 80) begin
        if (model.blocks.state[block] != BLOCK_FREE) opcode = rng.percent(50) ? CMD_RELEASE : CMD_MOVE;
        else if (group_free && rng.percent(40)) opcode = CMD_SET_INTERLEAVE;
        else opcode = CMD_ADD;
      end else begin
        opcode = cmd_opcode_e'(rng.below(4));
      end

      // The gaining owners of a MOVE never include a losing one
      if (opcode == CMD_MOVE && model.blocks.state[block] == BLOCK_ASSIGNED) begin
        owners &= ~8'(model.blocks.owners[block]);
        if (owners == 0) opcode = CMD_RELEASE;
      end
      if (roll >= 97) begin
        fm_command(cmd_opcode_e'(4 + rng.below(4)), block, owners, 1'b0, WAYS_1, 0, result);
      end else begin
        fm_command(opcode, block, owners, 1'b0, (roll < 80) ? random_ways() : ways_e'(rng.below(4)),
                   int'(rng.below((roll < 80) ? GRANULE_MAX + 1 : 6)), result);
      end
      if (result == CMD_DONE) done++;
      repeat (rng.below(1500)) @(posedge vif.clk);
    end
    $display("cycle %0d: %0d random commands, %0d done", cycle, steps, done);
    notes.push_back($sformatf("%0d random commands, %0d done", steps, done));
    stop_generators();
    wait_idle(100_000);

    // Every host reads every block of the pool, checked against the block table of the model
    for (int host = 0; host < num_hosts; host++) begin
      for (int index = 0; index < pool; index++) begin
        do_request(host, 1'b0, REQ_RDNC, line_addr(hpa_block(host, 1) + index, 1), '0, txn);
        model.bump("directed checks");
      end
    end
    check_logs();
  endtask

  // Result that the register reference gives for a command on a block in the given state
  function cmd_result_e spec_result(cmd_opcode_e opcode, block_state_e block_state,
                                    bit [7:0] owners);
    if ((opcode == CMD_ADD || opcode == CMD_MOVE) && (owners & 8'((1 << num_hosts) - 1)) == 0)
      return CMD_ERR_NO_OWNER;
    if (opcode == CMD_ADD) return (block_state == BLOCK_FREE) ? CMD_DONE : CMD_ERR_NOT_FREE;
    return (block_state == BLOCK_ASSIGNED) ? CMD_DONE : CMD_ERR_NOT_ASSIGNED;
  endfunction

  // Compare the model's prediction of the last command with the register reference
  function void expect_prediction(cmd_result_e expected, string what);
    cmd_result_e predicted;
    predicted = model.predicted[model.predicted.size() - 1];
    model.bump("directed checks");
    if (predicted != expected)
      model.error($sformatf("%0s: the model predicts %0s, the register reference gives %0s", what,
                            cmd_result_name(predicted), cmd_result_name(expected)));
  endfunction

  function void expect_result(int result, cmd_result_e expected, string what);
    model.bump("directed checks");
    if (result != int'(expected))
      model.error($sformatf("%0s gave %0s, expected %0s", what, cmd_result_name(cmd_result_e'(result)),
                            cmd_result_name(expected)));
  endfunction

  // Random block of a range whose state is settled and matches
  function int pick_block(int first, int count, block_state_e wanted, int avoid = -1);
    int found[$];
    for (int block = first; block < first + count; block++) begin
      if (block != avoid && !model.blocks.busy[block] && model.blocks.state[block] == wanted)
        found.push_back(block);
    end
    if (found.size() == 0) return -1;
    return found[rng.below(found.size())];
  endfunction

  function bit [7:0] random_owners();
    return 8'(rng.range(1, (1 << num_hosts) - 1));
  endfunction

  // Owner set that keeps at least one of the current owners
  function bit [7:0] overlapping_owners(int block);
    bit [7:0] current;
    bit [7:0] owners;
    current = 8'(model.blocks.owners[block]);
    do owners = random_owners(); while ((owners & current) == 0);
    return owners;
  endfunction

  // Opcode and owners of a random command with no interleave fields
  task random_command(input int block, output cmd_opcode_e opcode, output bit [7:0] owners);
    opcode = cmd_opcode_e'(rng.below(3));
    owners = rng.percent(10) ? (8'hFF << num_hosts) : random_owners();
    if (opcode == CMD_MOVE && model.blocks.state[block] == BLOCK_ASSIGNED && rng.percent(50))
      owners = overlapping_owners(block);
  endtask

  function cmd_opcode_e allowed_opcode(block_state_e found);
    if (found == BLOCK_FREE) return CMD_ADD;
    return rng.percent(50) ? CMD_RELEASE : CMD_MOVE;
  endfunction

  // Write a command while others may be queued, checking the model against the reference
  task queue_command(input cmd_opcode_e opcode, input int block, input bit [7:0] owners,
                     input block_state_e found, input string what);
    issue_command(opcode, block, owners, 1'b0, WAYS_1, 0);
    expect_prediction(spec_result(opcode, found, owners), what);
  endtask

  // A command that sanitizes, on an assigned block or a free one not yet sanitized, started and
  // taken by the manager
  task start_long_command(input int first, input int count, output int block,
                          output cmd_opcode_e opcode, output block_state_e after);
    bit [7:0] owners;
    block_state_e found;
    int fresh[$];
    for (int candidate = first; candidate < first + count; candidate++)
      if (model.blocks.state[candidate] == BLOCK_FREE && !model.blocks.sanitized[candidate])
        fresh.push_back(candidate);
    if (fresh.size() > 0 && rng.percent(30)) block = fresh[rng.below(fresh.size())];
    else block = pick_block(first, count, BLOCK_ASSIGNED);
    found = model.blocks.state[block];
    if (found == BLOCK_FREE) begin
      opcode = CMD_ADD;
      owners = random_owners();
    end else begin
      opcode = rng.percent(50) ? CMD_RELEASE : CMD_MOVE;
      owners = overlapping_owners(block);
    end
    queue_command(opcode, block, owners, found, "long command");
    after = (opcode == CMD_RELEASE) ? BLOCK_FREE : BLOCK_ASSIGNED;
    wait_taken(2_000);
  endtask

  // Mistaken and queued commands under random traffic on a pool of private blocks
  task test_capacity_random_refusals();
    string kinds[$];
    int pool_base;
    int pool;
    int steps;
    int value;
    int result;
    int results_before;
    slv_model_txn txn;
    kinds = '{"MOVE to its owners", "MOVE to overlapping owners", "ADD of an active block",
              "RELEASE or MOVE of a free block", "ADD or MOVE with no owner",
              "command behind a sanitize", "command while one runs", "command to a full queue"};
    required = '{"read data checked", "write completions checked", "refusals checked",
                 "memory reads matched", "memory writes matched", "sanitized blocks checked",
                 "command results checked", "directed checks"};
    foreach (kinds[i]) required.push_back(kinds[i]);
    required.push_back("queued command done behind a sanitize");
    steps = 32;
    if ($value$plusargs("commands=%d", value)) steps = value;
    min_transactions = num_hosts * 400;
    pool_base = 64;
    pool = 2 * num_mports;
    setup_private(1, 1'b1, WAYS_1, 0, 1'b0, 32);

    // Every host reaches the whole pool through range 1
    for (int host = 0; host < num_hosts; host++) begin
      set_range(host, 1, 1'b1, hpa_block(host, 1), hpa_block(host, 1) + pool - 1, pool_base, result);
      for (int index = 0; index < pool; index++)
        gens[host].add_block(hpa_block(host, 1) + index, block_shift, 12);
      gens[host].read_percent = 60;
      gens[host].wrback_percent = 5;
      host_ctl[host].lifo_tags = rng.percent(50);
      host_ctl[host].ready_percent = int'(rng.range(60, 100));
    end
    for (int index = 0; index < pool; index += 2)
      add_block(pool_base + index, random_owners());
    start_traffic();

    for (int step = 0; step < steps; step++) begin
      int kind;
      int block;
      int other;
      int assigned;
      bit [7:0] owners;
      cmd_opcode_e opcode;
      block_state_e after;
      kind = (step < kinds.size()) ? step : int'(rng.below(kinds.size()));

      // Keep about half of the pool assigned
      assigned = 0;
      for (int index = 0; index < pool; index++)
        if (model.blocks.state[pool_base + index] == BLOCK_ASSIGNED) assigned++;
      if (assigned < pool / 2) begin
        block = pick_block(pool_base, pool, BLOCK_FREE);
        fm_command(CMD_ADD, block, random_owners(), 1'b0, WAYS_1, 0, result);
        expect_result(result, CMD_DONE, "ADD of a free block");
      end
      if (assigned == pool) begin
        block = pick_block(pool_base, pool, BLOCK_ASSIGNED);
        fm_command(CMD_RELEASE, block, '0, 1'b0, WAYS_1, 0, result);
        expect_result(result, CMD_DONE, "RELEASE of an assigned block");
      end
      $display("cycle %0d: step %0d, %0s", cycle, step, kinds[kind]);
      model.bump(kinds[kind]);

      case (kind)
        // MOVE to the owner set it already has
        0: begin
          block = pick_block(pool_base, pool, BLOCK_ASSIGNED);
          fm_command(CMD_MOVE, block, 8'(model.blocks.owners[block]), 1'b0, WAYS_1, 0, result);
          expect_result(result, CMD_DONE, kinds[kind]);
        end

        // MOVE that keeps some owners and may add others
        1: begin
          block = pick_block(pool_base, pool, BLOCK_ASSIGNED);
          fm_command(CMD_MOVE, block, overlapping_owners(block), 1'b0, WAYS_1, 0, result);
          expect_result(result, CMD_DONE, kinds[kind]);
        end

        // ADD of an assigned block, with any owners and mode
        2: begin
          block = pick_block(pool_base, pool, BLOCK_ASSIGNED);
          fm_command(CMD_ADD, block, random_owners(), rng.percent(30), WAYS_1, 0, result);
          expect_result(result, CMD_ERR_NOT_FREE, kinds[kind]);
        end

        // RELEASE or MOVE of a free block
        3: begin
          block = pick_block(pool_base, pool, BLOCK_FREE);
          opcode = rng.percent(50) ? CMD_RELEASE : CMD_MOVE;
          fm_command(opcode, block, random_owners(), 1'b0, WAYS_1, 0, result);
          expect_result(result, CMD_ERR_NOT_ASSIGNED, kinds[kind]);
        end

        // Owner mask with no host of the build, on a block of either state
        4: begin
          block = pool_base + int'(rng.below(pool));
          opcode = rng.percent(50) ? CMD_ADD : CMD_MOVE;
          fm_command(opcode, block, 8'hFF << num_hosts, 1'b0, WAYS_1, 0, result);
          expect_result(result, CMD_ERR_NO_OWNER, kinds[kind]);
        end

        // A second command on a block whose command is sanitizing it
        5: begin
          results_before = cmd_results_seen;
          start_long_command(pool_base, pool, block, opcode, after);
          expect_busy("while the first command runs");
          random_command(block, opcode, owners);
          if (rng.percent(50)) opcode = allowed_opcode(after);
          queue_command(opcode, block, owners, after, kinds[kind]);
          if (model.predicted[model.predicted.size() - 1] == CMD_DONE)
            model.bump("queued command done behind a sanitize");
          expect_cmd_count(1, "with a command queued behind one on the same block");
          wait_results(results_before + 2, 400_000);
        end

        // A command on another block while one runs
        6: begin
          results_before = cmd_results_seen;
          start_long_command(pool_base, pool, block, opcode, after);
          other = pool_base + int'(rng.below(pool - 1));
          if (other >= block) other++;
          random_command(other, opcode, owners);
          queue_command(opcode, other, owners, model.blocks.state[other], kinds[kind]);
          expect_cmd_count(1, "with a command queued behind one on another block");
          wait_results(results_before + 2, 400_000);
        end

        // Four commands queued behind a running one, then a write to the full queue
        default: begin
          int queued;
          results_before = cmd_results_seen;
          start_long_command(pool_base, pool, block, opcode, after);
          random_command(block, opcode, owners);
          if (rng.percent(50)) opcode = allowed_opcode(after);
          queue_command(opcode, block, owners, after, "command queued on the running block");
          if (model.predicted[model.predicted.size() - 1] == CMD_DONE)
            model.bump("queued command done behind a sanitize");
          queued = 1;
          for (int index = 0; queued < 4; index++) begin
            other = pool_base + (block - pool_base + 1 + index) % pool;
            random_command(other, opcode, owners);
            queue_command(opcode, other, owners, model.blocks.state[other], "queued command");
            queued++;
          end
          expect_cmd_count(4, "with the queue full");
          other = pool_base + int'(rng.below(pool));
          random_command(other, opcode, owners);
          issue_command(opcode, other, owners, 1'b0, WAYS_1, 0, 1'b1);
          expect_cmd_count(4, "after a write to the full queue");
          wait_results(results_before + 5, 800_000);
          model.bump("directed checks");
          if (queue_full_blocks.size() != 0)
            model.error($sformatf("%0d QUEUE_FULL results missing", queue_full_blocks.size()));
        end
      endcase
      repeat (rng.below(1500)) @(posedge vif.clk);
    end
    $display("cycle %0d: %0d steps, %0d QUEUE_FULL results", cycle, steps, queue_full_seen);
    notes.push_back($sformatf("%0d steps of mistaken and queued commands, %0d QUEUE_FULL results",
                              steps, queue_full_seen));
    stop_generators();
    wait_idle(100_000);

    // Every host reads every block of the pool, checked against the block table of the model
    for (int host = 0; host < num_hosts; host++) begin
      for (int index = 0; index < pool; index++) begin
        do_request(host, 1'b0, REQ_RDNC, line_addr(hpa_block(host, 1) + index, 1), '0, txn);
        model.bump("directed checks");
      end
    end
    check_logs();
  endtask

  // Hosts that may receive a BIInv while a command changes a shared-coherent block
  function void allow_snoops();
    for (int host = 0; host < num_hosts; host++) begin
      host_ctl[host].allow_bisnp = 1'b0;
      for (int index = 0; index < shared_count; index++) begin
        int block;
        block = shared_base + index;
        if ((model.blocks.coherent[block] && model.blocks.owners[block][host])
            || (model.blocks.busy[block] && model.blocks.busy_coherent[block]
                && model.blocks.busy_owners[block][host]))
          host_ctl[host].allow_bisnp = 1'b1;
      end
    end
  endfunction

  // Requests of every host to a block that the device has taken and not answered
  function int in_flight_to(int block);
    int total;
    total = 0;
    for (int host = 0; host < num_hosts; host++) begin
      foreach (host_ctl[host].outstanding[tag]) begin
        slv_model_txn txn;
        txn = host_ctl[host].outstanding[tag];
        if (txn.issued && txn.decoded && txn.block == block) total++;
      end
    end
    return total;
  endfunction

  // Random ADD, RELEASE and MOVE on shared-coherent blocks under coherent traffic
  task test_capacity_random_coherent();
    bit [7:0] owners;
    int steps;
    int value;
    int result;
    int in_flight;
    int commands_done;
    slv_model_txn txn;
    required = '{"coherent fills checked", "BISNP checked", "back-invalidates answered",
                 "write-backs accepted", "sanitized blocks checked", "refusals checked",
                 "read data checked", "command results checked", "directed checks",
                 "gaining host reads zeros", "losing host refused"};
    steps = 16;
    if ($value$plusargs("commands=%d", value)) steps = value;
    min_transactions = 1_000;
    do owners = random_owners(); while ($countones(owners) < 2 && num_hosts > 1);
    setup_coherent(2 * num_mports, owners, 1'b1);

    // Every host sends to the same lines of every shared block, owner or not
    for (int host = 0; host < num_hosts; host++) begin
      caches[host].private_percent = 30;
      caches[host].wrback_percent = 10;
      for (int index = 0; index < shared_count; index++)
        for (int offset = 0; offset < 12; offset++)
          caches[host].lines.push_back(shared_line(host, index, offset * 37 + index));
      host_ctl[host].lifo_tags = rng.percent(50);
      host_ctl[host].ready_percent = int'(rng.range(60, 100));
      gens[host].limit = -1;
    end
    shake_hosts();
    in_flight = 0;
    commands_done = 0;

    for (int step = 0; step < steps; step++) begin
      int block;
      int index;
      int roll;
      int gainer;
      cmd_opcode_e opcode;
      bit [7:0] new_owners;
      cmd_result_e expected;
      block_state_e found;
      index = int'(rng.below(shared_count));
      block = shared_base + index;
      found = model.blocks.state[block];
      roll = int'(rng.below(100));

      // Mostly commands that the state allows, MOVE often to overlapping owners
      new_owners = (found == BLOCK_ASSIGNED && rng.percent(50)) ? overlapping_owners(block)
                                                                 : random_owners();
      if (roll < 85) begin
        if (found == BLOCK_FREE) opcode = CMD_ADD;
        else opcode = (roll < 55) ? CMD_MOVE : CMD_RELEASE;
      end else begin
        opcode = cmd_opcode_e'(rng.below(3));
        if (roll >= 95) new_owners = 8'hFF << num_hosts;
      end
      expected = spec_result(opcode, found, new_owners);

      // Traffic from every host. New coherent requests stop during an ADD or MOVE, because a
      // fill of the new epoch may arrive before the result event has been read.
      for (int host = 0; host < num_hosts; host++) caches[host].limit = -1;
      repeat (rng.range(800, 3000)) @(posedge vif.clk);
      if (opcode != CMD_RELEASE)
        for (int host = 0; host < num_hosts; host++) caches[host].limit = caches[host].issued;
      drain_records();
      in_flight += in_flight_to(block);
      $display("cycle %0d: command %0d on shared block %0d, owners 0x%0h to 0x%0h, %0d requests in flight",
               cycle, opcode, block, model.blocks.owners[block], new_owners, in_flight_to(block));
      fm_command(opcode, block, new_owners, 1'b1, WAYS_1, 0, result);
      expect_result(result, expected, "command on a shared-coherent block");
      if (expected != CMD_DONE) continue;
      commands_done++;

      // Every copy of the block is gone, so the hosts forget it
      for (int host = 0; host < num_hosts; host++) caches[host].forget_block(block);
      allow_snoops();

      // A new owner reads zeros, with RdS or RdE, and a host outside the set is refused
      if (opcode == CMD_RELEASE) continue;
      gainer = -1;
      for (int host = 0; host < num_hosts; host++)
        if (new_owners[host] && (gainer < 0 || rng.percent(50))) gainer = host;
      for (int offset = 0; offset < 3; offset++) begin
        take(gainer, index, longint'(offset * 37 + index), rng.percent(50) ? REQ_RDS : REQ_RDE, txn);
        expect_data(txn, '0, "new owner of a shared-coherent block");
        model.bump("gaining host reads zeros");
      end
      for (int host = 0; host < num_hosts; host++) begin
        if (new_owners[host]) continue;
        txn = caches[host].request(shared_line(host, index, 5 * 37 + index), REQ_RDS);
        wait_txn(txn, 20_000);
        expect_status(txn, STATUS_ACCESS_ERR, "host outside the new owner set");
        model.bump("losing host refused");
        break;
      end
    end
    $display("cycle %0d: %0d commands on shared-coherent blocks, %0d done, %0d requests in flight at them",
             cycle, steps, commands_done, in_flight);
    notes.push_back($sformatf("%0d commands on shared-coherent blocks, %0d done, %0d requests in flight at them",
                              steps, commands_done, in_flight));
    model.bump("directed checks");
    if (in_flight == 0) model.error("no request was in flight at any command");

    // Traffic ends, then each assigned line is read back by an owner
    for (int host = 0; host < num_hosts; host++) caches[host].limit = caches[host].issued;
    stop_generators();
    wait_quiet(100_000, "at the end");
    for (int index = 0; index < shared_count; index++) begin
      int block;
      block = shared_base + index;
      if (model.blocks.state[block] != BLOCK_ASSIGNED) continue;
      for (int host = 0; host < num_hosts; host++) begin
        if (!model.blocks.owners[block][host]) continue;
        read_current(host, index, longint'(index));
        break;
      end
    end
    record_cache_counts();
    check_logs();
  endtask

  // MOVE while the losing host has requests of the block in every place where one can wait
  task test_move_drain_all();
    localparam int LONG_LATENCY = 3000;
    int result;
    int block;
    int first_new;
    int places;
    longint written_cycle;
    longint result_cycle;
    longint offsets[2][MAX_MPORTS][$];
    int used[2][MAX_MPORTS];
    int held[string];
    int held_pipe[string][2];
    int completed[string];
    int refused[string];
    string place_names[$];
    slv_model_txn placed[string][$];
    slv_model_txn txn;
    slv_model_txn reads[$];
    required = '{"read data checked", "write completions checked", "refusals checked",
                 "sanitized blocks checked", "memory writes matched", "directed checks"};
    min_transactions = 3_000;
    place_names = '{"write waiting for memory", "write waiting for its NDR",
                    "read waiting for DRS credit", "behind a write of its line"};
    setup_private(2, 1'b0, (num_mports >= 4) ? WAYS_4 : WAYS_2, 0, 1'b0, 64);
    block = host_first_block[0];
    mem_ctl.check_line_overlap = 1'b1;

    // Host 1 reads the block through range 1 and is refused until the move ends
    set_range(1, 1, 1'b1, hpa_block(1, 1), hpa_block(1, 1), block, result);
    first_new = gens[1].good_lines.size();
    gens[1].add_block(hpa_block(1, 1), block_shift, 64);
    for (int index = first_new; index < gens[1].good_lines.size(); index++)
      gens[1].read_only[gens[1].good_lines[index]] = 1'b1;
    for (longint offset = 64; offset < (longint'(1) << lines_shift); offset++) begin
      int port;
      longint channel_addr;
      channel_of(0, line_addr(hpa_block(0, 0), offset), port, channel_addr);
      offsets[pipe_of(offset)][port].push_back(offset);
    end
    host_ctl[0].keep_finished = 1'b1;
    host_ctl[1].keep_finished = 1'b1;
    start_traffic();
    repeat (2000) @(posedge vif.clk);

    // Stop host 0's traffic, hold its NDR and DRS credits, then write lines and wait for their
    // memory responses. Its generator would otherwise spend every tag on requests that wait here.
    gens[0].limit = gens[0].reads_issued + gens[0].writes_issued;
    host_ctl[0].ndr_ready_percent = 0;
    host_ctl[0].link_hold_until[slv_tb_host_ctl::LINK_DRS] = 64'h7fff_ffff_ffff_ffff;
    for (int pipe = 0; pipe < 2; pipe++) begin
      for (int port = 0; port < num_mports; port++) begin
        placed["write waiting for its NDR"].push_back(
            host_ctl[0].send(1'b1, RWD_WRNC, HPA_LINE_W'(line_addr(hpa_block(0, 0),
                                                                   offsets[pipe][port][used[pipe][port]++])),
                             rng.line()));
      end
    end
    wait_written(placed["write waiting for its NDR"], 20_000);

    // Reads whose data finds no DRS credit, more than the link held
    for (int index = 0; index < 48 / (2 * num_mports); index++) begin
      for (int pipe = 0; pipe < 2; pipe++) begin
        for (int port = 0; port < num_mports; port++) begin
          placed["read waiting for DRS credit"].push_back(
              host_ctl[0].send(1'b0, REQ_RDNC, HPA_LINE_W'(line_addr(hpa_block(0, 0),
                                                                     offsets[pipe][port][used[pipe][port]++]))));
        end
      end
    end
    repeat (600) @(posedge vif.clk);

    // Writes at a long memory latency, each with a write and a read of its line behind it
    mem_ctl.latency = LONG_LATENCY;
    for (int pipe = 0; pipe < 2; pipe++) begin
      for (int port = 0; port < num_mports; port++) begin
        longint addr;
        addr = line_addr(hpa_block(0, 0), offsets[pipe][port][used[pipe][port]++]);
        placed["write waiting for memory"].push_back(host_ctl[0].send(1'b1, RWD_WRNC, HPA_LINE_W'(addr),
                                                                      rng.line()));
        placed["behind a write of its line"].push_back(host_ctl[0].send(1'b1, RWD_WRNC, HPA_LINE_W'(addr),
                                                                        rng.line()));
        placed["behind a write of its line"].push_back(host_ctl[0].send(1'b0, REQ_RDNC, HPA_LINE_W'(addr)));
      end
    end
    repeat (400) @(posedge vif.clk);
    mem_ctl.latency = 80;

    // Host 0's later requests queue at the grant stage behind a slow token rate
    set_qos(0, 1, 8, 2, 0, 0);
    gens[0].limit = -1;
    repeat (200) @(posedge vif.clk);
    places = 0;

    // Note where each directed request waits as the command is written
    foreach (place_names[i]) begin
      string name;
      name = place_names[i];
      held[name] = 0;
      held_pipe[name] = '{0, 0};
      foreach (placed[name][j]) begin
        txn = placed[name][j];
        if (!txn.issued || txn.done) continue;
        if (name == "write waiting for memory" && (txn.record == null || txn.record.mem_written))
          continue;
        if (name == "write waiting for its NDR" && (txn.record == null || !txn.record.mem_written))
          continue;
        held[name]++;
        places++;
        held_pipe[name][pipe_of(longint'(txn.addr))]++;
      end
      $display("cycle %0d: %0d requests of host 0 %0s (%0d in pipeline 0, %0d in pipeline 1)", cycle,
               held[name], name, held_pipe[name][0], held_pipe[name][1]);
    end
    $display("cycle %0d: host 0 has %0d requests outstanding, %0d of them directed and waiting",
             cycle, host_ctl[0].outstanding.size(), places);
    notes.push_back($sformatf("host 0 had %0d requests outstanding at the MOVE, %0d of them directed and held",
                              host_ctl[0].outstanding.size(), places));

    // Let the held places go while the drain runs
    fork
      begin
        repeat (1500) @(posedge vif.clk);
        host_ctl[0].ndr_ready_percent = 5;
        host_ctl[0].link_hold_until[slv_tb_host_ctl::LINK_DRS] = 0;
        repeat (1500) @(posedge vif.clk);
        host_ctl[0].ndr_ready_percent = -1;
        set_qos(0, 1, 0, 16, 0, 0);
      end
    join_none

    // Move under traffic and keep every host sending
    written_cycle = cycle;
    fm_command(CMD_MOVE, block, 8'b10, 1'b0, WAYS_1, 0, result);
    result_cycle = cycle;
    model.bump("directed checks");
    if (result != CMD_DONE) model.error($sformatf("MOVE gave result %0d", result));
    $display("cycle %0d: MOVE took %0d cycles", cycle, result_cycle - written_cycle);
    repeat (2000) @(posedge vif.clk);
    stop_generators();
    wait fork;
    wait_idle(100_000);

    // Each directed request completed or was refused, and every place was filled in both pipelines
    foreach (place_names[i]) begin
      string name;
      name = place_names[i];
      completed[name] = 0;
      refused[name] = 0;
      foreach (placed[name][j]) begin
        txn = placed[name][j];
        model.bump("directed checks");
        if (txn.done && (txn.resp_drs || txn.resp_status == STATUS_OK)) completed[name]++;
        else if (txn.done && txn.resp_status == STATUS_ACCESS_ERR) refused[name]++;
        else model.error($sformatf("%0s %0s ended neither completed nor refused", txn.describe(), name));
      end
      $display("%0s: %0d held at the command, %0d completed, %0d refused", name, held[name],
               completed[name], refused[name]);
      notes.push_back($sformatf("%0s: %0d held at the MOVE (%0d and %0d by pipeline), %0d completed, %0d refused",
                                name, held[name], held_pipe[name][0], held_pipe[name][1],
                                completed[name], refused[name]));
      model.bump("directed checks");
      if (held_pipe[name][0] == 0 || held_pipe[name][1] == 0)
        model.error($sformatf("no request %0s in pipeline %0d when the MOVE was written", name,
                              held_pipe[name][0] == 0 ? 0 : 1));
    end
    tally_command(0, block, written_cycle, result_cycle, "MOVE");

    // The gaining host reads zeros from every line, then its own data, and the losing host is refused
    host_ctl[0].keep_finished = 1'b0;
    host_ctl[1].keep_finished = 1'b0;
    host_ctl[0].finished.delete();
    host_ctl[1].finished.delete();
    read_zeros(1, hpa_block(1, 1), "gaining host reads a moved line");
    write_read(1, hpa_block(1, 1), 48);
    for (int index = 0; index < 16; index++) begin
      do_request(0, 1'b0, REQ_RDNC, line_addr(hpa_block(0, 0), longint'(index * 37)), '0, txn);
      expect_status(txn, STATUS_ACCESS_ERR, "losing host reads a moved line");
      do_request(0, 1'b1, RWD_WRNC, line_addr(hpa_block(0, 0), longint'(index * 37)), rng.line(), txn);
      expect_status(txn, STATUS_ACCESS_ERR, "losing host writes a moved line");
    end
    check_logs();
  endtask

  // Wait until the memory has answered each write
  task wait_written(input slv_model_txn txns[$], input longint limit);
    longint started;
    started = cycle;
    foreach (txns[i]) begin
      while (!txns[i].issued || txns[i].record == null || !txns[i].record.mem_written) begin
        @(posedge vif.clk);
        if (cycle - started > limit)
          fail_now($sformatf("%0s has no memory write response after %0d cycles", txns[i].describe(),
                             limit));
      end
    end
  endtask

endclass
