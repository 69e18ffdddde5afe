// Top-level random test of QoS minimums

class slv_tb_qos_min_tests extends slv_tb_qos_tests;

  function new(virtual slv_tb_ctrl_if vif, int num_hosts, int num_mports, int block_shift);
    super.new(vif, num_hosts, num_mports, block_shift);
  endfunction

  localparam int ROLE_IDLE = 0;
  localparam int ROLE_LIGHT = 1;
  localparam int ROLE_FLOOD = 2;

  // Minimums as the registers hold them
  int held_entries[MAX_HOSTS];
  int held_slots[MAX_HOSTS];
  int entries_limit;
  int slots_limit;

  int weights[MAX_HOSTS];
  int roles[MAX_HOSTS];

  // Answer times, checked as requests finish and while they wait
  int total_entries;
  int horizon;
  bit watching = 1'b0;
  int answers_late;
  int guarded_late;
  int worst_answer[MAX_HOSTS];
  int worst_guarded[MAX_HOSTS];
  int setting_worst[MAX_HOSTS];
  longint setting_sum[MAX_HOSTS];
  int setting_count[MAX_HOSTS];
  int setting_reads[MAX_HOSTS];
  int setting_guarded_worst[MAX_HOSTS];
  longint flagged[MAX_HOSTS][int];
  bit late_reported[MAX_HOSTS];
  bit guarded_reported[MAX_HOSTS];

  // Light hosts that stay below both of their minimums, from the cycle their requests drop to
  // the limit they keep
  bit guarded[MAX_HOSTS];
  longint guard_from[MAX_HOSTS];
  int guard_bound[MAX_HOSTS];

  task run_test(string name);
    case (name)
      "qos_min_random": test_qos_min_random();
      default: super.run_test(name);
    endcase
  endtask

  function string role_name(int role);
    case (role)
      ROLE_IDLE: return "idle";
      ROLE_LIGHT: return "light";
      default: return "flooding";
    endcase
  endfunction

  function int sum_of(int values[MAX_HOSTS]);
    int total;
    total = 0;
    for (int host = 0; host < num_hosts; host++) total += values[host];
    return total;
  endfunction

  // Split a total over the holders at random cut points
  function void split_total(int total, int holders[$], ref int values[MAX_HOSTS]);
    int cuts[$];
    int previous;
    for (int host = 0; host < MAX_HOSTS; host++) values[host] = 0;
    if (holders.size() == 0) return;
    for (int index = 0; index < holders.size() - 1; index++) cuts.push_back(int'(rng.range(0, total)));
    cuts.sort();
    cuts.push_back(total);
    previous = 0;
    foreach (holders[index]) begin
      values[holders[index]] = cuts[index] - previous;
      previous = cuts[index];
    end
  endfunction

  // Sum of one field, often exactly at its limit, sometimes below, past it only when asked
  function int draw_total(int limit, bit over);
    int roll;
    if (over) return limit + 1;
    roll = int'(rng.below(100));
    if (roll < 50) return limit;
    if (roll < 75) return int'(rng.range(limit / 2, limit - 1));
    return int'(rng.range(0, limit / 2));
  endfunction

  // Minimums of every host, with one bare host that keeps neither minimum
  function void draw_minimums(bit over, output int bare, ref int entries[MAX_HOSTS],
                              ref int slots[MAX_HOSTS]);
    int entry_holders[$];
    int slot_holders[$];
    int over_kind;
    bare = -1;
    if (over || rng.percent(85)) bare = int'(rng.below(num_hosts));
    for (int host = 0; host < num_hosts; host++) begin
      if (host == bare) continue;
      if (rng.percent(65)) entry_holders.push_back(host);
      if (rng.percent(65)) slot_holders.push_back(host);
    end
    for (int host = 0; host < num_hosts && entry_holders.size() == 0; host++)
      if (host != bare) entry_holders.push_back(host);
    for (int host = 0; host < num_hosts && slot_holders.size() == 0; host++)
      if (host != bare) slot_holders.push_back(host);
    over_kind = over ? int'(rng.range(1, 3)) : 0;
    split_total(draw_total(entries_limit, over_kind[0]), entry_holders, entries);
    split_total(draw_total(slots_limit, over_kind[1]), slot_holders, slots);
  endfunction

  // One QOS_MIN write, refused when it takes either sum past its limit
  task write_minimum(input int host, input int entries, input int slots);
    int others_entries;
    int others_slots;
    bit [1:0] over;
    bit [31:0] word;
    others_entries = sum_of(held_entries) - held_entries[host];
    others_slots = sum_of(held_slots) - held_slots[host];
    over = {others_slots + slots > slots_limit, others_entries + entries > entries_limit};
    if (verbose || over != 2'b00)
      $display("cycle %0d: QOS_MIN of host %0d to %0d entries and %0d slots, sums would be %0d and %0d, %0s",
               cycle, host, entries, slots, others_entries + entries, others_slots + slots,
               (over != 2'b00) ? "expect refusal" : "expect acceptance");
    min_write(host, entries, slots, over != 2'b00, over, held_entries, held_slots);
    model.bump((over != 2'b00) ? "refused minimum writes checked" : "minimum writes checked");

    // Follow the register, so that a wrong acceptance is reported once and later sums stay true
    reg_read(REG_QOS_BASE + APB_ADDR_W'(host) * QOS_HOST_STRIDE + QOS_MIN, word);
    held_entries[host] = int'(word[7:0]);
    held_slots[host] = int'(word[15:8]);
  endtask

  function void shuffle_hosts(ref int order[$]);
    for (int index = order.size() - 1; index > 0; index--) begin
      int other;
      int kept;
      other = int'(rng.below(index + 1));
      kept = order[index];
      order[index] = order[other];
      order[other] = kept;
    end
  endfunction

  // Lower every minimum that drops before raising any, so that no step passes a limit
  task apply_minimums(input int entries[MAX_HOSTS], input int slots[MAX_HOSTS]);
    int order[$];
    for (int host = 0; host < num_hosts; host++) order.push_back(host);
    shuffle_hosts(order);
    foreach (order[index]) begin
      int host;
      int lower_entries;
      int lower_slots;
      host = order[index];
      lower_entries = (entries[host] < held_entries[host]) ? entries[host] : held_entries[host];
      lower_slots = (slots[host] < held_slots[host]) ? slots[host] : held_slots[host];
      if (lower_entries != held_entries[host] || lower_slots != held_slots[host])
        write_minimum(host, lower_entries, lower_slots);
    end
    shuffle_hosts(order);
    foreach (order[index]) begin
      int host;
      host = order[index];
      if (entries[host] == held_entries[host] && slots[host] == held_slots[host]) continue;

      // Raise both fields in one write, or one field at a time
      case (rng.below(3))
        0: write_minimum(host, entries[host], slots[host]);
        1: begin
          write_minimum(host, entries[host], held_slots[host]);
          write_minimum(host, held_entries[host], slots[host]);
        end
        default: begin
          write_minimum(host, held_entries[host], slots[host]);
          write_minimum(host, entries[host], held_slots[host]);
        end
      endcase
    end
  endtask

  // Raise one host so that one sum, or both, ends past its limit. Only +min_over writes one
  // past it, because a register block that also took that sum would leave the pools open to
  // the starvation that the limit prevents.
  task probe_limit(input bit over);
    int host;
    int kind;
    int excess;
    int entries;
    int slots;
    host = int'(rng.below(num_hosts));
    kind = int'(rng.range(1, 3));
    excess = over ? 1 : int'(rng.range(2, 4));
    entries = held_entries[host];
    slots = held_slots[host];
    if (kind[0]) entries += entries_limit + excess - sum_of(held_entries);
    if (kind[1]) slots += slots_limit + excess - sum_of(held_slots);
    if (entries < held_entries[host]) entries = held_entries[host];
    if (slots < held_slots[host]) slots = held_slots[host];
    write_minimum(host, entries, slots);
  endtask

  function int floor_of(int host);
    return (held_entries[host] < held_slots[host]) ? held_entries[host] : held_slots[host];
  endfunction

  // Roles of one setting, with at least one flooding host and traffic from the bare host
  function void draw_roles(int bare);
    bit flooding;
    flooding = 1'b0;
    for (int host = 0; host < num_hosts; host++) begin
      int roll;
      roll = int'(rng.below(100));
      roles[host] = (roll < 15) ? ROLE_IDLE : (roll < 60) ? ROLE_LIGHT : ROLE_FLOOD;
      if (host == bare && roles[host] == ROLE_IDLE) roles[host] = rng.percent(50) ? ROLE_LIGHT : ROLE_FLOOD;
      if (roles[host] == ROLE_FLOOD) flooding = 1'b1;
    end
    if (!flooding) begin
      int host;
      host = int'(rng.below(num_hosts));
      if (num_hosts > 1 && host == bare) host = (host + 1) % num_hosts;
      roles[host] = ROLE_FLOOD;
    end

    // Keep one light host below its minimums where the minimums allow it
    begin
      int candidates[$];
      bit found;
      found = 1'b0;
      for (int host = 0; host < num_hosts; host++) begin
        if (floor_of(host) < 2) continue;
        if (roles[host] == ROLE_LIGHT) found = 1'b1;
        else candidates.push_back(host);
      end
      if (!found && candidates.size() > 0) begin
        int chosen;
        chosen = candidates[rng.below(candidates.size())];
        if (roles[chosen] == ROLE_FLOOD) begin
          flooding = 1'b0;
          for (int host = 0; host < num_hosts; host++)
            if (host != chosen && roles[host] == ROLE_FLOOD) flooding = 1'b1;
          for (int host = 0; host < num_hosts && !flooding; host++) begin
            if (host == chosen) continue;
            roles[host] = ROLE_FLOOD;
            flooding = 1'b1;
          end
        end
        roles[chosen] = ROLE_LIGHT;
      end
    end

    for (int host = 0; host < num_hosts; host++) begin
      gens[host].limit = -1;
      case (roles[host])
        ROLE_IDLE: host_ctl[host].gen = null;
        ROLE_LIGHT: begin
          int floor;
          floor = floor_of(host);
          host_ctl[host].gen = gens[host];
          host_ctl[host].issue_percent = int'(rng.range(5, 40));
          if (floor >= 2) begin
            host_ctl[host].max_outstanding = int'(rng.range(1, (floor > 4) ? 3 : floor - 1));
            guard(host);
          end else begin
            host_ctl[host].max_outstanding = int'(rng.range(1, 4));
          end
        end
        default: begin
          host_ctl[host].gen = gens[host];
          host_ctl[host].max_outstanding = NUM_TAGS;
          host_ctl[host].issue_percent = 100;
        end
      endcase
    end
  endfunction

  // Bound of a request of a host that holds fewer entries and slots than its minimums. Such a
  // host is eligible whenever it has a request waiting, so each of its grants waits at most for
  // the credit of every other host (two weights) and one round-robin turn of each, one grant a
  // cycle. A request waits for at most the host's other requests of the pipeline before it.
  // After the grant it needs the 14-cycle idle added latency and the memory latency, may wait
  // on one memory port's data bus behind every tracker entry (two beats each), and at its port
  // behind the host's other responses (two beats each). Both waits are doubled for the random
  // ready of the models, and one withholding of link credits by the host model is added. The
  // host keeps one request fewer than its smaller minimum, because the grant stage counts the
  // frees of the last cycles late.
  function void guard(int host);
    int others;
    int limit;
    others = 0;
    for (int other = 0; other < num_hosts; other++)
      if (other != host) others += 2 * ((weights[other] == 0) ? 1 : weights[other]) + 1;
    limit = host_ctl[host].max_outstanding;
    guarded[host] = 1'b1;
    guard_from[host] = -1;
    guard_bound[host] = limit * others + 14 + mem_ctl.latency + 2 * (2 * total_entries)
                        + 2 * (2 * limit) + host_ctl[host].withhold_max;
  endfunction

  function void end_guards();
    for (int host = 0; host < num_hosts; host++) guarded[host] = 1'b0;
  endfunction

  function bit guarded_txn(int host, slv_model_txn txn);
    return guarded[host] && guard_from[host] >= 0 && txn.issue_cycle >= guard_from[host];
  endfunction

  function void note_answer(int host, slv_model_txn txn, longint waited);
    model.bump("answer times checked");
    if (waited > worst_answer[host]) worst_answer[host] = int'(waited);
    if (waited > setting_worst[host]) setting_worst[host] = int'(waited);
    setting_sum[host] += waited;
    setting_count[host]++;
    if (!txn.rwd) setting_reads[host]++;
  endfunction

  function void report_late(int host, slv_model_txn txn, string how);
    answers_late++;
    if (late_reported[host]) return;
    late_reported[host] = 1'b1;
    model.error($sformatf("%0s, transferred at cycle %0d, %0s, past the watchdog horizon of %0d cycles (host %0d: %0s, minimum %0d entries and %0d slots)",
                          txn.describe(), txn.issue_cycle, how, horizon, host,
                          role_name(roles[host]), held_entries[host], held_slots[host]));
  endfunction

  function void report_guarded_late(int host, slv_model_txn txn, string how);
    guarded_late++;
    if (guarded_reported[host]) return;
    guarded_reported[host] = 1'b1;
    model.error($sformatf("%0s, transferred at cycle %0d, %0s, bound %0d cycles for a host below its minimums (host %0d: at most %0d requests, minimum %0d entries and %0d slots)",
                          txn.describe(), txn.issue_cycle, how, guard_bound[host], host,
                          host_ctl[host].max_outstanding, held_entries[host], held_slots[host]));
  endfunction

  function void scan_answers();
    for (int host = 0; host < num_hosts; host++) begin
      while (host_ctl[host].finished.size() > 0) begin
        slv_model_txn txn;
        longint waited;
        txn = host_ctl[host].finished.pop_front();
        if (!txn.done) continue;
        waited = txn.resp_cycle - txn.issue_cycle;
        note_answer(host, txn, waited);
        if (guarded_txn(host, txn)) begin
          model.bump("guarded answer times checked");
          if (waited > worst_guarded[host]) worst_guarded[host] = int'(waited);
          if (waited > setting_guarded_worst[host]) setting_guarded_worst[host] = int'(waited);
          if (waited > guard_bound[host] && !flagged[host].exists(int'(txn.tag)))
            report_guarded_late(host, txn, $sformatf("answered %0d cycles later", waited));
        end
        if (waited > horizon && !flagged[host].exists(int'(txn.tag)))
          report_late(host, txn, $sformatf("answered %0d cycles later", waited));
        flagged[host].delete(int'(txn.tag));
      end
      if (guarded[host] && guard_from[host] < 0
          && host_ctl[host].outstanding.size() <= host_ctl[host].max_outstanding)
        guard_from[host] = cycle;
      foreach (host_ctl[host].outstanding[tag]) begin
        slv_model_txn txn;
        txn = host_ctl[host].outstanding[tag];
        if (flagged[host].exists(tag)) continue;
        if (guarded_txn(host, txn) && cycle - txn.issue_cycle > guard_bound[host]) begin
          flagged[host][tag] = txn.issue_cycle;
          report_guarded_late(host, txn, $sformatf("still unanswered after %0d cycles",
                                                   cycle - txn.issue_cycle));
        end else if (cycle - txn.issue_cycle > horizon) begin
          flagged[host][tag] = txn.issue_cycle;
          report_late(host, txn, $sformatf("still unanswered after %0d cycles", cycle - txn.issue_cycle));
        end
      end
    end
  endfunction

  task start_watch();
    for (int host = 0; host < num_hosts; host++) begin
      host_ctl[host].finished.delete();
      host_ctl[host].keep_finished = 1'b1;
      worst_answer[host] = 0;
      worst_guarded[host] = 0;
      late_reported[host] = 1'b0;
      guarded_reported[host] = 1'b0;
      guarded[host] = 1'b0;
    end
    answers_late = 0;
    guarded_late = 0;
    watching = 1'b1;
    fork
      while (watching) begin
        repeat (64) @(negedge vif.clk);
        scan_answers();
      end
    join_none
  endtask

  function void clear_setting_figures();
    for (int host = 0; host < num_hosts; host++) begin
      setting_worst[host] = 0;
      setting_sum[host] = 0;
      setting_count[host] = 0;
      setting_reads[host] = 0;
      setting_guarded_worst[host] = 0;
    end
  endfunction

  function void report_setting(string what);
    for (int host = 0; host < num_hosts; host++)
      $display("%0s, host %0d (%0s%0s, weight %0d, minimum %0d entries and %0d slots): %0d answers (%0d reads), %0.1f cycles on average, at most %0d%0s",
               what, host, role_name(roles[host]),
               (roles[host] == ROLE_LIGHT) ? $sformatf(" with %0d requests", host_ctl[host].max_outstanding) : "",
               weights[host], held_entries[host], held_slots[host], setting_count[host],
               setting_reads[host],
               (setting_count[host] > 0) ? real'(setting_sum[host]) / real'(setting_count[host]) : 0.0,
               setting_worst[host],
               guarded[host] ? $sformatf("; at most %0d below its minimums, bound %0d",
                                         setting_guarded_worst[host], guard_bound[host]) : "");
  endfunction

  // Random minimums, written in an accepted order and changed under traffic, beside hosts that
  // flood, hosts that send little and hosts that stay idle
  task test_qos_min_random();
    bit over;
    int value;
    int settings;
    longint span;
    bit [31:0] word;
    int entries[MAX_HOSTS];
    int slots[MAX_HOSTS];
    int bare;
    int longest;
    required = '{"read data checked", "write completions checked", "refusals checked",
                 "load classes checked", "minimum writes checked", "refused minimum writes checked",
                 "answer times checked"};
    over = $value$plusargs("min_over=%d", value) && value != 0;

    // With +min_over the refused writes can leave no host with both minimums
    if (!over) required.push_back("guarded answer times checked");
    settings = 4;
    if ($value$plusargs("settings=%d", value)) settings = value;
    span = 6000;
    if ($value$plusargs("span=%d", value)) span = value;
    min_transactions = (num_hosts >= 8) ? 2000 : 400;

    // Limits of the Register reference, and the tracker entries for the answer bound
    wait_init();
    reg_read(REG_PARAM_POOLS, word);
    total_entries = int'(word[15:0]);
    entries_limit = min_entries_limit();
    slots_limit = min_slots_limit();

    // A host at or without its minimum may wait while others use the pool. With the minimums
    // at their limit it shares one entry of each pipeline with every such host, and each
    // opening can take a whole memory round trip, so the documents give no shorter bound than
    // that it is not shut out. Every request is held to the watchdog's horizon, also while its
    // host makes progress with others.
    horizon = watchdog_cycles;
    $display("minimum sums allowed: %0d entries and %0d slots per pipeline; every request answered within %0d cycles%0s",
             entries_limit, slots_limit, horizon, over ? "; minimums drawn one past the limit" : "");

    setup_private(1, 1'b1, WAYS_1, 0, 1'b1, 256);
    set_load_thresholds(16, 64, 160);

    // Memory latency drawn after the sanitizes of the setup
    if (!$test$plusargs("latency=")) mem_ctl.latency = int'(rng.range(80, 250));
    $display("memory latency %0d cycles", mem_ctl.latency);
    for (int host = 0; host < num_hosts; host++) begin
      held_entries[host] = 0;
      held_slots[host] = 0;
      weights[host] = int'(rng.range(0, 4));
      set_qos(host, weights[host], 0, 16, 0, 0);
      gens[host].read_percent = int'(rng.range(40, 80));
      gens[host].decode_per_mille = int'(rng.range(20, 80));
      gens[host].access_per_mille = 10;
      gens[host].bad_opcode_per_mille = 5;
      host_ctl[host].ready_percent = int'(rng.range(60, 100));
      host_ctl[host].gen = null;
      $display("host %0d: weight %0d, read share %0d%%, ready %0d%%", host, weights[host],
               gens[host].read_percent, host_ctl[host].ready_percent);
    end
    start_watch();

    for (int index = 0; index < settings; index++) begin
      end_guards();
      draw_minimums(over, bare, entries, slots);
      $display("cycle %0d: setting %0d draws minimums summing to %0d entries and %0d slots, bare host %0d%0s",
               cycle, index, sum_of(entries), sum_of(slots), bare,
               (index > 0) ? ", written under traffic" : "");
      apply_minimums(entries, slots);
      probe_limit(over);
      $display("cycle %0d: minimums hold %0d entries and %0d slots", cycle, sum_of(held_entries),
               sum_of(held_slots));
      for (int host = 0; host < num_hosts; host++)
        if (verbose) $display("  host %0d: %0d entries, %0d slots", host, held_entries[host], held_slots[host]);
      draw_roles(bare);
      clear_setting_figures();
      repeat (span) @(posedge vif.clk);
      scan_answers();
      report_setting($sformatf("setting %0d", index));
    end

    // Drain with the last minimums in place
    end_guards();
    for (int host = 0; host < num_hosts; host++) begin
      host_ctl[host].gen = gens[host];
      gens[host].limit = gens[host].reads_issued + gens[host].writes_issued;
    end
    clear_setting_figures();
    wait_idle(100_000);
    watching = 1'b0;
    scan_answers();
    report_setting("drain");
    longest = 0;
    for (int host = 0; host < num_hosts; host++) begin
      host_ctl[host].keep_finished = 1'b0;
      if (worst_answer[host] > longest) longest = worst_answer[host];
      $display("host %0d: longest answer %0d cycles, %0d while below its minimums", host,
               worst_answer[host], worst_guarded[host]);
    end
    notes.push_back($sformatf("longest answer %0d cycles against the horizon of %0d, %0d late",
                              longest, horizon, answers_late));
    notes.push_back($sformatf("%0d answers of hosts below their minimums, %0d late",
                              model.counted("guarded answer times checked"), guarded_late));
    if (answers_late > 0)
      model.error($sformatf("%0d requests answered later than %0d cycles or not at all", answers_late,
                            horizon));
    if (guarded_late > 0)
      model.error($sformatf("%0d requests of hosts below their minimums answered past their bound",
                            guarded_late));
    check_logs();
  endtask

endclass
