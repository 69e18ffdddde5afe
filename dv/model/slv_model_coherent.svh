// Coherent view of shared-coherent lines

typedef class slv_model;

// One device line: its current value, what memory may hold and every host's copy
class slv_model_cline;
  slv_line_t values[$];
  slv_line_t stored[$];
  copy_state_e copy[MAX_HOSTS];
  int wrbacks[MAX_HOSTS];

  // Values the line has held, kept for 200,000 cycles for reads that keep no copy
  slv_line_t past_value[$];
  longint past_from[$];
  longint past_until[$];

  function new();
    values.push_back('0);
    stored.push_back('0);
    foreach (copy[host]) begin
      copy[host] = COPY_INVALID;
      wrbacks[host] = 0;
    end
    past_value.push_back('0);
    past_from.push_back(0);
    past_until.push_back(-1);
  endfunction

  static function bit contains(input slv_line_t set[$], input slv_line_t value);
    foreach (set[i]) if (set[i] == value) return 1'b1;
    return 1'b0;
  endfunction

  // Replace the current value, keeping the history
  function void set_values(slv_line_t next[$], longint cycle);
    foreach (past_until[i]) if (past_until[i] < 0) past_until[i] = cycle;
    values = next;
    foreach (next[i]) begin
      past_value.push_back(next[i]);
      past_from.push_back(cycle);
      past_until.push_back(-1);
    end
    while (past_value.size() > 64 && past_until[0] >= 0 && past_until[0] < cycle - 200_000) begin
      void'(past_value.pop_front());
      void'(past_from.pop_front());
      void'(past_until.pop_front());
    end
  endfunction

  function void set_value(slv_line_t value, longint cycle);
    slv_line_t next[$];
    next.push_back(value);
    set_values(next, cycle);
  endfunction

  // Some value current at a time between the two cycles
  function bit held_between(slv_line_t value, longint first, longint last);
    foreach (past_value[i]) begin
      if (past_value[i] == value && past_from[i] <= last && (past_until[i] < 0 || past_until[i] >= first))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function string values_text();
    string text;
    text = "";
    foreach (values[i]) text = {text, $sformatf(" 0x%0h", values[i][63:0])};
    return text;
  endfunction
endclass

class slv_model_coherent;
  slv_model model;
  int num_hosts;
  int lines_shift;
  slv_model_cline lines[longint];

  // Lines each host asked for with RdS or RdE since its last port reset, with the latest epoch
  // of the block in which such a request may have been served
  int named[MAX_HOSTS][longint];

  function new(slv_model model, int num_hosts, int block_shift);
    this.model = model;
    this.num_hosts = num_hosts;
    this.lines_shift = block_shift - LINE_SHIFT;
  endfunction

  function slv_model_cline line_of(longint dpa_line);
    if (!lines.exists(dpa_line)) lines[dpa_line] = new();
    return lines[dpa_line];
  endfunction

  function string line_text(longint dpa_line);
    return $sformatf("device line 0x%0h (block %0d, line %0d)", dpa_line, dpa_line >> lines_shift,
                     dpa_line & ((longint'(1) << lines_shift) - 1));
  endfunction

  function int block_of(longint dpa_line);
    return int'(dpa_line >> lines_shift);
  endfunction

  // A request of a shared-coherent line reached the device
  function void note_request(int host, longint dpa_line, op_e op, int epoch);
    if (op != OP_RDS && op != OP_RDE) return;
    if (!named[host].exists(dpa_line) || named[host][dpa_line] < epoch) named[host][dpa_line] = epoch;
  endfunction

  // Data of an RdS or RdE arrives: the copy must be current and the line single-owner
  function void fill(int host, longint dpa_line, op_e op, slv_line_t data, longint cycle);
    slv_model_cline line;
    line = line_of(dpa_line);
    model.bump("coherent fills checked");
    if (!slv_model_cline::contains(line.values, data))
      model.error($sformatf("host %0d at cycle %0d: %0s of %0s returned 0x%0h, but the current value is%0s",
                            host, cycle, op == OP_RDE ? "RdE" : "RdS", line_text(dpa_line),
                            data[63:0], line.values_text()));
    for (int other = 0; other < num_hosts; other++) begin
      if (other == host || line.copy[other] == COPY_INVALID) continue;
      if (op == OP_RDE || line.copy[other] != COPY_SHARED)
        model.error($sformatf("host %0d at cycle %0d: receives %0s of %0s while host %0d holds it %0s",
                              host, cycle, op == OP_RDE ? "an owned copy" : "a shared copy",
                              line_text(dpa_line), other, copy_name(line.copy[other])));
    end
    line.copy[host] = (op == OP_RDE) ? COPY_EXCLUSIVE : COPY_SHARED;
    if (line.values.size() != 1 || line.values[0] != data) line.set_value(data, cycle);
    line.stored.delete();
    line.stored.push_back(data);
  endfunction

  // Data of an RdNC: some value the line held while the read was outstanding
  function void read_once(int host, longint dpa_line, slv_line_t data, longint issue_cycle,
                          longint cycle);
    slv_model_cline line;
    line = line_of(dpa_line);
    model.bump("coherent RdNC data checked");
    if (!line.held_between(data, issue_cycle, cycle))
      model.error($sformatf("host %0d at cycle %0d: RdNC of %0s sent at cycle %0d returned 0x%0h, which the line never held in between (current value%0s)",
                            host, cycle, line_text(dpa_line), issue_cycle, data[63:0],
                            line.values_text()));
  endfunction

  // The owner stores new data
  function void store(int host, longint dpa_line, slv_line_t data, longint cycle);
    slv_model_cline line;
    line = line_of(dpa_line);
    model.bump("stores");
    if (line.copy[host] != COPY_EXCLUSIVE && line.copy[host] != COPY_MODIFIED)
      model.error($sformatf("host model %0d stores to %0s in state %0s", host, line_text(dpa_line),
                            copy_name(line.copy[host])));
    for (int other = 0; other < num_hosts; other++) begin
      if (other != host && line.copy[other] != COPY_INVALID)
        model.error($sformatf("host %0d at cycle %0d: stores to %0s while host %0d holds it %0s",
                              host, cycle, line_text(dpa_line), other, copy_name(line.copy[other])));
    end
    line.copy[host] = COPY_MODIFIED;
    line.set_value(data, cycle);
  endfunction

  // A clean copy is dropped, silently or for a BIInv
  function void drop(int host, longint dpa_line);
    slv_model_cline line;
    line = line_of(dpa_line);
    if (line.copy[host] == COPY_MODIFIED)
      model.error($sformatf("host model %0d drops a modified copy of %0s", host, line_text(dpa_line)));
    line.copy[host] = COPY_INVALID;
  endfunction

  // The owner gives its copy up with a WrBack
  function void wrback_sent(int host, longint dpa_line, slv_line_t data, longint cycle);
    slv_model_cline line;
    line = line_of(dpa_line);
    if (line.copy[host] != COPY_EXCLUSIVE && line.copy[host] != COPY_MODIFIED)
      model.error($sformatf("host model %0d writes back %0s in state %0s", host, line_text(dpa_line),
                            copy_name(line.copy[host])));
    if (!slv_model_cline::contains(line.values, data))
      model.error($sformatf("host %0d at cycle %0d: its copy of %0s is 0x%0h, but the current value is%0s",
                            host, cycle, line_text(dpa_line), data[63:0], line.values_text()));
    line.copy[host] = COPY_INVALID;
    line.wrbacks[host]++;
    if (!slv_model_cline::contains(line.stored, data)) line.stored.push_back(data);
  endfunction

  function void wrback_done(int host, longint dpa_line, slv_line_t data, bit drs, status_e status,
                            longint cycle);
    slv_model_cline line;
    line = line_of(dpa_line);
    line.wrbacks[host]--;
    if (drs || status != STATUS_OK) begin
      model.error($sformatf("host %0d at cycle %0d: WrBack of owned %0s answered with %0s, expected NDR OK",
                            host, cycle, line_text(dpa_line),
                            drs ? "DRS" : status_name(status)));
      return;
    end
    model.bump("write-backs accepted");
    line.stored.delete();
    line.stored.push_back(data);
  endfunction

  // A WrBack lost to a port reset; one that never left the host never reaches memory
  function void wrback_lost(int host, longint dpa_line, slv_line_t data, bit sent, longint cycle);
    slv_model_cline line;
    line = line_of(dpa_line);
    line.wrbacks[host]--;
    if (!sent) begin
      foreach (line.stored[i]) begin
        if (line.stored[i] == data && line.stored.size() > 1) begin
          line.stored.delete(i);
          break;
        end
      end
    end
    line.set_values(line.stored, cycle);
  endfunction

  // A port reset: the host keeps nothing, and dirty data falls back to memory's value
  function void port_reset(int host, longint cycle);
    foreach (lines[dpa_line]) begin
      slv_model_cline line;
      line = lines[dpa_line];
      if (line.copy[host] == COPY_MODIFIED) line.set_values(line.stored, cycle);
      line.copy[host] = COPY_INVALID;
    end
  endfunction

  function void port_reset_end(int host);
    named[host].delete();
  endfunction

  // A BIInv may only name a line the host asked for since its reset or the block's flush
  function void check_snoop(int host, longint dpa_line, longint cycle);
    if (!named[host].exists(dpa_line))
      model.error($sformatf("host %0d at cycle %0d: BIInv for %0s, which the host has not asked for with RdS or RdE since its last port reset or the block's flush",
                            host, cycle, line_text(dpa_line)));
  endfunction

  // A command on the block ended: every copy must be gone, and the lines start again. A request
  // still waiting at the command may be served in the epoch that the command starts, before its
  // result is read, so its name is kept.
  function void reset_block(int block, int kept_epoch);
    longint doomed[$];
    foreach (lines[dpa_line]) begin
      if (block_of(dpa_line) != block) continue;
      for (int host = 0; host < num_hosts; host++) begin
        if (lines[dpa_line].copy[host] != COPY_INVALID)
          model.error($sformatf("host %0d still holds %0s %0s after the command on its block ended",
                                host, line_text(dpa_line), copy_name(lines[dpa_line].copy[host])));
      end
      doomed.push_back(dpa_line);
    end
    foreach (doomed[i]) lines.delete(doomed[i]);
    for (int host = 0; host < MAX_HOSTS; host++) begin
      doomed.delete();
      foreach (named[host][dpa_line])
        if (block_of(dpa_line) == block && named[host][dpa_line] < kept_epoch) doomed.push_back(dpa_line);
      foreach (doomed[i]) named[host].delete(doomed[i]);
    end
  endfunction

  function copy_state_e copy_of(int host, longint dpa_line);
    if (!lines.exists(dpa_line)) return COPY_INVALID;
    return lines[dpa_line].copy[host];
  endfunction
endclass
