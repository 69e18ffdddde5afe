// Transaction-level reference model

class slv_model;
  int num_hosts;
  int num_mports;
  int block_shift;
  slv_model_ranges ranges;
  slv_model_blocks blocks;
  slv_model_map map;
  slv_model_coherent coherent;
  slv_model_load load;
  slv_model_ras ras;

  slv_model_line lines[longint];
  slv_model_write pending_mem[longint][$];
  int reads_allowed[longint];
  int reads_seen[longint];
  bit read_error_lines[longint];
  bit write_error_lines[longint];
  dcm_cmd_t commands[$];
  cmd_result_e predicted[$];
  int unsigned serial;
  slv_model_txn inflight[int unsigned];
  longint sanitize_first[int];
  longint sanitize_last[int];
  int unsigned txn_serial;

  int errors;
  int max_errors;
  int count[string];

  function new(int num_hosts, int num_mports, int block_shift);
    this.num_hosts = num_hosts;
    this.num_mports = num_mports;
    this.block_shift = block_shift;
    ranges = new(num_hosts, block_shift);
    blocks = new(num_hosts, num_mports, block_shift);
    map = new(num_mports, block_shift, blocks);
    coherent = new(this, num_hosts, block_shift);
    load = new(map, blocks, num_hosts, block_shift);
    ras = new(this, block_shift);
    serial = 0;
    errors = 0;
    max_errors = 20;
  endfunction

  function void error(string text);
    errors++;
    $display("ERROR: %0s", text);
  endfunction

  function void bump(string name);
    if (count.exists(name)) count[name]++;
    else count[name] = 1;
  endfunction

  function int counted(string name);
    return count.exists(name) ? count[name] : 0;
  endfunction

  function slv_model_line line_of(longint dpa_line);
    if (!lines.exists(dpa_line)) lines[dpa_line] = new();
    return lines[dpa_line];
  endfunction

  // Injection sets shared with the memory models
  function void inject_read_error(int port, longint channel_addr);
    read_error_lines[channel_key(port, channel_addr >> LINE_SHIFT)] = 1'b1;
  endfunction

  function void inject_write_error(int port, longint channel_addr);
    write_error_lines[channel_key(port, channel_addr >> LINE_SHIFT)] = 1'b1;
  endfunction

  // Operation of a message as the specification names it
  function op_e op_of(slv_model_txn txn);
    if (txn.rwd) begin
      case (txn.opcode)
        3'd0: return OP_WRNC;
        3'd1: return OP_WRBACK;
        default: return OP_BAD;
      endcase
    end
    case (txn.opcode)
      3'd0: return OP_RDNC;
      3'd1: return OP_RDS;
      3'd2: return OP_RDE;
      default: return OP_BAD;
    endcase
  endfunction

  // Predict the outcome of a request at its transfer
  function void on_request(slv_model_txn txn, longint cycle);
    op_e op;
    int unsigned success;
    bit ok_now;
    bit ok_next;
    longint channel_addr;
    longint key;
    int block;
    txn.issue_cycle = cycle;
    txn.issued = 1'b1;
    txn.maybe_ok = 1'b0;
    txn.decoded = 1'b0;
    txn.epoch = -1;
    txn.alt_epoch = -1;
    bump("requests");
    load.on_request(cycle);

    op = op_of(txn);
    if (op == OP_BAD) begin
      txn.allowed = outcome_ndr(STATUS_OPCODE_ERR);
      return;
    end
    if (!ranges.translate(txn.host, txn.addr, txn.dpa_line, txn.block)) begin
      txn.allowed = outcome_ndr(STATUS_DECODE_ERR);
      return;
    end
    txn.decoded = 1'b1;
    txn.id = ++txn_serial;
    inflight[txn.id] = txn;
    block = txn.block;
    map.to_channel(txn.dpa_line, txn.port, channel_addr);
    txn.mem_line = channel_addr >> LINE_SHIFT;
    key = channel_key(txn.port, txn.mem_line);

    // Access check against the table and any command in progress
    success = 0;
    if (txn.rwd) begin
      success = write_error_lines.exists(key) ? outcome_ndr(STATUS_WRITE_ERR)
                                                : outcome_ndr(STATUS_OK);
    end else begin
      success = 1 << OUTCOME_DRS;
    end
    ok_now = blocks.access_ok(blocks.state[block], blocks.owners[block], blocks.coherent[block],
                              txn.host, op);
    txn.allowed = 0;
    if (ok_now) begin
      txn.allowed |= success;
      txn.epoch = blocks.epoch[block];
    end else begin
      txn.allowed |= outcome_ndr(STATUS_ACCESS_ERR);
    end

    // Every command revokes or has not yet assigned, so its window always allows a refusal
    if (blocks.busy[block]) begin
      txn.allowed |= outcome_ndr(STATUS_ACCESS_ERR);
      if (blocks.chained[block]
          && blocks.access_ok(blocks.mid_state[block], blocks.mid_owners[block],
                              blocks.mid_coherent[block], txn.host, op))
        add_epoch(txn, success, blocks.mid_epoch[block], ok_now, op, block);
      ok_next = blocks.access_ok(blocks.busy_state[block], blocks.busy_owners[block],
                                 blocks.busy_coherent[block], txn.host, op);
      if (ok_next) add_epoch(txn, success, blocks.busy_epoch[block], ok_now, op, block);
    end

    // The filter decides a WrBack to a shared-coherent block, so a refusal is legal here
    txn.coherent_block = blocks.coherent[block] || (blocks.busy[block] && blocks.busy_coherent[block]);
    if (txn.coherent_block && op == OP_WRBACK) txn.allowed |= outcome_ndr(STATUS_ACCESS_ERR);
    if (txn.coherent_block) coherent.note_request(txn.host, txn.dpa_line, op, txn.epoch);
    if ((txn.allowed & success) == 0) return;
    record_access(txn, success, cycle);
  endfunction

  // Allow success in a later epoch of the block. A host in both owner sets may land in either.
  // A WrBack of a shared-coherent block returns a copy of the old epoch, which the flush writes
  // before the sanitize, so it keeps the old epoch.
  function void add_epoch(slv_model_txn txn, int unsigned success, int epoch, bit ok_now, op_e op,
                          int block);
    int low;
    txn.allowed |= success;
    if (ok_now && op == OP_WRBACK && blocks.coherent[block]) return;
    if (txn.epoch < 0 || txn.epoch == epoch) begin
      txn.epoch = epoch;
      return;
    end
    low = (txn.alt_epoch >= 0) ? txn.alt_epoch : txn.epoch;
    if (epoch < low) low = epoch;
    if (epoch > txn.epoch) txn.epoch = epoch;
    txn.alt_epoch = low;
    if (txn.record != null) begin
      txn.record.epoch = txn.epoch;
      txn.record.alt_epoch = low;
      txn.record.certain = 1'b0;
    end
  endfunction

  function int unsigned success_of(slv_model_txn txn);
    if (!txn.rwd) return 1 << OUTCOME_DRS;
    return write_error_lines.exists(channel_key(txn.port, txn.mem_line))
           ? outcome_ndr(STATUS_WRITE_ERR) : outcome_ndr(STATUS_OK);
  endfunction

  // Record an access that may succeed on its line
  function void record_access(slv_model_txn txn, int unsigned success, longint cycle);
    longint key;
    key = channel_key(txn.port, txn.mem_line);
    txn.maybe_ok = 1'b1;
    if (txn.rwd) begin
      slv_model_write record;
      record = new(++serial, txn.host, txn.epoch, txn.data, txn.poison_beats != 2'b00, cycle);
      record.port = txn.port;
      record.mem_line = txn.mem_line;
      if (txn.alt_epoch >= 0) record.alt_epoch = txn.alt_epoch;
      record.certain = (txn.allowed == success) && (success == outcome_ndr(STATUS_OK))
                       && record.alt_epoch == record.epoch;
      txn.record = record;
      line_of(txn.dpa_line).add_write(record);
      pending_mem[key].push_back(record);
    end else begin
      txn.read_error = read_error_lines.exists(key);
      line_of(txn.dpa_line).add_read(txn);
      if (reads_allowed.exists(key)) reads_allowed[key]++;
      else reads_allowed[key] = 1;
    end
  endfunction

  // A request in flight when a command on its block starts may meet either state
  function void widen_inflight(int block);
    foreach (inflight[id]) begin
      slv_model_txn txn;
      op_e op;
      int unsigned success;
      bit ok_next;
      txn = inflight[id];
      if (txn.block != block || txn.done || txn.abandoned) continue;
      op = op_of(txn);
      success = success_of(txn);
      txn.allowed |= outcome_ndr(STATUS_ACCESS_ERR);
      if (txn.maybe_ok && txn.rwd && !txn.record.mem_written) txn.record.certain = 1'b0;
      ok_next = blocks.access_ok(blocks.busy_state[block], blocks.busy_owners[block],
                                 blocks.busy_coherent[block], txn.host, op);
      if (!ok_next) continue;
      if (txn.maybe_ok) begin
        add_epoch(txn, success, blocks.busy_epoch[block], 1'b1, op, block);
      end else begin
        if (blocks.busy_coherent[block]) txn.coherent_block = 1'b1;
        txn.allowed |= success;
        txn.epoch = blocks.busy_epoch[block];
        record_access(txn, success, txn.issue_cycle);
        bump("requests in flight at a command");
      end
      if (txn.coherent_block) coherent.note_request(txn.host, txn.dpa_line, op, txn.epoch);
    end
  endfunction

  // Check a response against the prediction
  function void on_response(slv_model_txn txn, bit drs, status_e status, slv_line_t data,
                            bit poison, longint cycle);
    int unsigned seen;
    if (txn.decoded) inflight.delete(txn.id);
    txn.done = 1'b1;
    txn.resp_cycle = cycle;
    txn.resp_drs = drs;
    txn.resp_status = status;
    txn.resp_data = data;
    txn.resp_poison = poison;
    seen = drs ? (1 << OUTCOME_DRS) : outcome_ndr(status);
    bump("responses");
    begin
      string load_error;
      load_error = load.check(txn, drs, cycle);
      load.on_response(cycle);
      if (load_error != "") error(load_error);
      else if (load.enabled) bump("load classes checked");
    end
    if ((txn.allowed & seen) == 0) begin
      error($sformatf("%0s: expected%0s, got%0s (issued at %0d, answered at %0d)",
                      txn.describe(), outcome_text(txn.allowed), outcome_text(seen),
                      txn.issue_cycle, cycle));
    end else if (!drs && status != STATUS_OK && status != STATUS_WRITE_ERR) begin
      bump("refusals checked");
    end

    if (!txn.maybe_ok) return;
    if (txn.rwd) check_write(txn, status, cycle);
    else check_read(txn, drs, data, poison, cycle);
    lines[txn.dpa_line].collect(blocks.epoch[txn.block]);
  endfunction

  function void check_read(slv_model_txn txn, bit drs, slv_line_t data, bit poison, longint cycle);
    slv_model_write candidates[$];
    slv_model_line line;
    bit matched;
    line = lines[txn.dpa_line];
    if (drs) begin
      line.candidates(txn, cycle, candidates);
      matched = 1'b0;
      if (txn.read_error) begin
        matched = poison;
        bump("poisoned reads checked");
      end else begin
        foreach (candidates[i]) begin
          if (candidates[i].poison ? poison : (!poison && candidates[i].data == data))
            matched = 1'b1;
        end
        if (poison) bump("poisoned reads checked");
        else bump("read data checked");
      end
      if (!matched) begin
        string text;
        text = $sformatf("%0s: read data %0s0x%0h matches none of %0d legal values:",
                         txn.describe(), poison ? "(poisoned) " : "", data[63:0],
                         candidates.size());
        foreach (candidates[i]) begin
          text = {text, $sformatf("\n    %0s data 0x%0h", candidates[i].describe(),
                                  candidates[i].data[63:0])};
        end
        if (txn.read_error) text = {text, "\n    (line has SLVERR injected: poison expected)"};
        error(text);
      end
    end
    line.remove_read(txn);
  endfunction

  function void check_write(slv_model_txn txn, status_e status, longint cycle);
    slv_model_write record;
    record = txn.record;
    if (status == STATUS_OK || status == STATUS_WRITE_ERR) begin
      if (!record.mem_written) begin
        error($sformatf("%0s: NDR %0s before the memory write response of port %0d line 0x%0h",
                        txn.describe(), status_name(status), txn.port, txn.mem_line));
      end else if (record.mem_error != (status == STATUS_WRITE_ERR)) begin
        error($sformatf("%0s: NDR %0s but the memory write response was %0s", txn.describe(),
                        status_name(status), record.mem_error ? "SLVERR" : "OKAY"));
      end else begin
        bump("write completions checked");
      end
      record.done_cycle = cycle;
      record.certain = (status == STATUS_OK) && record.alt_epoch == record.epoch;
    end else begin
      if (record.mem_written)
        error($sformatf("%0s: refused with %0s after its data reached memory", txn.describe(),
                        status_name(status)));
      drop_record(txn, record);
    end
  endfunction

  function void drop_record(slv_model_txn txn, slv_model_write record);
    longint key;
    slv_model_line line;
    key = channel_key(record.port, record.mem_line);
    foreach (pending_mem[key][i]) begin
      if (pending_mem[key][i] == record) begin
        pending_mem[key].delete(i);
        break;
      end
    end
    line = lines[txn.dpa_line];
    foreach (line.writes[i]) begin
      if (line.writes[i] == record) begin
        line.writes.delete(i);
        break;
      end
    end
  endfunction

  // A request whose response a reset discarded
  function void on_abandon(slv_model_txn txn, longint settled_cycle);
    txn.abandoned = 1'b1;
    if (txn.decoded) inflight.delete(txn.id);
    bump("requests abandoned");
    load.on_abandon(settled_cycle);
    if (!txn.maybe_ok) return;
    if (txn.rwd) begin
      txn.record.certain = 1'b0;
      txn.record.done_cycle = settled_cycle;
    end else begin
      lines[txn.dpa_line].remove_read(txn);
      lines[txn.dpa_line].collect(blocks.epoch[txn.block]);
    end
  endfunction

  // Memory port observations
  function void on_mem_read(int port, longint addr, bit ras, longint cycle);
    longint key;
    if (ras) begin
      bump("scrub reads");
      return;
    end
    key = channel_key(port, addr >> LINE_SHIFT);
    check_quiesced(port, addr, "read", cycle);
    if (reads_seen.exists(key)) reads_seen[key]++;
    else reads_seen[key] = 1;
    if (!reads_allowed.exists(key) || reads_seen[key] > reads_allowed[key]) begin
      error($sformatf("port %0d: AR to channel address 0x%0h at cycle %0d matches no host read",
                      port, addr, cycle));
    end else begin
      bump("memory reads matched");
    end
  endfunction

  function void on_mem_write(int port, longint addr, slv_line_t data, bit poison, bit resp_error,
                             bit ras, longint cycle);
    longint key;
    if (ras) begin
      check_sanitize(port, addr, data, poison, cycle);
      return;
    end
    key = channel_key(port, addr >> LINE_SHIFT);
    check_quiesced(port, addr, "write", cycle);
    if (pending_mem.exists(key)) begin
      foreach (pending_mem[key][i]) begin
        slv_model_write record;
        record = pending_mem[key][i];
        if (record.poison ? poison : (!poison && record.data == data)) begin
          check_after_sanitize(port, addr, cycle, record);
          record.mem_written = 1'b1;
          record.mem_error = resp_error;
          pending_mem[key].delete(i);
          bump("memory writes matched");
          return;
        end
      end
    end
    check_after_sanitize(port, addr, cycle, null);
    error($sformatf("port %0d: write of %0sdata 0x%0h to channel address 0x%0h at cycle %0d matches no host write",
                    port, poison ? "poisoned " : "", data[63:0], addr, cycle));
  endfunction

  // A host write must never land on a line that the running command has already sanitized. A
  // write accepted in an epoch that the command assigns lands after the sanitize and is skipped,
  // also when it might have landed in the old epoch instead.
  function void check_after_sanitize(int port, longint addr, longint cycle, slv_model_write record);
    longint dpa_line;
    int block;
    int line_index;
    dpa_line = map.to_device(port, addr);
    block = int'(dpa_line >> (block_shift - LINE_SHIFT));
    line_index = int'(dpa_line & ((longint'(1) << (block_shift - LINE_SHIFT)) - 1));
    if (block >= NUM_BLOCKS || !blocks.sanitize_open[block]) return;
    if (record != null && record.epoch > blocks.epoch[block]) return;
    if (blocks.sanitize_seen[block][line_index] > 0)
      error($sformatf("port %0d: host write to channel address 0x%0h at cycle %0d lands after the sanitize write of that line (block %0d)",
                      port, addr, cycle, block));
  endfunction

  // Every request of a block ends before its sanitize starts, and none starts until it ends
  function void check_quiesced(int port, longint addr, string kind, longint cycle);
    int block;
    block = int'(map.to_device(port, addr) >> (block_shift - LINE_SHIFT));
    if (block >= NUM_BLOCKS || !blocks.sanitize_open[block]) return;
    if (blocks.sanitize_count[block] == 0 || blocks.sanitize_count[block] >= blocks.lines_per_block)
      return;
    error($sformatf("port %0d: host %0s of channel address 0x%0h at cycle %0d while block %0d is being sanitized (%0d of %0d lines written)",
                    port, kind, addr, cycle, block, blocks.sanitize_count[block],
                    blocks.lines_per_block));
  endfunction

  function void check_sanitize(int port, longint addr, slv_line_t data, bit poison,
                               longint cycle);
    longint dpa_line;
    int block;
    int line_index;
    dpa_line = map.to_device(port, addr);
    block = int'(dpa_line >> (block_shift - LINE_SHIFT));
    line_index = int'(dpa_line & ((longint'(1) << (block_shift - LINE_SHIFT)) - 1));
    if (block >= NUM_BLOCKS || !blocks.sanitize_open[block]) begin
      error($sformatf("port %0d: sanitize write to channel address 0x%0h (block %0d) at cycle %0d, but no command is running on that block",
                      port, addr, block, cycle));
      return;
    end
    if (data != '0 || poison)
      error($sformatf("port %0d: sanitize write to channel address 0x%0h is not zero", port, addr));
    if (blocks.sanitize_seen[block][line_index] == 0) blocks.sanitize_count[block]++;
    blocks.sanitize_seen[block][line_index]++;
    if (!sanitize_first.exists(block)) sanitize_first[block] = cycle;
    sanitize_last[block] = cycle;
    bump("sanitize writes");
  endfunction

  // Fabric manager commands
  function cmd_result_e cmd_issue(dcm_cmd_t command);
    cmd_result_e result;
    result = blocks.predict(command);
    commands.push_back(command);
    predicted.push_back(result);
    if (result == CMD_DONE && command.opcode != CMD_SET_INTERLEAVE
        && blocks.chained[int'(command.block)])
      error($sformatf("model: a third command on block %0d while two are outstanding",
                      command.block));
    if (result == CMD_DONE && command.opcode != CMD_SET_INTERLEAVE
        && blocks.busy[int'(command.block)]) begin
      blocks.start(command);
      widen_inflight(int'(command.block));
    end else if (result == CMD_DONE) begin
      blocks.start(command);
      if (command.opcode != CMD_SET_INTERLEAVE) begin
        sanitize_first.delete(int'(command.block));
        sanitize_last.delete(int'(command.block));
        widen_inflight(int'(command.block));
      end
    end
    return result;
  endfunction

  function void cmd_result(cmd_result_e result, int block);
    dcm_cmd_t command;
    cmd_result_e expected;
    if (commands.size() == 0) begin
      error($sformatf("command result %0s for block %0d with no command outstanding",
                      cmd_result_name(result), block));
      return;
    end
    command = commands.pop_front();
    expected = predicted.pop_front();
    bump("command results checked");
    if (block != int'(command.block))
      error($sformatf("command result names block %0d, expected %0d", block, command.block));
    if (result != expected)
      error($sformatf("command %0d on block %0d: result %0s, expected %0s", command.opcode,
                      command.block, cmd_result_name(result), cmd_result_name(expected)));
    if (expected != CMD_DONE) return;
    if (result != CMD_DONE) begin
      blocks.abort(command);
      return;
    end
    if (command.opcode != CMD_SET_INTERLEAVE && blocks.sanitize_needed[command.block]) begin
      if (blocks.sanitize_count[command.block] != blocks.lines_per_block)
        error($sformatf("block %0d: sanitize wrote %0d of its %0d lines", command.block,
                        blocks.sanitize_count[command.block], blocks.lines_per_block));
      else
        bump("sanitized blocks checked");
    end
    blocks.finish(command);
    if (command.opcode == CMD_RELEASE) coherent.reset_block(int'(command.block), 32'h7FFF_FFFF);
    else if (command.opcode != CMD_SET_INTERLEAVE)
      coherent.reset_block(int'(command.block), blocks.epoch[command.block]);
  endfunction

  // Decoder range commit; returns the result the registers must give
  function int range_commit(int host, int index, range_t value);
    longint dpa_last;
    if (host >= num_hosts) return 4;
    for (int block = 0; block < NUM_BLOCKS; block++) begin
      if (blocks.state[block] != BLOCK_FREE && blocks.coherent[block] && blocks.owners[block][host])
        return 3;
    end
    if (value.enable) begin
      dpa_last = longint'(value.dpa_base) + longint'(value.hpa_limit) - longint'(value.hpa_base);
      if (value.hpa_limit < value.hpa_base || dpa_last >= NUM_BLOCKS) return 5;
      for (int other = 0; other < RANGES_PER_HOST; other++) begin
        range_t existing;
        existing = ranges.ranges[host][other];
        if (other != index && existing.enable && value.hpa_base <= existing.hpa_limit
            && existing.hpa_base <= value.hpa_limit)
          return 1;
      end
      for (int other = 0; other < RANGES_PER_HOST; other++) begin
        range_t existing;
        longint existing_last;
        existing = ranges.ranges[host][other];
        existing_last = longint'(existing.dpa_base) + longint'(existing.hpa_limit)
                        - longint'(existing.hpa_base);
        if (other != index && existing.enable && longint'(value.dpa_base) <= existing_last
            && longint'(existing.dpa_base) <= dpa_last)
          return 2;
      end
    end
    ranges.write(host, index, value);
    return 0;
  endfunction

  function void global_reset();
    blocks.reset();
    ranges.clear();
    load.reset();
    commands.delete();
    predicted.delete();
  endfunction

  function void summary();
    foreach (count[name]) $display("  %-28s %0d", name, count[name]);
    load.summary();
  endfunction
endclass
