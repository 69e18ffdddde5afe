// Caching host of shared-coherent lines

class slv_tb_cache extends slv_tb_gen;
  int host;
  slv_tb_host_ctl ctl;
  slv_tb_rng rng;
  slv_tb_private_gen private_gen;
  int private_percent;

  // Lines of random traffic, in this host's addresses
  longint lines[$];

  // Copies and the messages in flight for each line
  copy_state_e state[longint];
  slv_line_t data[longint];
  slv_model_txn reading[longint];
  slv_model_txn writing[longint];
  slv_model_txn wrback_queue[$];
  slv_model_txn request_queue[$];

  // Back-invalidates: unanswered tags, answers waiting for a WrBack, answers held by a test
  longint snoop_line[int];
  int held_acks[longint][$];
  int ack_hold[$];
  int snoops[longint];
  longint last_snoop_cycle[longint];

  // Behaviour
  int limit;
  int issued;
  int max_reads;
  int rdnc_weight;
  int rds_weight;
  int rde_weight;
  int upgrade_percent;
  int store_percent;
  int drop_percent;
  int wrback_percent;
  bit hold_wrbacks;
  bit hold_acks;

  // Record
  int fills;
  int snoops_seen;
  int forced_wrbacks;
  int crossing_wrbacks;
  int snoops_while_reading;

  function new(int host, longint seed);
    this.host = host;
    ctl = host_ctl[host];
    rng = new(seed, 300 + host);
    private_gen = null;
    private_percent = 0;
    limit = 0;
    issued = 0;
    max_reads = 16;
    rdnc_weight = 20;
    rds_weight = 40;
    rde_weight = 40;
    upgrade_percent = 25;
    store_percent = 45;
    drop_percent = 10;
    wrback_percent = 15;
    hold_wrbacks = 1'b0;
    hold_acks = 1'b0;
    fills = 0;
    snoops_seen = 0;
    forced_wrbacks = 0;
    crossing_wrbacks = 0;
    snoops_while_reading = 0;
  endfunction

  function void fail(string text);
    model.error($sformatf("host %0d at cycle %0d: %0s", host, cycle, text));
  endfunction

  function longint device_line(longint line);
    longint dpa_line;
    int block;
    if (!model.ranges.translate(host, HPA_LINE_W'(line), dpa_line, block)) return -1;
    return dpa_line;
  endfunction

  function copy_state_e state_of(longint line);
    return state.exists(line) ? state[line] : COPY_INVALID;
  endfunction

  function int snoops_of(longint line);
    return snoops.exists(line) ? snoops[line] : 0;
  endfunction

  function bit line_busy(longint line);
    bit snooped;
    snooped = 1'b0;
    foreach (snoop_line[tag]) if (snoop_line[tag] == line) snooped = 1'b1;
    return reading.exists(line) || writing.exists(line) || held_acks.exists(line) || snooped;
  endfunction

  function bit busy();
    return reading.size() > 0 || writing.size() > 0 || wrback_queue.size() > 0
           || request_queue.size() > 0 || held_acks.size() > 0 || ack_hold.size() > 0
           || snoop_line.size() > 0;
  endfunction

  // Messages this agent builds
  function slv_model_txn make_read(longint line, int opcode);
    slv_model_txn txn;
    txn = new();
    txn.host = host;
    txn.rwd = 1'b0;
    txn.opcode = 3'(opcode);
    txn.addr = HPA_LINE_W'(line);
    txn.coherent = 1'b1;
    return txn;
  endfunction

  function slv_model_txn make_wrback(longint line, bit forced);
    slv_model_txn txn;
    txn = new();
    txn.host = host;
    txn.rwd = 1'b1;
    txn.opcode = 3'(RWD_WRBACK);
    txn.addr = HPA_LINE_W'(line);
    txn.data = data[line];
    txn.coherent = 1'b1;
    model.coherent.wrback_sent(host, device_line(line), data[line], cycle);
    state[line] = COPY_INVALID;
    writing[line] = txn;
    wrback_queue.push_back(txn);
    if (forced) forced_wrbacks++;
    if (verbose)
      $display("host %0d at cycle %0d: %0s WrBack of line 0x%0h", host, cycle,
               forced ? "forced" : "voluntary", line);
    return txn;
  endfunction

  // Local actions of the owner
  function void store(longint line);
    slv_line_t value;
    if (state_of(line) != COPY_EXCLUSIVE && state_of(line) != COPY_MODIFIED) begin
      fail($sformatf("test asks for a store to line 0x%0h in state %0s", line,
                     copy_name(state_of(line))));
      return;
    end
    value = rng.line();
    data[line] = value;
    state[line] = COPY_MODIFIED;
    model.coherent.store(host, device_line(line), value, cycle);
  endfunction

  function void drop(longint line);
    if (state_of(line) == COPY_MODIFIED) begin
      fail($sformatf("test asks for a silent drop of modified line 0x%0h", line));
      return;
    end
    if (state_of(line) == COPY_INVALID) return;
    model.coherent.drop(host, device_line(line));
    state[line] = COPY_INVALID;
    model.bump("silent drops");
  endfunction

  function slv_model_txn write_back(longint line);
    if (state_of(line) != COPY_EXCLUSIVE && state_of(line) != COPY_MODIFIED) begin
      fail($sformatf("test asks for a WrBack of line 0x%0h in state %0s", line,
                     copy_name(state_of(line))));
      return null;
    end
    return make_wrback(line, 1'b0);
  endfunction

  // Directed request, sent once the host rules allow it
  function slv_model_txn request(longint line, int opcode);
    slv_model_txn txn;
    txn = make_read(line, opcode);
    request_queue.push_back(txn);
    return txn;
  endfunction

  // One random step on one line
  function slv_model_txn random_step();
    longint line;
    int unsigned roll;
    if (lines.size() == 0) return null;
    line = lines[rng.below(lines.size())];
    if (line_busy(line)) return null;
    roll = rng.below(100);
    case (state_of(line))
      COPY_INVALID: begin
        int unsigned pick;
        if (reading.size() >= max_reads) return null;
        pick = rng.below(rdnc_weight + rds_weight + rde_weight);
        issued++;
        reading[line] = make_read(line, (pick < rdnc_weight) ? REQ_RDNC
                                        : (pick < rdnc_weight + rds_weight) ? REQ_RDS : REQ_RDE);
        return reading[line];
      end
      COPY_SHARED: begin
        if (roll < upgrade_percent && reading.size() < max_reads) begin
          issued++;
          reading[line] = make_read(line, REQ_RDE);
          return reading[line];
        end
        if (roll < upgrade_percent + drop_percent) drop(line);
      end
      COPY_EXCLUSIVE, COPY_MODIFIED: begin
        if (roll < store_percent) store(line);
        else if (roll < store_percent + drop_percent && state_of(line) == COPY_EXCLUSIVE) drop(line);
        else if (roll < store_percent + drop_percent + wrback_percent) void'(make_wrback(line, 1'b0));
      end
      default: ;
    endcase
    return null;
  endfunction

  virtual function slv_model_txn next(int host, bit rwd);
    slv_model_txn txn;
    if (rwd) begin
      if (!hold_wrbacks && wrback_queue.size() > 0) return wrback_queue.pop_front();
      if (private_gen != null && rng.percent(private_percent)) return private_gen.next(host, 1'b1);
      return null;
    end
    if (request_queue.size() > 0) begin
      txn = request_queue[0];
      if (line_busy(longint'(txn.addr))) return null;
      void'(request_queue.pop_front());
      reading[longint'(txn.addr)] = txn;
      return txn;
    end
    if (private_gen != null && rng.percent(private_percent)) return private_gen.next(host, 1'b0);
    if (limit >= 0 && issued >= limit) return null;
    return random_step();
  endfunction

  function void ack(int tag);
    if (hold_acks) ack_hold.push_back(tag);
    else ctl.biack_ready.push_back(tag);
  endfunction

  function void release_acks();
    hold_acks = 1'b0;
    foreach (ack_hold[i]) ctl.biack_ready.push_back(ack_hold[i]);
    ack_hold.delete();
  endfunction

  // Response or abandonment of a message
  virtual function void finished(slv_model_txn txn);
    longint line;
    longint dpa_line;
    if (!txn.coherent) begin
      if (private_gen != null) private_gen.finished(txn);
      return;
    end
    line = longint'(txn.addr);
    dpa_line = device_line(line);
    if (txn.rwd) begin
      if (!writing.exists(line) || writing[line] != txn) return;
      if (!txn.issued) begin
        wrback_queue.push_front(txn);
        return;
      end
      writing.delete(line);
      model.coherent.wrback_done(host, dpa_line, txn.data, txn.resp_drs, txn.resp_status, cycle);
      if (held_acks.exists(line)) begin
        foreach (held_acks[line][i]) ack(held_acks[line][i]);
        held_acks.delete(line);
      end
      return;
    end
    if (!reading.exists(line) || reading[line] != txn) return;
    reading.delete(line);
    if (!txn.issued) begin
      request_queue.push_front(txn);
      return;
    end
    if (!txn.resp_drs) return;
    case (txn.opcode)
      REQ_RDNC: model.coherent.read_once(host, dpa_line, txn.resp_data, txn.issue_cycle, cycle);
      REQ_RDS, REQ_RDE: begin
        fills++;
        model.coherent.fill(host, dpa_line, txn.opcode == REQ_RDE ? OP_RDE : OP_RDS,
                            txn.resp_data, cycle);
        data[line] = txn.resp_data;
        state[line] = (txn.opcode == REQ_RDE) ? COPY_EXCLUSIVE : COPY_SHARED;
      end
      default: ;
    endcase
  endfunction

  // BIInv from the device
  function void on_snoop(bisnp_msg_t msg);
    longint line;
    longint dpa_line;
    int block;
    int tag;
    line = longint'(msg.addr);
    tag = int'(msg.tag);
    model.bump("BISNP checked");
    snoops_seen++;
    snoops[line] = snoops_of(line) + 1;
    last_snoop_cycle[line] = cycle;
    if (msg.opcode != BISNP_BIINV) fail($sformatf("BISNP tag %0d has opcode %0d", tag, msg.opcode));
    if (snoop_line.exists(tag))
      fail($sformatf("BISNP tag %0d for line 0x%0h while tag %0d is still unanswered for line 0x%0h",
                     tag, line, tag, snoop_line[tag]));
    foreach (snoop_line[other]) begin
      if (snoop_line[other] == line)
        fail($sformatf("second BIInv for line 0x%0h (tag %0d) while tag %0d is unanswered", line, tag,
                       other));
    end
    if (!model.ranges.translate(host, msg.addr, dpa_line, block)) begin
      fail($sformatf("BIInv tag %0d for line 0x%0h, outside every decoder range of the host", tag,
                     line));
    end else if (!(model.blocks.coherent[block] && model.blocks.owners[block][host])
                 && !(model.blocks.busy[block] && model.blocks.busy_coherent[block]
                      && model.blocks.busy_owners[block][host])) begin
      fail($sformatf("BIInv tag %0d for line 0x%0h in block %0d, which is not a shared-coherent block of the host",
                     tag, line, block));
    end else begin
      model.coherent.check_snoop(host, dpa_line, cycle);
    end
    if (verbose)
      $display("host %0d at cycle %0d: BIInv tag %0d line 0x%0h in state %0s", host, cycle, tag,
               line, copy_name(state_of(line)));
    snoop_line[tag] = line;
    if (reading.exists(line)) snoops_while_reading++;

    // Answer now, after the WrBack in flight, or after a forced WrBack
    if (writing.exists(line)) begin
      if (writing[line].issued) crossing_wrbacks++;
      held_acks[line].push_back(tag);
    end else if (state_of(line) == COPY_MODIFIED) begin
      void'(make_wrback(line, 1'b1));
      held_acks[line].push_back(tag);
    end else begin
      if (state_of(line) != COPY_INVALID) begin
        model.coherent.drop(host, dpa_line);
        state[line] = COPY_INVALID;
      end
      ack(tag);
    end
  endfunction

  function void on_biack_sent(int tag);
    longint line;
    if (!snoop_line.exists(tag)) begin
      fail($sformatf("host model sends BIAck tag %0d with no BIInv outstanding", tag));
      return;
    end
    line = snoop_line[tag];
    if (writing.exists(line) && writing[line].issued)
      fail($sformatf("host model answers BIInv tag %0d of line 0x%0h before its WrBack's NDR", tag, line));
    snoop_line.delete(tag);
    model.bump("back-invalidates answered");
  endfunction

  // The port reset drops every copy and every message of the host
  function void port_reset_start();
    foreach (writing[line])
      model.coherent.wrback_lost(host, device_line(line), writing[line].data, writing[line].issued,
                                 cycle);
    model.coherent.port_reset(host, cycle);
    state.delete();
    data.delete();
    reading.delete();
    writing.delete();
    wrback_queue.delete();
    request_queue.delete();
    snoop_line.delete();
    held_acks.delete();
    ack_hold.delete();
  endfunction

  function void port_reset_end();
    model.coherent.port_reset_end(host);
  endfunction

  // Forget the lines of a block that a command took away
  function void forget_block(int block);
    longint doomed[$];
    foreach (state[line]) begin
      longint dpa_line;
      dpa_line = device_line(line);
      if (dpa_line >= 0 && model.coherent.block_of(dpa_line) == block) doomed.push_back(line);
    end
    foreach (doomed[i]) begin
      state.delete(doomed[i]);
      data.delete(doomed[i]);
    end
  endfunction
endclass
