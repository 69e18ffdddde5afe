// Top-level tests of filter evictions, the back-invalidate table, port resets and flushes

// Tracker-to-filter port of each pipeline, logged by slv_tb_lookup_monitor while enabled is set
class slv_tb_filter_trace;
  typedef enum int {
    OFFER,
    TRANSFER,
    RESULT,
    EVICT_ENTRY,
    BI_DONE,
    READ_READY
  } kind_e;

  typedef struct {
    longint cycle;
    kind_e kind;
    int entry;
    int host;
    op_e op;
    longint line;
    sf_outcome_e outcome;
  } item_t;

  static bit enabled;
  static item_t items[2][$];
  static bit ready_known[2];
  static bit ready_value[2];

  static function void keep(int pipe, item_t item);
    bit repeated;
    repeated = item.kind == OFFER && items[pipe].size() > 0 && items[pipe][$].kind == OFFER
               && items[pipe][$].entry == item.entry && items[pipe][$].cycle == item.cycle - 1;
    items[pipe].push_back(item);
    if (verbose && !repeated)
      $display("cycle %0d: filter %0d: %0s entry 0x%0h host %0d %0s line 0x%0h%0s", item.cycle, pipe,
               item.kind.name(), item.entry, item.host, item.op.name(), item.line,
               (item.kind == RESULT) ? {" ", item.outcome.name()} : "");
  endfunction

  static function void add(int pipe, longint cycle, kind_e kind, int entry);
    keep(pipe, '{cycle: cycle, kind: kind, entry: entry, host: 0, op: OP_BAD, line: 0,
                 outcome: SF_PROCEED});
  endfunction

  static function void lookup(int pipe, longint cycle, bit transfer, sf_lookup_t lookup);
    keep(pipe, '{cycle: cycle, kind: transfer ? TRANSFER : OFFER, entry: int'(lookup.entry),
                 host: int'(lookup.host), op: lookup.op, line: longint'(lookup.dpa_line),
                 outcome: SF_PROCEED});
  endfunction

  static function void result(int pipe, longint cycle, sf_result_t result);
    keep(pipe, '{cycle: cycle, kind: RESULT, entry: int'(result.entry), host: 0, op: OP_BAD,
                 line: longint'(result.victim_line), outcome: result.outcome});
  endfunction

  // Read ready, logged when it changes; the entry field holds the new value
  static function void read_ready(int pipe, longint cycle, bit value);
    if (ready_known[pipe] && ready_value[pipe] == value) return;
    ready_known[pipe] = 1'b1;
    ready_value[pipe] = value;
    add(pipe, cycle, READ_READY, int'(value));
  endfunction

  static function void clear();
    foreach (items[pipe]) items[pipe].delete();
    ready_known = '{1'b0, 1'b0};
  endfunction
endclass

class slv_tb_filter_tests extends slv_tb_coherent_tests;

  function new(virtual slv_tb_ctrl_if vif, int num_hosts, int num_mports, int block_shift);
    super.new(vif, num_hosts, num_mports, block_shift);
  endfunction

  task run_test(string name);
    case (name)
      "coherent_same_offset": test_coherent_same_offset();
      "coherent_evict_rde": test_coherent_evict_rde();
      "coherent_table_full": test_coherent_table_full();
      "coherent_evict_same_hash": test_coherent_evict_same_hash();
      "coherent_evict_older_read": test_coherent_evict_older(1'b0);
      "coherent_evict_emptied_way": test_coherent_evict_older(1'b1);
      "coherent_evict_held_read": test_coherent_evict_held_read();
      "coherent_bi_port_reset": test_coherent_bi_port_reset();
      "coherent_port_reset_64": test_coherent_port_reset_64();
      "coherent_port_reset_pulse": test_coherent_port_reset_pulse();
      "coherent_port_reset_inflight": test_coherent_port_reset_inflight();
      "coherent_port_reset_sweep": test_coherent_port_reset_sweep();
      "coherent_release": test_coherent_release();
      "coherent_flush_revisit": test_coherent_flush_revisit();
      default: super.run_test(name);
    endcase
  endtask

  // BIInvs of one offset over a run of blocks. The eviction tests assume that the set index is
  // taken from the low line bits, so that these lines share a set.
  function int set_snoops(int host, int first, int count, longint offset);
    int total;
    total = 0;
    for (int index = first; index < first + count; index++) total += snoops_at(host, index, offset);
    return total;
  endfunction

  // Lines at one offset of different blocks are tracked apart
  task test_coherent_same_offset();
    slv_model_txn txn;
    int owner;
    int taker;
    required = '{"coherent fills checked", "BISNP checked", "back-invalidates answered",
                 "forced write-backs", "directed checks"};
    min_transactions = 18;
    setup_coherent(8, 8'((1 << num_hosts) - 1), 1'b0);
    owner = 0;
    taker = 1;
    for (int distance = 1; distance < 8; distance *= 2) begin
      longint offset;
      int indexes[2];
      slv_line_t values[2];
      offset = longint'(70 + distance);
      indexes = '{0, distance};
      foreach (indexes[i]) begin
        own_modified(owner, indexes[i], offset);
        values[i] = cached_data(owner, indexes[i], offset);
      end

      // Take each line from the owner, the second block first
      for (int i = 1; i >= 0; i--) begin
        int prior;
        prior = snoops_at(owner, indexes[i], offset);
        take(taker, indexes[i], offset, REQ_RDE, txn);
        expect_data(txn, values[i], $sformatf("RdE of line %0d of block %0d, also modified in block %0d",
                                              offset, shared_base + indexes[i],
                                              shared_base + indexes[1 - i]));
        wait_quiet(10_000, "same offset");
        model.bump("directed checks");
        if (snoops_at(owner, indexes[i], offset) != prior + 1)
          model.error($sformatf("RdE of line %0d of block %0d sent the modified owner %0d BIInvs, expected 1",
                                offset, shared_base + indexes[i], snoops_at(owner, indexes[i], offset) - prior));
      end
      $display("cycle %0d: blocks %0d and %0d at line offset %0d done", cycle, shared_base,
               shared_base + distance, offset);
    end
    record_cache_counts();
    check_logs();
  endtask

  // A miss in a full set evicts, also while ownership requests of the set are outstanding
  task test_coherent_evict_rde();
    slv_model_txn txns[$];
    slv_model_txn txn;
    longint offset;
    int owner;
    int taker;
    int prior;
    int evictions;
    required = '{"coherent fills checked", "BISNP checked", "back-invalidates answered",
                 "write-backs accepted", "forced write-backs", "evictions seen", "directed checks",
                 "lines read back"};
    min_transactions = 40;
    setup_coherent(12, 8'((1 << num_hosts) - 1), 1'b0);
    owner = 0;
    taker = 1;
    offset = 40;

    // Eight lines of one set, modified at one owner, then a ninth line
    for (int index = 0; index < 8; index++) txns.push_back(
        caches[owner].request(shared_line(owner, index, offset), REQ_RDE));
    wait_all(txns, 20_000);
    for (int index = 0; index < 8; index++) caches[owner].store(shared_line(owner, index, offset));
    prior = set_snoops(owner, 0, 8, offset);
    take(taker, 8, offset, REQ_RDE, txn);

    // The requester does not wait for its eviction's back-invalidates
    repeat (500) @(posedge vif.clk);
    wait_quiet(10_000, "first eviction");
    evictions = set_snoops(owner, 0, 8, offset) - prior;
    $display("cycle %0d: a ninth line of the set sent the owner %0d BIInvs", cycle, evictions);
    model.bump("directed checks");
    if (evictions != 1)
      model.error($sformatf("RdE of a ninth line in a full set sent %0d eviction BIInvs, expected 1",
                            evictions));
    else model.bump("evictions seen");

    // Evict while the owner holds its write-backs and the taker asks for every line of the set
    txns.delete();
    caches[owner].hold_wrbacks = 1'b1;
    txns.push_back(caches[taker].request(shared_line(taker, 9, offset), REQ_RDE));
    repeat (200) @(posedge vif.clk);
    for (int index = 0; index < 8; index++) begin
      if (caches[owner].state_of(shared_line(owner, index, offset)) != COPY_INVALID
          || caches[owner].writing.exists(shared_line(owner, index, offset)))
        txns.push_back(caches[taker].request(shared_line(taker, index, offset), REQ_RDE));
    end
    repeat (1000) @(posedge vif.clk);
    model.bump("directed checks");
    foreach (txns[i]) begin
      if (txns[i].done && i > 0)
        model.error($sformatf("%0s completed while the owner held its WrBack", txns[i].describe()));
    end
    caches[owner].hold_wrbacks = 1'b0;
    wait_all(txns, 40_000);
    wait_quiet(20_000, "eviction under ownership requests");
    $display("cycle %0d: eviction under ownership requests done", cycle);

    // Every host on the twelve lines of the set
    for (int host = 0; host < num_hosts; host++)
      for (int index = 0; index < 12; index++)
        caches[host].lines.push_back(shared_line(host, index, offset));
    run_coherent((num_hosts >= 8) ? 40 : 150, 0, 2_000_000);
    for (int index = 0; index < 12; index++) read_current(int'(rng.below(num_hosts)), index, offset);
    wait_quiet(20_000, "read-back");
    record_cache_counts();
    check_logs();
  endtask

  // The back-invalidate table full of entries whose dirty owner holds its write-backs (R3)
  task test_coherent_table_full();
    slv_model_txn owned[$];
    slv_model_txn taken[$];
    slv_model_txn others[$];
    int indexes[$];
    longint offsets[$];
    bit used[longint];
    int entries;
    int owner;
    int taker;
    int third;
    int prior;
    longint started;
    required = '{"coherent fills checked", "BISNP checked", "back-invalidates answered",
                 "write-backs accepted", "forced write-backs", "directed checks", "lines read back"};
    min_transactions = 60;
    setup_coherent(4, 8'((1 << num_hosts) - 1), 1'b0);
    owner = 0;
    taker = 1;
    third = other_host(owner, taker);
    entries = (num_hosts >= 8) ? 32 : 8;

    // Lines spread over blocks, sets and pipelines, plus fresh lines for the third host
    while (offsets.size() < entries + 8 + 12) begin
      int index;
      longint offset;
      index = int'(rng.below(4));
      offset = longint'(rng.below(1 << lines_shift));
      if (used.exists(shared_device_line(index, offset))) continue;
      used[shared_device_line(index, offset)] = 1'b1;
      indexes.push_back(index);
      offsets.push_back(offset);
    end
    for (int i = 0; i < entries + 8; i++)
      owned.push_back(caches[owner].request(shared_line(owner, indexes[i], offsets[i]), REQ_RDE));
    wait_all(owned, 20_000);
    for (int i = 0; i < entries + 8; i++) caches[owner].store(shared_line(owner, indexes[i], offsets[i]));

    // Fill the table with back-invalidates of the dirty owner
    caches[owner].hold_wrbacks = 1'b1;
    prior = caches[owner].snoops_seen;
    for (int i = 0; i < entries + 8; i++)
      taken.push_back(caches[taker].request(shared_line(taker, indexes[i], offsets[i]), REQ_RDE));
    started = cycle;
    while (caches[owner].snoops_seen - prior < entries && cycle - started < 3_000) @(posedge vif.clk);
    $display("cycle %0d: the owner holds %0d BIInvs while its WrBacks wait", cycle,
             caches[owner].snoops_seen - prior);

    // More coherent requests behind the full table
    for (int i = entries + 8; i < entries + 20; i++)
      others.push_back(caches[third].request(shared_line(third, indexes[i], offsets[i]),
                                             (i % 3 == 0) ? REQ_RDNC : REQ_RDS));
    repeat (3_000) @(posedge vif.clk);
    model.bump("directed checks");
    foreach (taken[i])
      if (taken[i].done) model.error($sformatf("%0s completed before the owner's WrBack", taken[i].describe()));
    caches[owner].hold_wrbacks = 1'b0;
    wait_all(taken, 100_000);
    wait_all(others, 100_000);
    wait_quiet(50_000, "full table");
    model.bump("directed checks");
    if (caches[owner].snoops_seen - prior != entries + 8)
      model.error($sformatf("the owner received %0d BIInvs for %0d taken lines",
                            caches[owner].snoops_seen - prior, entries + 8));
    $display("cycle %0d: full table drained", cycle);
    for (int i = 0; i < entries + 20; i += 3) read_current(owner, indexes[i], offsets[i]);
    wait_quiet(20_000, "read-back");
    record_cache_counts();
    check_logs();
  endtask

  // An eviction whose victim has the requester's line hash (R2)
  task test_coherent_evict_same_hash();
    int groups[4];
    int patterns[4];
    int pool_range[$];
    int pool_block[$];
    longint pool_offset[$];
    longint pool_line[$];
    int class_size;
    longint base_offset;
    int result;
    required = '{"coherent fills checked", "BISNP checked", "back-invalidates answered",
                 "evictions seen", "same-hash evictions", "lines read back"};
    min_transactions = 100;
    patterns = '{0, 3, 5, 6};
    wait_init();
    for (int host = 0; host < num_hosts; host++) gens[host] = new(seed, host);

    // Four groups of two blocks, whose block bits 8 to 10 undo offset bits 6 to 8 in the hash
    for (int range_index = 0; range_index < 4; range_index++) begin
      groups[range_index] = shared_base ^ (patterns[range_index] << 8);
      for (int host = 0; host < num_hosts; host++)
        set_range(host, range_index, 1'b1, hpa_block(host, range_index), hpa_block(host, range_index) + 1,
                  groups[range_index], result);
    end
    for (int range_index = 0; range_index < 4; range_index++)
      for (int block = 0; block < 2; block++)
        fm_command(CMD_ADD, groups[range_index] + block, 8'((1 << num_hosts) - 1), 1'b1, WAYS_1, 0,
                   result);
    attach_caches(8'((1 << num_hosts) - 1), 1'b0);

    // Lines of one set: equal low six bits and pipeline; a class of them shares one hash
    base_offset = 5;
    class_size = 0;
    for (int range_index = 0; range_index < 4; range_index++) begin
      for (int block = 0; block < 2; block++) begin
        for (int step = 0; step < (1 << (lines_shift - 6)); step++) begin
          longint offset;
          longint dpa_line;
          bit same_hash;
          offset = base_offset | (longint'(step) << 6);
          if (pipe_of(offset) != pipe_of(base_offset)) continue;
          dpa_line = (longint'(groups[range_index] + block) << lines_shift) | offset;
          same_hash = hash_of_line(DPA_LINE_W'(dpa_line))
                      == hash_of_line(DPA_LINE_W'((longint'(groups[0]) << lines_shift) | base_offset));
          if (!same_hash && (block == 0 || pool_line.size() - class_size >= 8)) continue;
          pool_range.push_back(range_index);
          pool_block.push_back(block);
          pool_offset.push_back(offset);
          pool_line.push_back(dpa_line);
          if (same_hash) class_size++;
        end
      end
    end
    $display("set of line offset %0d: %0d lines, %0d of them on the requester's hash", base_offset,
             pool_line.size(), class_size);
    if (class_size < 2) fail_now("fewer than two lines of one set share a line hash");

    // One request at a time, so every other BIInv comes from the request's eviction
    for (int step = 0; step < 240; step++) begin
      int pick;
      int host;
      int prior[$];
      longint line;
      slv_model_txn txn;
      host = int'(rng.below(num_hosts));
      do pick = int'(rng.below(pool_line.size()));
      while (rng.percent(50) && hash_of_line(DPA_LINE_W'(pool_line[pick]))
                                != hash_of_line(DPA_LINE_W'(pool_line[0])));
      line = line_addr(hpa_block(host, pool_range[pick]) + pool_block[pick], pool_offset[pick]);
      if (caches[host].state_of(line) == COPY_EXCLUSIVE || caches[host].state_of(line) == COPY_MODIFIED) begin
        caches[host].store(line);
        continue;
      end
      foreach (pool_line[i]) begin
        int total;
        total = 0;
        for (int other = 0; other < num_hosts; other++)
          total += caches[other].snoops_of(line_addr(hpa_block(other, pool_range[i]) + pool_block[i],
                                                     pool_offset[i]));
        prior.push_back(total);
      end
      txn = caches[host].request(line, (caches[host].state_of(line) == COPY_SHARED || rng.percent(70))
                                       ? REQ_RDE : REQ_RDS);
      wait_txn(txn, 20_000);
      repeat (300) @(posedge vif.clk);
      wait_quiet(10_000, "same-hash eviction");
      foreach (pool_line[i]) begin
        int total;
        if (i == pick) continue;
        total = 0;
        for (int other = 0; other < num_hosts; other++)
          total += caches[other].snoops_of(line_addr(hpa_block(other, pool_range[i]) + pool_block[i],
                                                     pool_offset[i]));
        if (total == prior[i]) continue;
        model.bump("evictions seen");
        if (hash_of_line(DPA_LINE_W'(pool_line[i])) == hash_of_line(DPA_LINE_W'(pool_line[pick])))
          model.bump("same-hash evictions");
      end
    end
    $display("cycle %0d: %0d evictions seen, %0d of them of a victim on the requester's hash", cycle,
             model.counted("evictions seen"), model.counted("same-hash evictions"));
    foreach (pool_line[i]) begin
      slv_model_txn txn;
      int reader;
      longint line;
      reader = int'(rng.below(num_hosts));
      line = line_addr(hpa_block(reader, pool_range[i]) + pool_block[i], pool_offset[i]);
      case (caches[reader].state_of(line))
        COPY_MODIFIED, COPY_EXCLUSIVE: begin
          txn = caches[reader].write_back(line);
          wait_txn(txn, 20_000);
        end
        COPY_SHARED: caches[reader].drop(line);
        default: ;
      endcase
      txn = caches[reader].request(line, REQ_RDNC);
      wait_txn(txn, 20_000);
      model.bump("lines read back");
    end
    wait_quiet(20_000, "read-back");
    record_cache_counts();
    check_logs();
  endtask

  // An eviction of a line whose older request has not looked it up yet (S1), or whose way a
  // WrBack empties (S2)
  task test_coherent_evict_older(input bit emptied);
    int owner;
    int follower;
    int evicter;
    required = '{"coherent fills checked", "BISNP checked", "back-invalidates answered",
                 "write-backs accepted", "directed checks", "lines read back"};
    if (!emptied) required.push_back("coherent RdNC data checked");
    min_transactions = 100;
    setup_coherent(12, 8'((1 << num_hosts) - 1), 1'b0);
    owner = 0;
    follower = 1;
    evicter = other_host(owner, follower);
    for (int round = 0; round < 6; round++) begin
      slv_model_txn txns[$];
      slv_model_txn follow[$];
      slv_model_txn evict;
      slv_line_t values[8];
      longint offset;
      longint started;
      offset = longint'(7 + 9 * round);

      // The owner holds eight lines of one set modified
      for (int index = 0; index < 8; index++)
        txns.push_back(caches[owner].request(shared_line(owner, index, offset), REQ_RDE));
      wait_all(txns, 20_000);
      for (int index = 0; index < 8; index++) begin
        caches[owner].store(shared_line(owner, index, offset));
        values[index] = cached_data(owner, index, offset);
      end
      txns.delete();

      if (!emptied) begin
        // RdNC of every line, and a ninth line's miss among them while the WrBacks wait
        caches[owner].hold_wrbacks = 1'b1;
        for (int index = 0; index < 8; index++)
          follow.push_back(caches[follower].request(shared_line(follower, index, offset), REQ_RDNC));
        started = cycle;
        while (!follow[round].issued && cycle - started < 2_000) @(posedge vif.clk);
        evict = caches[evicter].request(shared_line(evicter, 8, offset), REQ_RDS);
        repeat (400) @(posedge vif.clk);
        caches[owner].hold_wrbacks = 1'b0;
      end else begin
        // A ninth line's miss marks a way, the owner writes every line back, then RdS of each
        evict = caches[evicter].request(shared_line(evicter, 8, offset), REQ_RDS);
        started = cycle;
        while (!evict.issued && cycle - started < 2_000) @(posedge vif.clk);
        repeat (2 * round) @(posedge vif.clk);
        for (int index = 0; index < 8; index++)
          txns.push_back(caches[owner].write_back(shared_line(owner, index, offset)));
        for (int index = 0; index < 8; index++)
          follow.push_back(caches[follower].request(shared_line(follower, index, offset), REQ_RDS));
      end
      wait_all(follow, 40_000);
      wait_all(txns, 40_000);
      wait_txn(evict, 40_000);
      wait_quiet(20_000, "eviction round");
      foreach (follow[index])
        expect_data(follow[index], values[index], emptied ? "RdS of a written-back line under eviction"
                                                          : "RdNC older than the eviction of its line");

      // Every copy the follower holds must be tracked, so the owner's RdE back-invalidates it
      if (emptied) begin
        for (int index = 0; index < 8; index++) begin
          slv_model_txn txn;
          int prior;
          bit shared;
          shared = caches[follower].state_of(shared_line(follower, index, offset)) == COPY_SHARED;
          prior = snoops_at(follower, index, offset);
          take(owner, index, offset, REQ_RDE, txn);
          wait_quiet(10_000, "follower copies");
          model.bump("directed checks");
          if (shared && snoops_at(follower, index, offset) != prior + 1)
            model.error($sformatf("line %0d of the set: the follower's shared copy was not back-invalidated by an RdE",
                                  index));
        end
      end
      $display("cycle %0d: round %0d at line offset %0d done", cycle, round, offset);
      if (round == 5) for (int index = 0; index < 9; index++) read_current(follower, index, offset);
    end
    wait_quiet(20_000, "read-back");
    record_cache_counts();
    check_logs();
  endtask

  // Victim line of the first eviction outcome of a pipeline since the trace was cleared
  function longint first_victim(int pipe);
    foreach (slv_tb_filter_trace::items[pipe][i]) begin
      slv_tb_filter_trace::item_t item;
      item = slv_tb_filter_trace::items[pipe][i];
      if (item.kind == slv_tb_filter_trace::RESULT && item.outcome == SF_EVICT) return item.line;
    end
    return -1;
  endfunction

  // Whether read ready stayed low from the first cycle to the last
  function bit ready_low(int pipe, longint first, longint last);
    bit value;
    bit known;
    known = 1'b0;
    value = 1'b1;
    foreach (slv_tb_filter_trace::items[pipe][i]) begin
      slv_tb_filter_trace::item_t item;
      item = slv_tb_filter_trace::items[pipe][i];
      if (item.kind != slv_tb_filter_trace::READ_READY || item.cycle > last) continue;
      if (item.cycle <= first) begin
        known = 1'b1;
        value = item.entry[0];
      end else if (item.entry[0]) begin
        return 1'b0;
      end
    end
    return known && !value;
  endfunction

  // The miss in the full set must evict the read's line while the read waits for a table entry
  // at the port, and the read's next lookup must follow the eviction's back-invalidate. The
  // read counts as waiting from the cycle in which it would have transferred with an entry free,
  // which is its REQ transfer plus the miss's own latency from REQ to lookup.
  function void check_held_read(int pipe, slv_model_txn miss, slv_model_txn read, longint miss_line,
                                longint line, string name);
    slv_tb_filter_trace::item_t items[$];
    op_e op;
    longint miss_cycle;
    longint evict_cycle;
    longint due_cycle;
    longint early_transfer;
    longint report_cycle;
    longint lookup_cycle;
    longint done_cycle;
    longint transfer_cycle;
    int miss_entry;
    int order;
    int evictions;
    int reports;
    int entry;
    items = slv_tb_filter_trace::items[pipe];
    op = (read.opcode == REQ_RDS) ? OP_RDS : OP_RDNC;
    miss_cycle = -1;
    evict_cycle = -1;
    early_transfer = -1;
    report_cycle = -1;
    lookup_cycle = -1;
    done_cycle = -1;
    transfer_cycle = -1;
    miss_entry = -1;
    order = -1;
    evictions = 0;
    reports = 0;
    entry = -1;

    // The miss, its eviction outcome and the eviction entry reported for it
    foreach (items[i]) begin
      if (miss_cycle < 0 && items[i].kind == slv_tb_filter_trace::TRANSFER
          && items[i].host == miss.host && items[i].op == OP_RDE && items[i].line == miss_line) begin
        miss_cycle = items[i].cycle;
        miss_entry = items[i].entry;
      end
      if (items[i].kind != slv_tb_filter_trace::RESULT || items[i].outcome != SF_EVICT) continue;
      if (evict_cycle < 0 && items[i].entry == miss_entry && items[i].line == line) begin
        evict_cycle = items[i].cycle;
        order = evictions;
      end
      evictions++;
    end
    if (evict_cycle < 0) begin
      model.error($sformatf("%0s round: the miss of line 0x%0h (lookup at cycle %0d) got no SF_EVICT naming line 0x%0h in pipeline %0d, so the case did not arise",
                            name, miss_line, miss_cycle, line, pipe));
      return;
    end
    model.bump("evictions seen");
    foreach (items[i]) begin
      if (items[i].kind != slv_tb_filter_trace::EVICT_ENTRY) continue;
      if (reports == order) begin
        entry = items[i].entry;
        report_cycle = items[i].cycle;
      end
      reports++;
    end
    if (entry < 0) begin
      model.error($sformatf("%0s round: the tracker reported no eviction entry for the SF_EVICT of line 0x%0h at cycle %0d",
                            name, line, evict_cycle));
      return;
    end

    // The eviction's own lookup, and the end of its back-invalidate
    foreach (items[i]) begin
      if (items[i].cycle < report_cycle) continue;
      if (lookup_cycle < 0 && items[i].kind == slv_tb_filter_trace::TRANSFER
          && items[i].op == OP_EVICT && items[i].entry == entry)
        lookup_cycle = items[i].cycle;
      if (done_cycle < 0 && items[i].kind == slv_tb_filter_trace::BI_DONE && items[i].entry == entry)
        done_cycle = items[i].cycle;
    end
    if (lookup_cycle < 0 || done_cycle < 0 || done_cycle < lookup_cycle) begin
      model.error($sformatf("%0s round: eviction entry 0x%0h of line 0x%0h has lookup cycle %0d and back-invalidate done cycle %0d",
                            name, entry, line, lookup_cycle, done_cycle));
      return;
    end

    // The read's lookups before and after the eviction outcome
    foreach (items[i]) begin
      if (items[i].kind != slv_tb_filter_trace::TRANSFER || items[i].host != read.host
          || items[i].op != op || items[i].line != line)
        continue;
      if (items[i].cycle <= evict_cycle && early_transfer < 0) early_transfer = items[i].cycle;
      if (items[i].cycle > evict_cycle && transfer_cycle < 0) transfer_cycle = items[i].cycle;
    end
    due_cycle = longint'(read.issue_cycle) + miss_cycle - longint'(miss.issue_cycle);
    $display("cycle %0d: %0s round in pipeline %0d: REQs of the miss and the read at cycles %0d and %0d, miss looks up at cycle %0d, read due at cycle %0d, SF_EVICT of line 0x%0h at cycle %0d, eviction entry 0x%0h looks up at cycle %0d, its back-invalidate done at cycle %0d, the read looks up at cycle %0d",
             cycle, name, pipe, miss.issue_cycle, read.issue_cycle, miss_cycle, due_cycle, line,
             evict_cycle, entry, lookup_cycle, done_cycle, transfer_cycle);

    // The case arose only if the read waited for an entry when the eviction came
    if (early_transfer >= 0 || due_cycle > evict_cycle || !ready_low(pipe, due_cycle, evict_cycle)) begin
      model.error($sformatf("%0s round: the read of line 0x%0h was not waiting for a table entry when its line was evicted at cycle %0d (due at cycle %0d, read ready low throughout: %0d, lookup at cycle %0d), so the case did not arise",
                            name, line, evict_cycle, due_cycle, ready_low(pipe, due_cycle, evict_cycle),
                            early_transfer));
      return;
    end
    model.bump("held reads checked");
    if (transfer_cycle < 0)
      model.error($sformatf("%0s round: the read of line 0x%0h never looked up after the eviction of its line",
                            name, line));
    else if (transfer_cycle <= done_cycle)
      model.error($sformatf("%0s round: the read of line 0x%0h looked up at cycle %0d, before the back-invalidate of its line's eviction (SF_EVICT at cycle %0d) was done at cycle %0d",
                            name, line, transfer_cycle, evict_cycle, done_cycle));
  endfunction

  // A read waits in the tracker's read lookup register for a table entry when a miss in a full
  // set evicts its line. The owner answers the victim's BIInv late, after a forced WrBack.
  task test_coherent_evict_held_read();
    longint set_offsets[2];
    bit set_used[longint];
    int owner;
    int reader;
    int entries;
    int set_bits;
    required = '{"coherent fills checked", "coherent RdNC data checked", "BISNP checked",
                 "back-invalidates answered", "write-backs accepted", "forced write-backs",
                 "evictions seen", "held reads checked", "directed checks"};
    min_transactions = 30;

    // Table entries and set index bits of a filter half in the small builds
    entries = (num_hosts >= 8) ? 16 : 4;
    set_bits = (num_hosts >= 8) ? 10 : 6;
    setup_coherent(12, 8'b0000_0011, 1'b0);
    owner = 0;
    reader = 1;
    host_ctl[reader].quiet();
    set_offsets = '{40, 41};
    foreach (set_offsets[i]) set_used[set_offsets[i] & ((longint'(1) << set_bits) - 1)] = 1'b1;

    for (int round = 0; round < 2; round++) begin
      slv_model_txn txn;
      slv_model_txn holds[$];
      slv_model_txn miss;
      slv_model_txn read;
      slv_line_t expected;
      longint hold_offsets[$];
      longint offset;
      longint victim_line;
      longint seen_line;
      longint started;
      int opcode;
      int pipe;
      int pointer;
      int victim;
      int prior;
      string name;
      opcode = (round == 0) ? REQ_RDS : REQ_RDNC;
      name = (round == 0) ? "RdS" : "RdNC";
      offset = set_offsets[round];
      pipe = pipe_of(offset);

      // Fill the set one line at a time, so way w holds the owner's modified line of block w
      for (int index = 0; index < 8; index++) own_modified(owner, index, offset);

      // Find the victim pointer with a ninth line, which evicts the way at the pointer
      slv_tb_filter_trace::clear();
      slv_tb_filter_trace::enabled = 1'b1;
      take(reader, 8, offset, REQ_RDE, txn);
      wait_quiet(10_000, "eviction at the victim pointer");
      seen_line = first_victim(pipe);
      pointer = -1;
      for (int index = 0; index < 8; index++)
        if (shared_device_line(index, offset) == seen_line) pointer = index;
      if (pointer < 0)
        fail_now($sformatf("%0s round: the ninth line of set %0d evicted line 0x%0h, not a line of the set",
                           name, offset, seen_line));
      victim = (pointer + 1) % 8;
      victim_line = shared_device_line(victim, offset);
      $display("cycle %0d: %0s round: the ninth line evicted way %0d, so the next miss evicts line 0x%0h",
               cycle, name, pointer, victim_line);

      // Clean lines of other sets of the half, owned by the owner
      for (longint candidate = 100; hold_offsets.size() < entries - 1; candidate++) begin
        longint set;
        set = candidate & ((longint'(1) << set_bits) - 1);
        if (pipe_of(candidate) != pipe || set_used.exists(set)) continue;
        set_used[set] = 1'b1;
        hold_offsets.push_back(candidate);
      end
      foreach (hold_offsets[i])
        holds.push_back(caches[owner].request(shared_line(owner, 10 + round, hold_offsets[i]), REQ_RDE));
      wait_all(holds, 20_000);
      holds.delete();

      // Hold every table entry but one with RdEs whose BIInvs the owner does not answer yet
      caches[owner].hold_acks = 1'b1;
      caches[owner].hold_wrbacks = 1'b1;
      prior = caches[owner].snoops_seen;
      foreach (hold_offsets[i])
        holds.push_back(caches[reader].request(shared_line(reader, 10 + round, hold_offsets[i]), REQ_RDE));
      started = cycle;
      while (caches[owner].snoops_seen - prior < entries - 1) begin
        @(posedge vif.clk);
        if (cycle - started > 5_000)
          fail_now($sformatf("%0s round: the owner received %0d of %0d BIInvs", name,
                             caches[owner].snoops_seen - prior, entries - 1));
      end
      repeat (20) @(posedge vif.clk);
      $display("cycle %0d: %0s round: %0d table entries of pipeline %0d wait for the owner", cycle,
               name, entries - 1, pipe);

      // The miss takes the last entry and evicts, and the read of its victim follows it
      expected = current_value(victim, offset);
      prior = snoops_at(owner, victim, offset);
      slv_tb_filter_trace::clear();
      miss = caches[reader].request(shared_line(reader, 9, offset), REQ_RDE);
      read = caches[reader].request(shared_line(reader, victim, offset), opcode);
      started = cycle;
      while (first_victim(pipe) < 0) begin
        @(posedge vif.clk);
        if (cycle - started > 5_000) fail_now($sformatf("%0s round: the miss in the full set did not evict", name));
      end
      if (first_victim(pipe) != victim_line)
        fail_now($sformatf("%0s round: the miss evicted line 0x%0h, not line 0x%0h, so the case did not arise",
                           name, first_victim(pipe), victim_line));
      while (snoops_at(owner, victim, offset) == prior) begin
        @(posedge vif.clk);
        if (cycle - started > 5_000) fail_now($sformatf("%0s round: the eviction sent the owner no BIInv", name));
      end

      // Free the other entries, and let the victim's WrBack and BIAck wait long enough for a
      // read of memory
      caches[owner].release_acks();
      repeat (2_000) @(posedge vif.clk);
      caches[owner].hold_wrbacks = 1'b0;
      wait_all(holds, 40_000);
      wait_txn(miss, 40_000);
      wait_txn(read, 40_000);
      wait_quiet(20_000, "held read");
      slv_tb_filter_trace::enabled = 1'b0;
      expect_data(read, expected, $sformatf("%0s of an evicted line written back late", name));
      check_held_read(pipe, miss, read, shared_device_line(9, offset), victim_line, name);
      $display("cycle %0d: %0s round at line offset %0d done", cycle, name, offset);
    end

    // One response for every request
    model.bump("directed checks");
    if (model.counted("responses") != sum_hosts("sent"))
      model.error($sformatf("%0d responses to %0d requests", model.counted("responses"),
                            sum_hosts("sent")));
    record_cache_counts();
    check_logs();
  endtask

  // Back-invalidates to a host whose port is in reset are answered for it
  task test_coherent_bi_port_reset();
    slv_model_txn txn;
    slv_model_txn taken[4];
    slv_line_t kept[4];
    int owner;
    int taker;
    int prior;
    longint started;
    bit [31:0] word;
    required = '{"coherent fills checked", "BISNP checked", "back-invalidates answered",
                 "directed checks", "lines read back"};
    min_transactions = 100;
    setup_coherent(2, 8'((1 << num_hosts) - 1), 1'b1);
    owner = 0;
    taker = 1;

    // Lines 200 and 203 dirty over a written-back value, 201 shared, 202 clean, 204 shared
    foreach (kept[i]) kept[i] = '0;
    for (int index = 0; index < 5; index++) begin
      longint offset;
      offset = 200 + index;
      case (index)
        0, 3: begin
          own_modified(owner, 0, offset);
          txn = caches[owner].write_back(shared_line(owner, 0, offset));
          wait_txn(txn, 20_000);
          kept[index] = current_value(0, offset);
          own_modified(owner, 0, offset);
        end
        2: take(owner, 0, offset, REQ_RDE, txn);
        default: take(owner, 0, offset, REQ_RDS, txn);
      endcase
    end

    // A BIInv waits at the port when the reset starts
    host_ctl[owner].bisnp_ready_percent = 0;
    taken[3] = caches[taker].request(shared_line(taker, 0, 203), REQ_RDE);
    started = cycle;
    while (!host_ctl[owner].bisnp_offered) begin
      @(posedge vif.clk);
      if (cycle - started > 5_000) fail_now("no BIInv offered to the owner");
    end
    vif.port_reset_req[owner] <= 1'b1;
    started = cycle;
    while (!host_ctl[owner].in_reset) begin
      @(posedge vif.clk);
      if (cycle - started > 100) fail_now("the owner's port did not enter reset");
    end
    host_ctl[owner].bisnp_ready_percent = -1;
    $display("cycle %0d: owner port in reset with a BIInv pending", cycle);

    // New back-invalidates while the port stays in reset
    for (int index = 0; index < 3; index++)
      taken[index] = caches[taker].request(shared_line(taker, 0, 200 + index), REQ_RDE);
    foreach (taken[i]) wait_txn(taken[i], 20_000);
    model.bump("directed checks");
    if (!vif.port_reset_active[owner]) model.error("the owner's port left reset before the RdEs completed");
    foreach (taken[i]) expect_data(taken[i], kept[i], "RdE while the owner's port is in reset");
    $display("cycle %0d: every RdE answered while the owner's port is in reset", cycle);

    // The port leaves reset with nothing left behind
    vif.port_reset_req[owner] <= 1'b0;
    started = cycle;
    while (vif.port_reset_active[owner] || host_ctl[owner].in_reset) begin
      @(posedge vif.clk);
      if (cycle - started > 100_000) fail_now("the owner's port stayed in reset");
    end
    reg_read(REG_PORT_RESET_ACTIVE, word);
    model.bump("directed checks");
    if (word[owner]) model.error("PORT_RESET_ACTIVE still set after the reset ended");
    prior = snoops_at(owner, 0, 204);
    take(taker, 0, 204, REQ_RDE, txn);
    take(owner, 0, 200, REQ_RDS, txn);
    wait_quiet(10_000, "after the reset");
    model.bump("directed checks");
    if (snoops_at(owner, 0, 204) != prior)
      model.error("the reset host received a BIInv for a line it held before the reset");

    // Traffic again on the same lines
    for (int host = 0; host < num_hosts; host++) begin
      for (int index = 0; index < 5; index++) caches[host].lines.push_back(shared_line(host, 0, 200 + index));
      caches[host].private_percent = 30;
    end
    run_coherent(60, 30, 1_000_000);
    for (int index = 0; index < 5; index++) read_current(taker, 0, 200 + index);
    wait_quiet(20_000, "read-back");
    repeat (20) @(posedge vif.clk);
    check_credits(owner);
    record_cache_counts();
    check_logs();
  endtask

  task check_credits(input int host);
    model.bump("directed checks");
    if (host_ctl[host].req_credits != REQ_CREDITS || host_ctl[host].rwd_credits != RWD_CREDITS
        || host_ctl[host].birsp_credits != BIRSP_CREDITS)
      model.error($sformatf("host %0d holds %0d REQ, %0d RWD, %0d BIRSP credits when idle", host,
                            host_ctl[host].req_credits, host_ctl[host].rwd_credits,
                            host_ctl[host].birsp_credits));
  endtask

  // Port reset with 64 tags outstanding, coherent reads among them waiting in the tracker (R7)
  task test_coherent_port_reset_64();
    slv_model_txn owned[$];
    slv_model_txn waiting[$];
    slv_model_txn taken[$];
    int reset_host;
    int holder;
    int third;
    int prior;
    int coherent_outstanding;
    longint started;
    required = '{"coherent fills checked", "BISNP checked", "back-invalidates answered",
                 "requests abandoned", "directed checks", "lines read back"};
    min_transactions = 200;
    setup_coherent(2, 8'((1 << num_hosts) - 1), 1'b1);
    reset_host = 0;
    holder = 1;
    third = other_host(reset_host, holder);

    // The holder keeps eight lines dirty and holds its write-backs
    for (int index = 0; index < 8; index++) own_modified(holder, 1, 300 + index);
    caches[holder].hold_wrbacks = 1'b1;

    // The reset host's RdS of those lines wait for them, its other reads complete unanswered
    host_ctl[reset_host].ready_percent = 0;
    host_ctl[reset_host].max_outstanding = 64;
    for (int index = 0; index < 8; index++) begin
      waiting.push_back(caches[reset_host].request(shared_line(reset_host, 1, 300 + index), REQ_RDS));
      waiting.push_back(caches[reset_host].request(shared_line(reset_host, 0, 300 + index),
                                                   index[0] ? REQ_RDE : REQ_RDS));
    end
    caches[reset_host].private_percent = 100;
    gens[reset_host].limit = -1;
    started = cycle;
    while (host_ctl[reset_host].outstanding.size() < 64) begin
      @(posedge vif.clk);
      if (cycle - started > 20_000) fail_now("the reset host never reached 64 outstanding tags");
    end
    coherent_outstanding = 0;
    foreach (host_ctl[reset_host].outstanding[tag])
      if (host_ctl[reset_host].outstanding[tag].coherent) coherent_outstanding++;
    $display("cycle %0d: resetting host port %0d with %0d tags outstanding, %0d of them coherent", cycle,
             reset_host, host_ctl[reset_host].outstanding.size(), coherent_outstanding);
    model.bump("directed checks");
    if (coherent_outstanding < 16) model.error("fewer than 16 coherent requests outstanding at the reset");

    // Reset, and let the held write-backs go while the port is in reset
    reg_write(REG_PORT_RESET, 32'(1 << reset_host));
    repeat (30) @(posedge vif.clk);
    caches[holder].hold_wrbacks = 1'b0;
    repeat (300) @(posedge vif.clk);
    host_ctl[reset_host].ready_percent = 85;
    host_ctl[reset_host].max_outstanding = NUM_TAGS;
    gens[reset_host].limit = gens[reset_host].reads_issued + gens[reset_host].writes_issued;
    caches[reset_host].private_percent = 0;
    reg_write(REG_PORT_RESET, 32'h0);
    started = cycle;
    while (vif.port_reset_active[reset_host] || host_ctl[reset_host].in_reset) begin
      @(posedge vif.clk);
      if (cycle - started > 100_000) fail_now("the reset host's port stayed in reset");
    end
    $display("cycle %0d: host port %0d left reset", cycle, reset_host);
    wait_quiet(50_000, "after the reset");

    // A stale filter entry of the reset host would draw a BIInv now
    prior = caches[reset_host].snoops_seen;
    for (int index = 0; index < 8; index++) begin
      taken.push_back(caches[third].request(shared_line(third, 1, 300 + index), REQ_RDE));
      taken.push_back(caches[third].request(shared_line(third, 0, 300 + index), REQ_RDE));
    end
    wait_all(taken, 20_000);
    wait_quiet(20_000, "stale entries");
    model.bump("directed checks");
    if (caches[reset_host].snoops_seen != prior)
      model.error($sformatf("host %0d received %0d BIInvs for lines it requested only before its port reset",
                            reset_host, caches[reset_host].snoops_seen - prior));

    // Traffic again, then an idle port
    for (int host = 0; host < num_hosts; host++) begin
      for (int index = 0; index < 8; index++) begin
        caches[host].lines.push_back(shared_line(host, 0, 300 + index));
        caches[host].lines.push_back(shared_line(host, 1, 300 + index));
      end
      caches[host].private_percent = 30;
    end
    run_coherent(60, 30, 1_000_000);
    for (int index = 0; index < 8; index++) begin
      read_current(reset_host, 0, 300 + index);
      read_current(reset_host, 1, 300 + index);
    end
    wait_quiet(20_000, "read-back");
    repeat (20) @(posedge vif.clk);
    check_credits(reset_host);
    record_cache_counts();
    check_logs();
  endtask

  // Link reset request of one cycle on an idle port that holds lines
  task test_coherent_port_reset_pulse();
    slv_model_txn txn;
    int owner;
    int taker;
    int prior[5];
    longint started;
    required = '{"coherent fills checked", "directed checks"};
    min_transactions = 5;
    setup_coherent(2, 8'((1 << num_hosts) - 1), 1'b1);
    owner = 0;
    taker = 1;

    // Take shared and exclusive copies, then idle
    for (int index = 0; index < 5; index++)
      take(owner, 0, 200 + index, (index % 2 == 0) ? REQ_RDS : REQ_RDE, txn);
    wait_quiet(10_000, "before the reset");
    repeat (50) @(posedge vif.clk);

    // Pulse the link reset request
    $display("cycle %0d: one-cycle reset request on host port %0d", cycle, owner);
    vif.port_reset_req[owner] <= 1'b1;
    @(posedge vif.clk);
    vif.port_reset_req[owner] <= 1'b0;
    started = cycle;
    while (!vif.port_reset_active[owner]) begin
      @(posedge vif.clk);
      if (cycle - started > 100) fail_now("the owner's port did not enter reset");
    end
    port_release(owner, 1'b0, "one-cycle reset request");
    repeat (20) @(posedge vif.clk);

    // Take every line exclusively from the other host
    for (int index = 0; index < 5; index++) prior[index] = snoops_at(owner, 0, 200 + index);
    for (int index = 0; index < 5; index++) take(taker, 0, 200 + index, REQ_RDE, txn);
    wait_quiet(10_000, "after the reset");
    for (int index = 0; index < 5; index++) begin
      model.bump("directed checks");
      if (snoops_at(owner, 0, 200 + index) != prior[index])
        model.error($sformatf("line %0d: the reset host received a BIInv for a line it held before the reset",
                              200 + index));
    end
    check_logs();
  endtask

  // Port reset requested 0 to 23 cycles after an RdS of the host
  task test_coherent_port_reset_inflight();
    slv_model_txn txn;
    int owner;
    int taker;
    required = '{"coherent fills checked", "directed checks"};
    min_transactions = 5;
    setup_coherent(2, 8'((1 << num_hosts) - 1), 1'b1);
    owner = 0;
    taker = 1;
    for (int delay = 0; delay < 24; delay++) begin
      int index;
      int prior;
      index = delay % 2;

      // Send the RdS, then hold the reset request for two cycles
      txn = caches[owner].request(shared_line(owner, index, 0), REQ_RDS);
      repeat (delay) @(posedge vif.clk);
      vif.port_reset_req[owner] <= 1'b1;
      repeat (2) @(posedge vif.clk);
      port_release(owner, 1'b0, "reset after an RdS");
      wait_quiet(20_000, "after the reset");
      repeat (20) @(posedge vif.clk);

      // Empty the event log, which holds fewer entries than the resets of the sweep
      drain_events();

      // Take the line from the other host
      prior = snoops_at(owner, index, 0);
      take(taker, index, 0, REQ_RDE, txn);
      wait_quiet(10_000, "after the RdE");
      model.bump("directed checks");
      $display("cycle %0d: reset %0d cycles after the RdS, BIInvs to the reset host %0d", cycle,
               delay, snoops_at(owner, index, 0) - prior);
      if (snoops_at(owner, index, 0) != prior)
        model.error($sformatf("reset %0d cycles after the RdS: the reset host was snooped for the line",
                              delay));
    end
    check_logs();
  endtask

  // Request a port reset held from cycle first for length cycles, and return the first cycle in
  // which reset active is high. Call it between clock edges, at least 3 cycles before first when
  // the request is a PORT_RESET write, because a write takes effect 3 cycles after its call.
  task sweep_reset(input int host, input bit by_register, input longint first, input int length,
                   output longint risen);
    risen = -1;
    fork
      begin
        if (by_register) begin
          repeat (int'(first - 3 - cycle)) @(negedge vif.clk);
          host_ctl[host].reset_requested = 1'b1;
          reg_write(REG_PORT_RESET, 32'(1 << host));
          @(negedge vif.clk);
          repeat (length - 3) @(negedge vif.clk);
          reg_write(REG_PORT_RESET, 32'h0);
        end else begin
          repeat (int'(first - cycle)) @(negedge vif.clk);
          vif.port_reset_req[host] <= 1'b1;
          repeat (length) @(negedge vif.clk);
          vif.port_reset_req[host] <= 1'b0;
        end
      end
      begin
        do begin
          @(negedge vif.clk);
          if (vif.port_reset_active[host]) risen = cycle;
        end while (risen < 0 && cycle < first + 100);
      end
    join
  endtask

  // Host line of an offset counted from the first shared block
  function longint sweep_line(int host, longint offset);
    return shared_line(host, int'(offset >> lines_shift), offset & ((longint'(1) << lines_shift) - 1));
  endfunction

  // Port resets from the link for 1, 2, 3 and 6 cycles and through PORT_RESET for 3 and 6 cycles,
  // each requested 0 to 23 cycles (+max_delay) after the transfer of a lone RdS or RdE, and once
  // more on an idle port. The read's line is line 0 or 1 of the second block, one in each filter
  // half. It is free for link requests, so that every offset meets both opcodes on both lines,
  // and held clean or modified by the other host for PORT_RESET requests.
  // Before that read the host took lines from the other host, wrote one back, kept one modified
  // and read four more in a burst. Afterwards the other host takes every line with RdE, and the
  // reset host must see no BIInv.
  task test_coherent_port_reset_sweep();
    localparam int LINES = 8;
    localparam int SHARED_LINE = 0;
    localparam int WRITTEN_LINE = 1;
    localparam int DIRTY_LINE = 2;
    localparam int FIRST_READ = 3;
    localparam int LAST_READ = 7;
    slv_model_txn txn;
    slv_model_txn pending[$];
    slv_model_txn last_read;
    longint offsets[LINES];
    slv_line_t expected[LINES];
    int owner;
    int taker;
    int max_delay;
    int sources[$];
    int lengths[$];
    int round;
    int lowest_delay;
    int highest_delay;
    required = '{"coherent fills checked", "directed checks", "BISNP checked",
                 "BISNP after a port reset checked", "back-invalidates answered",
                 "write-backs accepted", "requests abandoned"};
    min_transactions = 500;
    if (!$value$plusargs("max_delay=%d", max_delay)) max_delay = 23;
    setup_coherent(2, 8'((1 << num_hosts) - 1), 1'b0, 0, -1);
    owner = 0;
    taker = 1;
    foreach (offsets[i]) offsets[i] = 40 + i;
    offsets[LAST_READ] = (longint'(1) << lines_shift) + 1;
    sources = '{0, 0, 0, 0, 1, 1};
    lengths = '{1, 2, 3, 6, 3, 6};

    // Give every line to the other host
    pending.push_back(caches[taker].request(shared_line(taker, 1, 0), REQ_RDE));
    foreach (offsets[i]) pending.push_back(caches[taker].request(sweep_line(taker, offsets[i]), REQ_RDE));
    wait_all(pending, 20_000);
    pending.delete();
    wait_quiet(10_000, "first takes");

    round = 0;
    lowest_delay = 1_000;
    highest_delay = -1_000;
    foreach (lengths[choice]) begin
      for (int delay = 0; delay <= max_delay + 1; delay++) begin
        bit by_register;
        bit idle;
        int length;
        int last_opcode;
        int last_holder;
        int biinvs_before;
        int last_tag;
        longint planned;
        longint request_cycle;
        longint risen;
        longint started;
        string what;
        by_register = sources[choice] == 1;
        length = lengths[choice];
        idle = delay > max_delay;
        last_opcode = ((delay + choice) % 2 == 0) ? REQ_RDS : REQ_RDE;
        if (by_register) begin
          last_holder = 1 + (delay + choice) % 2;
          last_opcode = (((delay + choice) / 2) % 2 == 0) ? REQ_RDS : REQ_RDE;
        end else begin
          last_holder = 0;
        end
        offsets[LAST_READ] = (longint'(1) << lines_shift) + ((delay + choice) / 2) % 2;
        what = $sformatf("round %0d: %0s reset of %0d cycles %0s", round,
                         by_register ? "PORT_RESET" : "link", length,
                         idle ? "on an idle port"
                              : $sformatf("%0d cycles after an %0s of a line %0s", delay,
                                          (last_opcode == REQ_RDS) ? "RdS" : "RdE",
                                          (last_holder == 0) ? "nobody held"
                                          : (last_holder == 1) ? "the other host held clean"
                                                               : "the other host held modified"));

        // The other host dirties lines and writes others back, so that it holds the last line
        // modified, clean or not at all
        foreach (offsets[i]) begin
          longint line;
          line = sweep_line(taker, offsets[i]);
          if (caches[taker].state_of(line) != COPY_EXCLUSIVE && caches[taker].state_of(line) != COPY_MODIFIED)
            model.error($sformatf("%0s: line %0d: the other host does not own it at the start", what, offsets[i]));
          else if (i == WRITTEN_LINE || i == DIRTY_LINE || i == FIRST_READ || i == FIRST_READ + 2
                   || (i == LAST_READ && last_holder == 2))
            caches[taker].store(line);
          else if (i == FIRST_READ + 1 || i == FIRST_READ + 3 || (i == LAST_READ && last_holder == 0))
            pending.push_back(caches[taker].write_back(line));
        end
        wait_all(pending, 20_000);
        pending.delete();
        foreach (offsets[i]) expected[i] = caches[taker].data[sweep_line(taker, offsets[i])];

        // The reset host takes a shared copy and two owned copies from the other host
        pending.push_back(caches[owner].request(sweep_line(owner, offsets[SHARED_LINE]), REQ_RDS));
        pending.push_back(caches[owner].request(sweep_line(owner, offsets[WRITTEN_LINE]), REQ_RDE));
        pending.push_back(caches[owner].request(sweep_line(owner, offsets[DIRTY_LINE]), REQ_RDE));
        wait_all(pending, 20_000);
        foreach (pending[i]) begin
          model.bump("directed checks");
          if (!pending[i].resp_drs)
            model.error($sformatf("%0s: expected DRS, got NDR %0s", pending[i].describe(),
                                  status_name(pending[i].resp_status)));
        end
        pending.delete();

        // The other host takes the shared line back, which back-invalidates the reset host
        biinvs_before = caches[owner].snoops_of(sweep_line(owner, offsets[SHARED_LINE]));
        take(taker, 0, offsets[SHARED_LINE], REQ_RDE, txn);
        wait_quiet(10_000, "shared line taken back");
        model.bump("directed checks");
        if (caches[owner].snoops_of(sweep_line(owner, offsets[SHARED_LINE])) != biinvs_before + 1)
          model.error($sformatf("%0s: the reset host held line %0d shared and received %0d BIInvs for the other host's RdE, expected 1",
                                what, offsets[SHARED_LINE],
                                caches[owner].snoops_of(sweep_line(owner, offsets[SHARED_LINE])) - biinvs_before));

        // Write one line back and keep the other modified, whose data the reset will lose
        expected[DIRTY_LINE] = caches[owner].data[sweep_line(owner, offsets[DIRTY_LINE])];
        caches[owner].store(sweep_line(owner, offsets[WRITTEN_LINE]));
        caches[owner].store(sweep_line(owner, offsets[DIRTY_LINE]));
        expected[WRITTEN_LINE] = caches[owner].data[sweep_line(owner, offsets[WRITTEN_LINE])];
        txn = caches[owner].write_back(sweep_line(owner, offsets[WRITTEN_LINE]));
        wait_txn(txn, 20_000);

        // Read four lines in a burst, two of them held modified by the other host
        for (int i = 0; i < 4; i++)
          pending.push_back(caches[owner].request(sweep_line(owner, offsets[FIRST_READ + i]),
                                                  ((i + delay) % 2 == 0) ? REQ_RDE : REQ_RDS));
        wait_all(pending, 20_000);
        pending.delete();
        started = cycle;
        while (host_busy(owner) || host_ctl[owner].req_credits != REQ_CREDITS) begin
          @(posedge vif.clk);
          if (cycle - started > 10_000) fail_now($sformatf("%0s: REQ credits did not come back before the last read", what));
        end
        if (idle) repeat (200) @(posedge vif.clk);

        // Send the lone read and request the reset delay cycles after its transfer
        @(negedge vif.clk);
        planned = cycle + 4;
        request_cycle = planned + (idle ? 0 : delay);
        biinvs_before = caches[owner].snoops_seen;
        last_read = null;
        fork
          if (!idle) begin
            repeat (3) @(negedge vif.clk);
            last_read = caches[owner].request(sweep_line(owner, offsets[LAST_READ]), last_opcode);
          end
          sweep_reset(owner, by_register, request_cycle, length, risen);
        join
        model.bump("directed checks");
        if (risen != request_cycle + 1)
          model.error($sformatf("%0s: request from cycle %0d, reset active first high at cycle %0d",
                                what, request_cycle, risen));
        if (!idle) begin
          if (!last_read.issued || last_read.issue_cycle != planned)
            model.error($sformatf("%0s: the read transferred %0s, planned for cycle %0d, so the reset offset is not the one asked for",
                                  what, last_read.issued ? $sformatf("at cycle %0d", last_read.issue_cycle)
                                                         : "not at all", planned));
          last_tag = int'(last_read.tag);
          if (risen - 1 - last_read.issue_cycle < lowest_delay) lowest_delay = int'(risen - 1 - last_read.issue_cycle);
          if (risen - 1 - last_read.issue_cycle > highest_delay) highest_delay = int'(risen - 1 - last_read.issue_cycle);
        end

        // Leave reset, with every credit back
        started = cycle;
        while (vif.port_reset_active[owner] || host_ctl[owner].in_reset) begin
          @(posedge vif.clk);
          if (cycle - started > 100_000) fail_now($sformatf("%0s: the port stayed in reset", what));
        end
        $display("cycle %0d: %0s: active from cycle %0d to %0d", cycle, what, risen, cycle);
        repeat (30) @(posedge vif.clk);
        check_credits(owner);

        // Reuse the tag of the abandoned read, which must be free in the device
        if (!idle) begin
          txn = host_ctl[owner].send(1'b0, REQ_RDNC, HPA_LINE_W'(shared_line(owner, 0, 900)));
          txn.want_tag = last_tag;
          wait_txn(txn, 20_000);
          expect_data(txn, '0, "read with the tag that was outstanding at the port reset");
        end

        // The other host takes every line the reset host touched
        foreach (offsets[i]) begin
          longint line;
          line = sweep_line(taker, offsets[i]);
          if (caches[taker].state_of(line) == COPY_EXCLUSIVE || caches[taker].state_of(line) == COPY_MODIFIED)
            pending.push_back(caches[taker].write_back(line));
          else caches[taker].drop(line);
        end
        wait_all(pending, 20_000);
        pending.delete();
        foreach (offsets[i]) pending.push_back(caches[taker].request(sweep_line(taker, offsets[i]), REQ_RDE));
        wait_all(pending, 20_000);
        wait_quiet(10_000, "lines taken after the reset");
        foreach (pending[i])
          expect_data(pending[i], expected[i], $sformatf("%0s: RdE of line %0d by the other host", what, offsets[i]));
        pending.delete();
        model.bump("directed checks");
        if (caches[owner].snoops_seen != biinvs_before)
          model.error($sformatf("%0s: the reset host received %0d BIInvs for lines it held or asked for before the reset",
                                what, caches[owner].snoops_seen - biinvs_before));

        // Empty the event log, which holds fewer entries than the resets of the sweep
        drain_events();
        round++;
      end
    end
    notes.push_back($sformatf("%0d port resets, from %0d to %0d cycles after the last read", round,
                              lowest_delay, highest_delay));
    check_logs();
  endtask

  // RELEASE and MOVE of shared-coherent blocks with dirty copies out
  task test_coherent_release();
    bit [7:0] owners;
    int gainer;
    int loser;
    int result;
    int forced_before;
    int forced_after;
    int modified;
    bit used[longint];
    longint offsets[$];
    int indexes[$];
    slv_model_txn txn;
    required = '{"coherent fills checked", "BISNP checked", "back-invalidates answered",
                 "write-backs accepted", "sanitized blocks checked", "refusals checked",
                 "directed checks"};
    min_transactions = 100;
    owners = (num_hosts > 3) ? 8'b0111 : 8'b0011;
    gainer = (num_hosts > 3) ? 3 : 1;
    loser = 0;
    setup_coherent(2, owners, 1'b0);
    while (offsets.size() < 12) begin
      longint offset;
      offset = longint'(rng.below(500));
      if (used.exists(offset)) continue;
      used[offset] = 1'b1;
      offsets.push_back(offset);
      indexes.push_back(offsets.size() % 2);
    end
    for (int host = 0; host < num_hosts; host++) begin
      if (!owners[host]) continue;
      foreach (offsets[i]) caches[host].lines.push_back(shared_line(host, indexes[i], offsets[i]));
    end
    run_coherent(60, 0, 1_000_000);

    // Dirty copies in both blocks, of two different hosts
    for (int index = 0; index < 8; index++) begin
      own_modified((index < 4) ? loser : 1, index / 4, 500 + index % 4);
      offsets.push_back(500 + index % 4);
      indexes.push_back(index / 4);
    end
    wait_quiet(10_000, "before the release");

    for (int block_index = 0; block_index < 2; block_index++) begin
      int block;
      block = shared_base + block_index;
      modified = 0;
      forced_before = 0;
      forced_after = 0;
      for (int host = 0; host < num_hosts; host++) begin
        forced_before += caches[host].forced_wrbacks;
        foreach (offsets[i])
          if (indexes[i] == block_index
              && model.coherent.copy_of(host, shared_device_line(block_index, offsets[i])) == COPY_MODIFIED)
            modified++;
      end

      // The flush writes every dirty copy back before the sanitize
      if (block_index == 0) begin
        fm_command(CMD_RELEASE, block, '0, 1'b0, WAYS_1, 0, result);
        if (result == CMD_DONE) fm_command(CMD_ADD, block, 8'(1 << gainer), 1'b1, WAYS_1, 0, result);
      end else begin
        fm_command(CMD_MOVE, block, 8'(1 << gainer), 1'b1, WAYS_1, 0, result);
      end
      model.bump("directed checks");
      if (result != CMD_DONE) model.error($sformatf("command on shared block %0d gave %0d", block, result));
      for (int host = 0; host < num_hosts; host++) begin
        bit owns_shared;
        forced_after += caches[host].forced_wrbacks;
        caches[host].forget_block(block);
        owns_shared = 1'b0;
        for (int other = shared_base; other < shared_base + 2; other++)
          if (model.blocks.coherent[other] && model.blocks.owners[other][host]) owns_shared = 1'b1;
        host_ctl[host].allow_bisnp = owns_shared;
      end
      $display("cycle %0d: block %0d given to host %0d, %0d dirty copies flushed with %0d WrBacks", cycle,
               block, gainer, modified, forced_after - forced_before);
      if (forced_after - forced_before < modified)
        model.error($sformatf("block %0d held %0d dirty copies but the flush drew %0d WrBacks", block,
                              modified, forced_after - forced_before));

      // The gaining host reads zeros, the losing host is refused
      foreach (offsets[i]) begin
        if (indexes[i] != block_index) continue;
        take(gainer, block_index, offsets[i], REQ_RDS, txn);
        expect_data(txn, '0, "gaining host reads a flushed line");
        if (gainer != loser) begin
          txn = host_ctl[loser].send(1'b0, REQ_RDNC, HPA_LINE_W'(shared_line(loser, block_index, offsets[i])));
          wait_txn(txn, 20_000);
          expect_status(txn, STATUS_ACCESS_ERR, "losing host reads a flushed line");
        end
      end
    end
    wait_quiet(20_000, "after the commands");
    record_cache_counts();
    check_logs();
  endtask

  bit lookups_on;
  int lookups_sent;

  // Offsets of a block's lines in one set of one filter half, in random order
  function void lines_in_set(int set, int half, int set_bits, ref longint offsets[$]);
    longint found[$];
    offsets.delete();
    for (longint upper = 0; upper < (longint'(1) << (lines_shift - set_bits)); upper++) begin
      longint offset;
      offset = (upper << set_bits) | longint'(set);
      if (pipe_of(offset) == half) found.push_back(offset);
    end
    while (found.size() > 0) begin
      int pick;
      pick = int'(rng.below(found.size()));
      offsets.push_back(found[pick]);
      found.delete(pick);
    end
  endfunction

  // RdNC and RdS of the second block's lines at irregular gaps until lookups_on falls
  task start_lookups(input longint offsets[$], input int max_gap, input int stream);
    lookups_on = 1'b1;
    fork
      begin
        slv_tb_rng gaps;
        gaps = new(seed, 400 + stream);
        while (lookups_on) begin
          int host;
          longint line;
          bit queued;
          repeat (gaps.range(1, max_gap)) @(posedge vif.clk);
          host = int'(gaps.below(2));
          line = shared_line(host, 1, offsets[gaps.below(offsets.size())]);
          queued = 1'b0;
          foreach (caches[host].request_queue[i])
            if (longint'(caches[host].request_queue[i].addr) == line) queued = 1'b1;
          if (queued || caches[host].line_busy(line) || caches[host].request_queue.size() >= 4)
            continue;
          if (caches[host].state_of(line) == COPY_SHARED) caches[host].drop(line);
          void'(caches[host].request(line, gaps.percent(50) ? REQ_RDNC : REQ_RDS));
          lookups_sent++;
        end
      end
    join_none
  endtask

  // Copies and unanswered BIInvs of a block's lines
  function int block_copies(int block, output string text);
    int found;
    found = 0;
    text = "";
    for (int host = 0; host < num_hosts; host++) begin
      foreach (caches[host].state[line]) begin
        longint dpa_line;
        dpa_line = caches[host].device_line(line);
        if (dpa_line < 0 || model.coherent.block_of(dpa_line) != block
            || caches[host].state[line] == COPY_INVALID)
          continue;
        found++;
        text = {text, $sformatf("\n  host %0d holds line %0d of the block %0s, %0d BIInvs of it so far",
                                host, dpa_line & ((longint'(1) << lines_shift) - 1),
                                copy_name(caches[host].state[line]), caches[host].snoops_of(line))};
      end
      foreach (caches[host].snoop_line[tag]) begin
        longint dpa_line;
        dpa_line = caches[host].device_line(caches[host].snoop_line[tag]);
        if (dpa_line < 0 || model.coherent.block_of(dpa_line) != block) continue;
        found++;
        text = {text, $sformatf("\n  host %0d has not answered BIInv tag %0d of line %0d", host, tag,
                                dpa_line & ((longint'(1) << lines_shift) - 1))};
      end
    end
    return found;
  endfunction

  // RELEASE of a block with two held lines in each of two neighbouring sets of a filter half,
  // while lookups of another block take the filter at irregular gaps
  task test_coherent_flush_revisit();
    bit [7:0] owners;
    int block;
    int set_bits;
    int sets;
    int stride;
    int result;
    longint lookup_offsets[$];
    bit used[longint];
    required = '{"coherent fills checked", "coherent RdNC data checked", "BISNP checked",
                 "back-invalidates answered", "forced write-backs", "sanitized blocks checked",
                 "flushes checked at the first sanitize write", "directed checks"};
    min_transactions = 400;
    owners = 8'b0011;

    // The filter has 1024 sets a half at full size and 64 in the reduced build. With 64 KB blocks
    // at full size a block has one line in a set, so no set of the flush is visited twice there.
    set_bits = (num_hosts >= 8) ? 10 : 6;
    sets = 1 << set_bits;
    stride = sets / 16;
    setup_coherent(2, owners, 1'b0);
    block = shared_base;

    // Lines of the second block in both halves, for the lookups
    while (lookup_offsets.size() < 64) begin
      longint offset;
      offset = longint'(rng.below(1 << lines_shift));
      if (used.exists(offset) || pipe_of(offset) != lookup_offsets.size() % 2) continue;
      used[offset] = 1'b1;
      lookup_offsets.push_back(offset);
    end

    for (int round = 0; round < 6; round++) begin
      longint offsets[$];
      slv_model_txn txns[$];
      slv_model_txn holds[$];
      int max_gap;
      int pairs;
      int doubled;
      int snoops_before;
      int snoops_after;
      int forced_before;
      int forced_after;
      int copies;
      string text;
      longint written;
      longint first_cycle;

      // Two lines in each set of neighbouring pairs, in both halves
      pairs = 0;
      doubled = 0;
      for (int half = 0; half < 2; half++) begin
        for (int window = 0; window < 16; window++) begin
          int start;
          start = window * stride + int'(rng.below(stride - 1));
          for (int set = start; set < (window + 1) * stride - 1; set++) begin
            longint first[$];
            longint second[$];
            lines_in_set(set, half, set_bits, first);
            lines_in_set(set + 1, half, set_bits, second);
            if (first.size() == 0 || second.size() == 0) continue;
            for (int index = 0; index < 2 && index < first.size(); index++)
              offsets.push_back(first[index]);
            for (int index = 0; index < 2 && index < second.size(); index++)
              offsets.push_back(second[index]);
            if (first.size() >= 2 && second.size() >= 2) doubled++;
            pairs++;
            break;
          end
        end
      end
      if (round == 0 && doubled == 0)
        notes.push_back("a block has fewer than two lines in a set of a filter half in this build, so no flushed set holds two lines");

      // Each line held by an owner, some shared by both, some modified
      foreach (offsets[i]) begin
        int holder;
        bit exclusive;
        holder = int'(rng.below(2));
        exclusive = rng.percent(50);
        holds.push_back(caches[holder].request(shared_line(holder, 0, offsets[i]),
                                               exclusive ? REQ_RDE : REQ_RDS));
        if (!exclusive && rng.percent(40))
          holds.push_back(caches[1 - holder].request(shared_line(1 - holder, 0, offsets[i]), REQ_RDS));
      end
      wait_all(holds, 40_000);
      foreach (holds[i]) expect_data(holds[i], '0, "first read of a line after the block's ADD");
      foreach (offsets[i]) begin
        for (int host = 0; host < 2; host++) begin
          longint line;
          line = shared_line(host, 0, offsets[i]);
          if (caches[host].state_of(line) == COPY_EXCLUSIVE && rng.percent(40)) caches[host].store(line);
        end
      end
      wait_quiet(20_000, "holding the lines");
      $display("cycle %0d: round %0d: %0d lines of block %0d held in %0d pairs of neighbouring sets, %0d pairs with two lines a set",
               cycle, round, offsets.size(), block, pairs, doubled);

      // Lookups of the second block during the RELEASE
      max_gap = 3 + 2 * (round % 4);
      lookups_sent = 0;
      start_lookups(lookup_offsets, max_gap, round);
      repeat (200) @(posedge vif.clk);
      snoops_before = 0;
      forced_before = 0;
      for (int host = 0; host < num_hosts; host++) begin
        snoops_before += caches[host].snoops_seen;
        forced_before += caches[host].forced_wrbacks;
      end
      mem_ctl.sanitize_offers.delete();
      mem_ctl.keep_sanitize_offers = 1'b1;
      first_cycle = -1;
      copies = 0;
      written = cycle;

      // Check the copies when the first sanitize write of the block reaches a port
      fork
        begin
          while (first_cycle < 0 && cycle - written < 200_000) begin
            @(posedge vif.clk);
            foreach (mem_ctl.sanitize_offers[i]) begin
              longint dpa_line;
              dpa_line = model.map.to_device(mem_ctl.sanitize_offers[i].port,
                                             mem_ctl.sanitize_offers[i].addr);
              if (model.coherent.block_of(dpa_line) != block) continue;
              first_cycle = mem_ctl.sanitize_offers[i].cycle;
              copies = block_copies(block, text);
              model.bump("flushes checked at the first sanitize write");
              if (copies > 0)
                model.error($sformatf("round %0d: first sanitize write of block %0d offered at port %0d at cycle %0d while %0d copies or BIInvs of its lines are left:%0s",
                                      round, block, mem_ctl.sanitize_offers[i].port, first_cycle, copies, text));
              break;
            end
            mem_ctl.sanitize_offers.delete();
          end
        end
      join_none
      fm_command(CMD_RELEASE, block, '0, 1'b0, WAYS_1, 0, result);
      lookups_on = 1'b0;
      wait fork;
      mem_ctl.keep_sanitize_offers = 1'b0;
      model.bump("directed checks");
      if (result != CMD_DONE)
        model.error($sformatf("round %0d: RELEASE of block %0d gave %0d", round, block, result));
      if (first_cycle < 0) model.error($sformatf("round %0d: no sanitize write of block %0d seen", round, block));
      wait_quiet(50_000, "after the release");
      snoops_after = 0;
      forced_after = 0;
      for (int host = 0; host < num_hosts; host++) begin
        snoops_after += caches[host].snoops_seen;
        forced_after += caches[host].forced_wrbacks;
      end
      $display("cycle %0d: round %0d: RELEASE done, first sanitize write at cycle %0d, %0d BIInvs, %0d forced WrBacks, %0d lookups of block %0d at gaps of 1 to %0d cycles",
               cycle, round, first_cycle, snoops_after - snoops_before, forced_after - forced_before,
               lookups_sent, block + 1, max_gap);

      // Nothing of the block is left once the command ends
      model.bump("directed checks");
      if (block_copies(block, text) > 0)
        model.error($sformatf("round %0d: copies or BIInvs of block %0d left after its RELEASE:%0s", round,
                              block, text));
      for (int host = 0; host < num_hosts; host++) caches[host].forget_block(block);
      fm_command(CMD_ADD, block, owners, 1'b1, WAYS_1, 0, result);
      model.bump("directed checks");
      if (result != CMD_DONE)
        model.error($sformatf("round %0d: ADD of block %0d gave %0d", round, block, result));

      // The last round's lines read as zeros after the ADD
      if (round == 5) begin
        foreach (offsets[i])
          txns.push_back(caches[i % 2].request(shared_line(i % 2, 0, offsets[i]), REQ_RDNC));
        wait_all(txns, 40_000);
        foreach (txns[i]) expect_data(txns[i], '0, "RdNC of a line after the block's RELEASE and ADD");
      end
    end
    wait_quiet(20_000, "after the rounds");
    record_cache_counts();
    check_logs();
  endtask
endclass
