// Patrol scrub walk and the records of scrub and sanitize errors

class slv_model_ras;
  typedef struct {
    int port;
    longint mem_line;
    longint dpa_line;
    bit error;
    longint cycle;
    longint done_cycle;
  } scrub_read_t;

  typedef struct {
    int code;
    int port;
    longint line;
  } record_t;

  slv_model model;
  int block_shift;
  int lines_shift;

  // Programmed walk; nothing is checked until a test programs it through the model
  bit armed;
  bit enabled;
  longint first_line;
  longint last_line;
  int interval;
  longint stopped_cycle;
  int late_reads;

  // Walk as seen at the memory ports
  longint expected_next;
  scrub_read_t reads[$];
  int outstanding;
  record_t expected[$];
  int sanitize_errors;

  // An AR that the walker decided on before ENABLE fell may still reach the port this late
  int late_cycles = 32;

  function new(slv_model model, int block_shift);
    this.model = model;
    this.block_shift = block_shift;
    this.lines_shift = block_shift - LINE_SHIFT;
    armed = 1'b0;
    enabled = 1'b0;
    first_line = 0;
    last_line = 0;
    interval = 0;
    late_reads = 0;
    stopped_cycle = 0;
    outstanding = 0;
    sanitize_errors = 0;
    expected_next = -1;
  endfunction

  function bit walking();
    return enabled && interval != 0 && last_line >= first_line;
  endfunction

  function bit line_assigned(longint dpa_line);
    int block;
    block = int'(dpa_line >> lines_shift);
    if (block >= NUM_BLOCKS) return 1'b0;
    return model.blocks.state[block] == BLOCK_ASSIGNED && !model.blocks.busy[block];
  endfunction

  // First assigned line at or after a line, inside the programmed range
  function longint find_from(longint dpa_line);
    longint line;
    line = dpa_line;
    while (line <= last_line) begin
      if (line_assigned(line)) return line;
      line = ((line >> lines_shift) + 1) << lines_shift;
    end
    return -1;
  endfunction

  function longint next_after(longint dpa_line);
    longint line;
    line = find_from(dpa_line + 1);
    if (line < 0) line = find_from(first_line);
    return line;
  endfunction

  // Register writes, as the test makes them
  function void set_registers(bit enable, longint first, longint last, int cycles, longint cycle);
    bit was_walking;
    was_walking = walking();
    armed = 1'b1;
    first_line = first;
    last_line = last;
    interval = cycles;

    // ENABLE low, or rising, puts the walk back at its first line
    if (!enable || !enabled) expected_next = find_from(first_line);
    enabled = enable;
    if (was_walking && !walking()) begin
      stopped_cycle = cycle;
      late_reads = 0;
    end
  endfunction

  function void add_expected(int code, int port, longint line);
    record_t record;
    record.code = code;
    record.port = port;
    record.line = line;
    expected.push_back(record);
  endfunction

  // A scrub AR at a memory port
  function void on_scrub_read(int port, longint addr, bit error, longint cycle);
    scrub_read_t entry;
    entry.port = port;
    entry.mem_line = addr >> LINE_SHIFT;
    entry.dpa_line = model.map.to_device(port, addr);
    entry.error = error;
    entry.cycle = cycle;
    entry.done_cycle = -1;
    reads.push_back(entry);
    if (!armed) return;
    if (outstanding > 0)
      model.error($sformatf("port %0d: scrub read of device line 0x%0h at cycle %0d while another scrub read is outstanding",
                            port, entry.dpa_line, cycle));
    outstanding++;
    if (error) add_expected(int'(ERR_SCRUB), port, entry.mem_line);

    // A read after the walk stopped is tolerated only if it was already on its way
    if (!walking()) begin
      if (cycle - stopped_cycle > late_cycles || late_reads > 0)
        model.error($sformatf("port %0d: scrub read of device line 0x%0h at cycle %0d with the scrub stopped",
                              port, entry.dpa_line, cycle));
      late_reads++;
      if (enabled && entry.dpa_line == expected_next) expected_next = next_after(entry.dpa_line);
      return;
    end
    if (entry.dpa_line != expected_next)
      model.error($sformatf("port %0d: scrub read of device line 0x%0h (channel line 0x%0h) at cycle %0d, expected device line 0x%0h",
                            port, entry.dpa_line, entry.mem_line, cycle, expected_next));
    else model.bump("scrub reads checked");
    expected_next = next_after(entry.dpa_line);
  endfunction

  function void on_scrub_done(int port, longint cycle);
    if (!armed) return;
    if (outstanding == 0) begin
      model.error($sformatf("port %0d: scrub read completes at cycle %0d with none outstanding", port,
                            cycle));
      return;
    end
    outstanding--;
    foreach (reads[i]) begin
      if (reads[i].port == port && reads[i].done_cycle < 0) begin
        reads[i].done_cycle = cycle;
        break;
      end
    end
  endfunction

  // A failed sanitize write names the first line of its block on that port
  function void on_sanitize_error(int port, longint addr, longint cycle);
    longint dpa_line;
    longint base;
    longint first;
    dpa_line = model.map.to_device(port, addr);
    base = (dpa_line >> lines_shift) << lines_shift;
    first = -1;
    for (longint line = base; line < base + (longint'(1) << lines_shift); line++) begin
      int line_port;
      longint channel_addr;
      model.map.to_channel(line, line_port, channel_addr);
      if (line_port == port && (first < 0 || (channel_addr >> LINE_SHIFT) < first))
        first = channel_addr >> LINE_SHIFT;
    end
    sanitize_errors++;
    add_expected(int'(ERR_WRITE), port, first);
    model.bump("sanitize write errors");
  endfunction

  // Scrub reads between two cycles, on one port or on all (-1)
  function int reads_between(longint first_cycle, longint end_cycle, int port);
    int total;
    total = 0;
    foreach (reads[i]) begin
      if (reads[i].cycle >= first_cycle && reads[i].cycle < end_cycle && (port < 0 || reads[i].port == port))
        total++;
    end
    return total;
  endfunction

  function void forget();
    reads.delete();
    expected.delete();
    sanitize_errors = 0;
  endfunction
endclass
