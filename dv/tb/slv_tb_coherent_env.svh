// Shared-coherent blocks, caching hosts and their helpers

class slv_tb_coherent_env extends slv_tb_tests;
  slv_tb_cache caches[MAX_HOSTS];
  int shared_base;
  int shared_count;

  function new(virtual slv_tb_ctrl_if vif, int num_hosts, int num_mports, int block_shift);
    super.new(vif, num_hosts, num_mports, block_shift);
    shared_base = 64;
    shared_count = 0;
  endfunction

  // Host line of shared block index through range 2
  function longint shared_line(int host, int index, longint offset);
    return line_addr(hpa_block(host, 2) + index, offset);
  endfunction

  function longint shared_device_line(int index, longint offset);
    return (longint'(shared_base + index) << lines_shift) | offset;
  endfunction

  function int other_host(int avoid_first, int avoid_second = -1);
    for (int host = 0; host < num_hosts; host++)
      if (host != avoid_first && host != avoid_second) return host;
    return (avoid_first + 1) % num_hosts;
  endfunction

  // Private blocks, then shared-coherent blocks mapped by every host through range 2. A ways
  // count of 0 or a negative granule is drawn at random.
  task setup_coherent(input int count, input bit [7:0] owners, input bit with_private,
                      input int shared_ways = 0, input int shared_granule = -1);
    int result;
    shared_count = count;
    if (with_private) begin
      setup_private(1, 1'b0, WAYS_1, 0, 1'b0, 64);
    end else begin
      wait_init();
      for (int host = 0; host < num_hosts; host++) gens[host] = new(seed, host);
    end
    for (int block = shared_base; block < shared_base + count; block += num_mports) begin
      ways_e ways;
      int granule;
      case (shared_ways)
        1: ways = WAYS_1;
        2: ways = WAYS_2;
        4: ways = WAYS_4;
        default: ways = random_ways();
      endcase
      granule = (shared_granule >= 0) ? shared_granule : int'(rng.below(GRANULE_MAX + 1));
      set_interleave(block - block % num_mports, ways, granule);
      $display("shared group of block %0d: %0d ways, granule %0d B", block - block % num_mports,
               model.blocks.ways_count(ways), 256 << granule);
    end

    // Ranges first, because a host that owns a shared-coherent block can commit none
    for (int host = 0; host < num_hosts; host++)
      set_range(host, 2, 1'b1, hpa_block(host, 2), hpa_block(host, 2) + count - 1, shared_base,
                result);
    for (int index = 0; index < count; index++) begin
      fm_command(CMD_ADD, shared_base + index, owners, 1'b1, WAYS_1, 0, result);
      if (result != CMD_DONE)
        model.error($sformatf("ADD of shared-coherent block %0d gave %0d", shared_base + index, result));
    end
    attach_caches(owners, with_private);
    $display("cycle %0d: %0d shared-coherent blocks from block %0d, owners 0x%0h", cycle, count,
             shared_base, owners);
  endtask

  function void attach_caches(bit [7:0] owners, bit with_private);
    for (int host = 0; host < num_hosts; host++) begin
      caches[host] = new(host, seed);
      caches[host].private_gen = with_private ? gens[host] : null;
      if (with_private) gens[host].limit = gens[host].reads_issued + gens[host].writes_issued;
      host_ctl[host].cache = caches[host];
      host_ctl[host].allow_bisnp = owners[host];
      host_ctl[host].gen = caches[host];
    end
  endfunction

  function bit host_busy(int host);
    return !host_ctl[host].idle() || caches[host].busy();
  endfunction

  function bit private_busy(int host);
    slv_tb_private_gen gen;
    gen = caches[host].private_gen;
    if (gen == null || caches[host].private_percent == 0) return 1'b0;
    return gen.limit < 0 || gen.reads_issued + gen.writes_issued < gen.limit;
  endfunction

  // Wait until no host has anything outstanding, queued or unanswered
  task wait_quiet(input longint limit, input string what);
    longint started;
    bit busy;
    started = cycle;
    do begin
      repeat (8) @(posedge vif.clk);
      busy = 1'b0;
      for (int host = 0; host < num_hosts; host++) if (host_busy(host)) busy = 1'b1;
      if (cycle - started > limit)
        fail_now($sformatf("%0s: hosts still busy after %0d cycles%0s", what, limit, cache_text()));
    end while (busy);
  endtask

  function string cache_text();
    string text;
    text = "";
    for (int host = 0; host < num_hosts; host++) begin
      if (caches[host] == null || !caches[host].busy()) continue;
      text = {text, $sformatf("\n  host %0d: %0d reads, %0d WrBacks, %0d WrBacks queued, %0d requests queued, %0d BIInvs unanswered%0s",
                              host, caches[host].reading.size(), caches[host].writing.size(),
                              caches[host].wrback_queue.size(), caches[host].request_queue.size(),
                              caches[host].snoop_line.size(),
                              caches[host].hold_wrbacks ? ", WrBacks held" : "")};
    end
    return text;
  endfunction

  // Random coherent traffic mixed with private traffic, until each host has done its share
  task run_coherent(input int per_host, input int private_per_host, input longint limit);
    longint started;
    bit busy;
    started = cycle;
    for (int host = 0; host < num_hosts; host++) begin
      caches[host].limit = caches[host].issued + (caches[host].lines.size() > 0 ? per_host : 0);
      if (caches[host].private_gen != null)
        gens[host].limit = gens[host].reads_issued + gens[host].writes_issued + private_per_host;
    end
    do begin
      repeat (64) @(posedge vif.clk);
      drain_events();
      drain_records();
      busy = 1'b0;
      for (int host = 0; host < num_hosts; host++) begin
        if (caches[host].issued < caches[host].limit || host_busy(host) || private_busy(host))
          busy = 1'b1;
      end
      if (cycle - started > limit)
        fail_now($sformatf("coherent traffic did not finish in %0d cycles%0s", limit, cache_text()));
    end while (busy);
  endtask

  task wait_all(input slv_model_txn txns[$], input longint limit);
    foreach (txns[i]) wait_txn(txns[i], limit);
  endtask

  // Directed request through the host's cache, answered with data
  task take(input int host, input int index, input longint offset, input int opcode,
            output slv_model_txn txn);
    txn = caches[host].request(shared_line(host, index, offset), opcode);
    wait_txn(txn, 20_000);
    model.bump("directed checks");
    if (!txn.resp_drs)
      model.error($sformatf("%0s: expected DRS, got NDR %0s", txn.describe(),
                            status_name(txn.resp_status)));
  endtask

  // Take an owned copy and store to it
  task own_modified(input int host, input int index, input longint offset);
    slv_model_txn txn;
    take(host, index, offset, REQ_RDE, txn);
    if (caches[host].state_of(shared_line(host, index, offset)) != COPY_INVALID)
      caches[host].store(shared_line(host, index, offset));
  endtask

  function slv_line_t cached_data(int host, int index, longint offset);
    longint line;
    line = shared_line(host, index, offset);
    return caches[host].data.exists(line) ? caches[host].data[line] : '0;
  endfunction

  function int snoops_at(int host, int index, longint offset);
    return caches[host].snoops_of(shared_line(host, index, offset));
  endfunction

  function slv_line_t current_value(int index, longint offset);
    slv_model_cline line;
    line = model.coherent.line_of(shared_device_line(index, offset));
    return line.values[0];
  endfunction

  // Read a line with RdNC after the reader gave its own copy up; the model checks the value
  task read_current(input int reader, input int index, input longint offset);
    slv_model_txn txn;
    longint line;
    longint started;
    line = shared_line(reader, index, offset);
    started = cycle;
    while (caches[reader].line_busy(line)) begin
      @(posedge vif.clk);
      if (cycle - started > 20_000) fail_now($sformatf("line 0x%0h of host %0d stays busy", line, reader));
    end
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
    if (txn.resp_drs && model.coherent.line_of(shared_device_line(index, offset)).values.size() == 1
        && txn.resp_data != current_value(index, offset))
      model.error($sformatf("%0s: final read returned 0x%0h, current value 0x%0h", txn.describe(),
                            txn.resp_data[63:0], current_value(index, offset)[63:0]));
  endtask

  function int memory_writes();
    int total;
    total = 0;
    for (int port = 0; port < num_mports; port++) total += mem_ctl.writes[port];
    return total;
  endfunction

  // Vary how each host drains and grants
  function void shake_hosts();
    for (int host = 0; host < num_hosts; host++) begin
      host_ctl[host].lifo_tags = rng.percent(50);
      host_ctl[host].ready_percent = int'(rng.range(50, 100));
      host_ctl[host].credit_gap_percent = int'(rng.range(0, 40));
    end
  endfunction

  // Counts of the caching hosts, for the required checks
  function void record_cache_counts();
    int forced;
    int crossing;
    int while_reading;
    forced = 0;
    crossing = 0;
    while_reading = 0;
    for (int host = 0; host < num_hosts; host++) begin
      forced += caches[host].forced_wrbacks;
      crossing += caches[host].crossing_wrbacks;
      while_reading += caches[host].snoops_while_reading;
    end
    model.count["forced write-backs"] = forced;
    notes.push_back($sformatf("forced WrBacks %0d, BIInvs crossing a WrBack %0d, BIInvs while a read of the line was outstanding %0d",
                              forced, crossing, while_reading));
  endfunction
endclass
