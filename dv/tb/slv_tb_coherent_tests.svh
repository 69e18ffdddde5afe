// Top-level tests of shared-coherent blocks

class slv_tb_coherent_tests extends slv_tb_coherent_env;

  function new(virtual slv_tb_ctrl_if vif, int num_hosts, int num_mports, int block_shift);
    super.new(vif, num_hosts, num_mports, block_shift);
  endfunction

  task run_test(string name);
    case (name)
      "coherent_random": test_coherent_random();
      "coherent_owner_sharers": test_coherent_owner_sharers();
      "coherent_cross_wrback": test_coherent_cross_wrback();
      "coherent_illegal_wrback": test_coherent_illegal_wrback();
      "coherent_wrnc_refused": test_coherent_wrnc_refused();
      "coherent_bisnp_order": test_coherent_bisnp_order();
      default: super.run_test(name);
    endcase
  endtask

  // Several hosts on a few hot lines, mixed with private traffic
  task test_coherent_random();
    int per_host;
    int value;
    longint offsets[$];
    int indexes[$];
    required = '{"coherent fills checked", "coherent RdNC data checked", "BISNP checked",
                 "back-invalidates answered", "write-backs accepted", "stores", "forced write-backs",
                 "read data checked", "write completions checked", "lines read back"};
    per_host = (num_hosts >= 8) ? 300 : 800;
    if ($value$plusargs("requests=%d", value)) per_host = value;
    min_transactions = num_hosts * per_host;
    setup_coherent(2, 8'((1 << num_hosts) - 1), 1'b1);
    shake_hosts();

    // Four hot lines in both pipelines, two of them at the same offset of both blocks, and a
    // dozen cooler ones
    for (int index = 0; index < 4; index++) begin
      indexes.push_back(index / 2);
      offsets.push_back(longint'(index % 2));
    end
    for (int index = 0; index < 12; index++) begin
      indexes.push_back(int'(rng.below(2)));
      offsets.push_back(longint'(rng.range(4, (1 << lines_shift) - 1)));
    end
    for (int host = 0; host < num_hosts; host++) begin
      foreach (offsets[i]) begin
        caches[host].lines.push_back(shared_line(host, indexes[i], offsets[i]));
        if (i < 4) caches[host].lines.push_back(shared_line(host, indexes[i], offsets[i]));
      end
      caches[host].private_percent = 30;
      caches[host].max_reads = int'(rng.range(2, 12));
    end
    run_coherent(per_host, per_host / 2, 4_000_000);
    $display("cycle %0d: random traffic done, reading every line back", cycle);
    foreach (offsets[i]) read_current(int'(rng.below(num_hosts)), indexes[i], offsets[i]);
    wait_quiet(20_000, "read-back");
    record_cache_counts();
    check_logs();
  endtask

  // RdNC, RdS and RdE against an owner and against sharers, and against the requester itself
  task test_coherent_owner_sharers();
    slv_model_txn txn;
    int owner;
    int reader;
    int sharer;
    int prior[MAX_HOSTS];
    longint offset;
    required = '{"coherent fills checked", "coherent RdNC data checked", "BISNP checked",
                 "back-invalidates answered", "forced write-backs", "directed checks"};
    min_transactions = 30;
    setup_coherent(1, 8'((1 << num_hosts) - 1), 1'b0);
    owner = 0;
    reader = 1;
    sharer = other_host(owner, reader);
    offset = 32;
    for (int opcode = REQ_RDNC; opcode <= REQ_RDE; opcode++) begin
      string name;
      name = (opcode == REQ_RDNC) ? "RdNC" : (opcode == REQ_RDS) ? "RdS" : "RdE";

      // Against a modified owner: the owner alone is back-invalidated and writes back
      own_modified(owner, 0, offset);
      for (int host = 0; host < num_hosts; host++) prior[host] = snoops_at(host, 0, offset);
      take(reader, 0, offset, opcode, txn);
      expect_data(txn, cached_data(owner, 0, offset), {name, " against a modified owner"});
      wait_quiet(5_000, name);
      model.bump("directed checks");
      if (snoops_at(owner, 0, offset) != prior[owner] + 1)
        model.error($sformatf("%0s against an owner: the owner received %0d BIInvs, expected 1", name,
                              snoops_at(owner, 0, offset) - prior[owner]));
      if (snoops_at(reader, 0, offset) != prior[reader])
        model.error($sformatf("%0s: the requester was back-invalidated", name));
      $display("cycle %0d: %0s against an owner done", cycle, name);

      // The filter may still name the invalidated owner after an RdNC, which it answers from INVALID
      if (opcode == REQ_RDNC) take(sharer, 0, offset, REQ_RDE, txn);
      offset++;

      // Against sharers: nobody is back-invalidated, except every sharer by an RdE
      take(owner, 0, offset, REQ_RDS, txn);
      if (sharer != reader) take(sharer, 0, offset, REQ_RDS, txn);
      for (int host = 0; host < num_hosts; host++) prior[host] = snoops_at(host, 0, offset);
      take(reader, 0, offset, opcode, txn);
      repeat (300) @(posedge vif.clk);
      wait_quiet(5_000, name);
      model.bump("directed checks");
      for (int host = 0; host < num_hosts; host++) begin
        int expected;
        if (host == reader || (host != owner && (host != sharer || sharer == reader))) continue;
        expected = (opcode == REQ_RDE) ? 1 : 0;
        if (snoops_at(host, 0, offset) - prior[host] != expected)
          model.error($sformatf("%0s against sharers: sharer %0d received %0d BIInvs, expected %0d", name,
                                host, snoops_at(host, 0, offset) - prior[host], expected));
        if (opcode != REQ_RDE && caches[host].state_of(shared_line(host, 0, offset)) != COPY_SHARED)
          model.error($sformatf("%0s against sharers: sharer %0d lost its copy", name, host));
      end
      if (snoops_at(reader, 0, offset) != prior[reader])
        model.error($sformatf("%0s: the requester was back-invalidated", name));
      $display("cycle %0d: %0s against sharers done", cycle, name);
      offset++;
    end

    // The requester's own record: a shared copy upgraded, a dropped clean copy read again
    take(owner, 0, offset, REQ_RDS, txn);
    prior[owner] = snoops_at(owner, 0, offset);
    take(owner, 0, offset, REQ_RDE, txn);
    model.bump("directed checks");
    if (snoops_at(owner, 0, offset) != prior[owner]) model.error("RdE by a sharer back-invalidated itself");
    caches[owner].drop(shared_line(owner, 0, offset));
    take(owner, 0, offset, REQ_RDS, txn);
    caches[owner].drop(shared_line(owner, 0, offset));
    take(owner, 0, offset, REQ_RDE, txn);
    model.bump("directed checks");
    if (snoops_at(owner, 0, offset) != prior[owner])
      model.error("a host was back-invalidated for its own dropped clean copy");

    // An RdS by the recorded owner of a dropped line clears the owned flag, so an RdS leaves it alone
    caches[owner].drop(shared_line(owner, 0, offset));
    take(owner, 0, offset, REQ_RDS, txn);
    prior[owner] = snoops_at(owner, 0, offset);
    take(reader, 0, offset, REQ_RDS, txn);
    wait_quiet(5_000, "owned flag");
    model.bump("directed checks");
    if (snoops_at(owner, 0, offset) != prior[owner])
      model.error("RdS back-invalidated a host whose own RdS should have cleared its owned flag");
    if (caches[owner].state_of(shared_line(owner, 0, offset)) != COPY_SHARED)
      model.error("the earlier owner lost its shared copy to an RdS");
    for (int index = 0; index < 3 * 2 + 1; index++) read_current(sharer, 0, 32 + index);
    wait_quiet(10_000, "read-back");
    record_cache_counts();
    check_logs();
  endtask

  // A write-back that crosses the BIInv of its own line (R6)
  task test_coherent_cross_wrback();
    slv_model_txn txn;
    slv_model_txn wrback;
    slv_model_txn read;
    slv_line_t value;
    longint started;
    int owner;
    int taker;
    required = '{"coherent fills checked", "BISNP checked", "back-invalidates answered",
                 "write-backs accepted", "directed checks"};
    min_transactions = 20;
    setup_coherent(1, 8'((1 << num_hosts) - 1), 1'b0);
    owner = 0;
    taker = 1;
    for (int round = 0; round < 4; round++) begin
      longint offset;
      int crossing_prior;
      offset = longint'(16 + 3 * round);
      own_modified(owner, 0, offset);
      value = cached_data(owner, 0, offset);

      // Keep the BIInv at the owner's port while its WrBack goes out
      host_ctl[owner].bisnp_ready_percent = 0;
      read = caches[taker].request(shared_line(taker, 0, offset), REQ_RDE);
      started = cycle;
      while (!host_ctl[owner].bisnp_offered) begin
        @(posedge vif.clk);
        if (cycle - started > 5_000) fail_now("RdE of an owned line offered the owner no BIInv");
      end
      crossing_prior = caches[owner].crossing_wrbacks;
      if (round[0]) host_ctl[owner].ndr_ready_percent = 0;
      wrback = caches[owner].write_back(shared_line(owner, 0, offset));
      started = cycle;
      while (!wrback.issued) begin
        @(posedge vif.clk);
        if (cycle - started > 5_000) fail_now("the owner's WrBack was never sent");
      end
      repeat (20) @(posedge vif.clk);
      host_ctl[owner].bisnp_ready_percent = -1;
      if (round[0]) begin
        repeat (200) @(posedge vif.clk);
        host_ctl[owner].ndr_ready_percent = -1;
      end
      wait_txn(wrback, 20_000);
      wait_txn(read, 20_000);
      expect_status(wrback, STATUS_OK, "WrBack crossing the BIInv of its line");
      expect_data(read, value, "RdE after a crossing WrBack");
      model.bump("directed checks");
      if (caches[owner].crossing_wrbacks != crossing_prior + 1)
        model.error($sformatf("round %0d: the BIInv did not reach the owner while its WrBack was outstanding",
                              round));

      // The filter still names the new owner, so a read back-invalidates it
      caches[taker].store(shared_line(taker, 0, offset));
      value = cached_data(taker, 0, offset);
      take(owner, 0, offset, REQ_RDS, txn);
      expect_data(txn, value, "RdS of the line the crossing WrBack left");
      $display("cycle %0d: crossing round %0d done", cycle, round);
    end
    wait_quiet(10_000, "crossing");
    record_cache_counts();
    check_logs();
  endtask

  // A WrBack the filter does not allow is refused and writes nothing
  task test_coherent_illegal_wrback();
    slv_model_txn txn;
    slv_model_txn write;
    slv_model_txn read;
    int owner;
    int other;
    int writes_before;
    required = '{"refusals checked", "coherent fills checked", "directed checks"};
    min_transactions = 16;
    setup_coherent(1, 8'((1 << num_hosts) - 1), 1'b0);
    owner = 0;
    other = 1;
    for (int kind = 0; kind < 4; kind++) begin
      longint offset;
      string what;
      offset = longint'(48 + kind);
      case (kind)
        0: what = "WrBack of a line never requested";
        1: begin
          what = "WrBack from a sharer";
          take(owner, 0, offset, REQ_RDS, txn);
        end
        2: begin
          what = "second WrBack after the line was written back";
          own_modified(owner, 0, offset);
          txn = caches[owner].write_back(shared_line(owner, 0, offset));
          wait_txn(txn, 20_000);
        end
        default: begin
          what = "WrBack of a line another host owns";
          own_modified(other, 0, offset);
        end
      endcase
      writes_before = memory_writes();
      write = host_ctl[owner].send(1'b1, RWD_WRBACK, HPA_LINE_W'(shared_line(owner, 0, offset)),
                                   rng.line());
      wait_txn(write, 20_000);
      expect_status(write, STATUS_ACCESS_ERR, what);
      repeat (200) @(posedge vif.clk);
      model.bump("directed checks");
      if (memory_writes() != writes_before)
        model.error($sformatf("%0s: %0d memory writes after the refusal", what, memory_writes() - writes_before));

      // The line keeps its value for the next reader
      if (caches[owner].state_of(shared_line(owner, 0, offset)) == COPY_SHARED)
        caches[owner].drop(shared_line(owner, 0, offset));
      read_current(owner, 0, offset);
      $display("cycle %0d: %0s refused", cycle, what);
    end

    // The port does not check the host rule on a WrBack awaiting NDR
    read = host_ctl[other].send(1'b0, REQ_RDE, HPA_LINE_W'(shared_line(other, 0, 60)));
    wait_txn(read, 20_000);
    write = host_ctl[other].send(1'b1, RWD_WRBACK, HPA_LINE_W'(shared_line(other, 0, 60)), rng.line());
    read = host_ctl[other].send(1'b0, REQ_RDS, HPA_LINE_W'(shared_line(other, 0, 60)));
    wait_txn(write, 20_000);
    wait_txn(read, 20_000);
    model.bump("directed checks");
    if (!read.resp_drs) model.error("RdS sent while the host's WrBack awaited NDR was not answered with data");
    $display("cycle %0d: RdS behind an unanswered WrBack answered, WrBack NDR %0s", cycle,
             status_name(write.resp_status));
    wait_quiet(10_000, "illegal WrBack");
    check_logs();
  endtask

  // WrNC to a shared-coherent block is refused and leaves the line alone
  task test_coherent_wrnc_refused();
    slv_model_txn txn;
    slv_model_txn write;
    int owner;
    int other;
    int writes_before;
    required = '{"refusals checked", "coherent fills checked", "directed checks"};
    min_transactions = 8;
    setup_coherent(1, 8'((1 << num_hosts) - 1), 1'b0);
    owner = 0;
    other = 1;
    for (int kind = 0; kind < 3; kind++) begin
      longint offset;
      int writer;
      offset = longint'(8 + kind);
      writer = (kind == 1) ? owner : other;
      if (kind == 0) begin
        own_modified(owner, 0, offset);
        txn = caches[owner].write_back(shared_line(owner, 0, offset));
        wait_txn(txn, 20_000);
      end else if (kind == 1) begin
        own_modified(owner, 0, offset);
      end
      writes_before = memory_writes();
      write = host_ctl[writer].send(1'b1, RWD_WRNC, HPA_LINE_W'(shared_line(writer, 0, offset)),
                                    rng.line());
      wait_txn(write, 20_000);
      expect_status(write, STATUS_ACCESS_ERR, "WrNC to a shared-coherent block");
      repeat (200) @(posedge vif.clk);
      model.bump("directed checks");
      if (memory_writes() != writes_before) model.error("a refused WrNC wrote memory");
      read_current(other_host(writer), 0, offset);
    end
    wait_quiet(10_000, "WrNC");
    record_cache_counts();
    check_logs();
  endtask

  // A BISNP never overtakes an earlier response to the same host for the same line
  task test_coherent_bisnp_order();
    slv_model_txn first;
    slv_model_txn second;
    int holder;
    int taker;
    required = '{"coherent fills checked", "BISNP checked", "back-invalidates answered",
                 "directed checks"};
    min_transactions = 6;
    setup_coherent(1, 8'((1 << num_hosts) - 1), 1'b0);
    holder = 0;
    taker = 1;
    for (int round = 0; round < 3; round++) begin
      longint offset;
      int reads_before;
      int snoops_prior;
      longint started;
      int first_op;
      int second_op;
      offset = longint'(100 + round);
      first_op = (round == 0) ? REQ_RDS : REQ_RDE;
      second_op = (round == 0) ? REQ_RDE : (round == 1) ? REQ_RDS : REQ_RDNC;

      // The holder's data waits at its port after the memory read
      host_ctl[holder].drs_ready_percent = 0;
      reads_before = model.counted("memory reads matched");
      first = caches[holder].request(shared_line(holder, 0, offset), first_op);
      started = cycle;
      while (model.counted("memory reads matched") == reads_before) begin
        @(posedge vif.clk);
        if (cycle - started > 5_000) fail_now("the holder's read never reached memory");
      end
      repeat (300) @(posedge vif.clk);
      snoops_prior = snoops_at(holder, 0, offset);
      second = caches[taker].request(shared_line(taker, 0, offset), second_op);
      repeat (600) @(posedge vif.clk);
      model.bump("directed checks");
      if (snoops_at(holder, 0, offset) != snoops_prior)
        model.error($sformatf("round %0d: BIInv handed to host %0d before its earlier response for the line",
                              round, holder));
      if (first.done) model.error("the held DRS was delivered");
      host_ctl[holder].drs_ready_percent = -1;
      wait_txn(first, 20_000);
      wait_txn(second, 20_000);
      wait_quiet(5_000, "BISNP order");
      model.bump("directed checks");
      if (snoops_at(holder, 0, offset) != snoops_prior + 1)
        model.error($sformatf("round %0d: the holder received %0d BIInvs after its response, expected 1",
                              round, snoops_at(holder, 0, offset) - snoops_prior));
      else if (caches[holder].last_snoop_cycle[shared_line(holder, 0, offset)] < first.resp_cycle)
        model.error($sformatf("round %0d: BIInv at cycle %0d before the response at cycle %0d", round,
                              caches[holder].last_snoop_cycle[shared_line(holder, 0, offset)],
                              first.resp_cycle));
      $display("cycle %0d: order round %0d done", cycle, round);
    end
    record_cache_counts();
    check_logs();
  endtask
endclass
