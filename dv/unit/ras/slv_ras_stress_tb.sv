// RAS stress test

module slv_ras_stress_tb #(
    parameter int unsigned BLOCK_SHIFT = 16
);
  import slv_pkg::*;

  localparam int unsigned NUM_HOSTS = 8;
  localparam int unsigned NUM_PIPES = 2;
  localparam int unsigned NUM_MPORTS = 4;
  localparam int unsigned BLOCK_LINES = 1 << (BLOCK_SHIFT - LINE_SHIFT);
  localparam int unsigned SANITIZE_LIMIT = 32;
  localparam int unsigned GRANT_WAIT_MAX = 7;
  localparam int SCRUB_GRACE = 4;
  localparam int WATCHDOG_CYCLES = 2_000_000;

  logic                            clk;
  logic                            rst_n;

  logic                            csr_ras_scrub_enable;
  logic          [ DPA_LINE_W-1:0] csr_ras_scrub_start;
  logic          [ DPA_LINE_W-1:0] csr_ras_scrub_end;
  logic          [           15:0] csr_ras_scrub_interval;
  logic          [ DPA_LINE_W-1:0] ras_csr_scrub_position;
  logic                            ras_dcm_lookup_valid;
  logic          [BLOCK_IDX_W-1:0] ras_dcm_lookup_block;
  logic                            dcm_ras_lookup_valid;
  block_entry_t                    dcm_ras_lookup_entry;
  logic                            dcm_ras_sanitize_valid;
  logic          [BLOCK_IDX_W-1:0] dcm_ras_sanitize_block;
  ways_e                           dcm_ras_sanitize_ways;
  logic          [  GRANULE_W-1:0] dcm_ras_sanitize_granule;
  logic                            ras_dcm_sanitize_ready;
  logic                            ras_dcm_sanitize_done;
  logic          [ NUM_MPORTS-1:0] ras_mport_valid;
  ras_mem_req_t  [ NUM_MPORTS-1:0] ras_mport_req;
  logic          [ NUM_MPORTS-1:0] mport_ras_ready;
  logic          [ NUM_MPORTS-1:0] mport_ras_done_valid;
  logic          [ NUM_MPORTS-1:0] mport_ras_done_error;
  logic          [  NUM_HOSTS-1:0] hport_ras_error_valid;
  error_record_t [  NUM_HOSTS-1:0] hport_ras_error;
  logic          [  NUM_PIPES-1:0] trk_ras_error_valid;
  error_record_t [  NUM_PIPES-1:0] trk_ras_error;
  logic                            dbuf_ras_error_valid;
  error_record_t                   dbuf_ras_error;
  logic                            ras_csr_error_valid;
  error_record_t                   ras_csr_error;
  logic                            csr_ras_error_pop;
  logic          [    COUNT_W-1:0] ras_csr_error_count;
  logic          [           15:0] ras_csr_error_overflow;

  slv_ras #(
      .NUM_HOSTS  (NUM_HOSTS),
      .NUM_PIPES  (NUM_PIPES),
      .NUM_MPORTS (NUM_MPORTS),
      .BLOCK_SHIFT(BLOCK_SHIFT)
  ) u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .csr_ras_scrub_enable    (csr_ras_scrub_enable),
      .csr_ras_scrub_start     (csr_ras_scrub_start),
      .csr_ras_scrub_end       (csr_ras_scrub_end),
      .csr_ras_scrub_interval  (csr_ras_scrub_interval),
      .ras_csr_scrub_position  (ras_csr_scrub_position),
      .ras_dcm_lookup_valid    (ras_dcm_lookup_valid),
      .ras_dcm_lookup_block    (ras_dcm_lookup_block),
      .dcm_ras_lookup_valid    (dcm_ras_lookup_valid),
      .dcm_ras_lookup_entry    (dcm_ras_lookup_entry),
      .dcm_ras_sanitize_valid  (dcm_ras_sanitize_valid),
      .dcm_ras_sanitize_block  (dcm_ras_sanitize_block),
      .dcm_ras_sanitize_ways   (dcm_ras_sanitize_ways),
      .dcm_ras_sanitize_granule(dcm_ras_sanitize_granule),
      .ras_dcm_sanitize_ready  (ras_dcm_sanitize_ready),
      .ras_dcm_sanitize_done   (ras_dcm_sanitize_done),
      .ras_mport_valid         (ras_mport_valid),
      .ras_mport_req           (ras_mport_req),
      .mport_ras_ready         (mport_ras_ready),
      .mport_ras_done_valid    (mport_ras_done_valid),
      .mport_ras_done_error    (mport_ras_done_error),
      .hport_ras_error_valid   (hport_ras_error_valid),
      .hport_ras_error         (hport_ras_error),
      .trk_ras_error_valid     (trk_ras_error_valid),
      .trk_ras_error           (trk_ras_error),
      .dbuf_ras_error_valid    (dbuf_ras_error_valid),
      .dbuf_ras_error          (dbuf_ras_error),
      .ras_csr_error_valid     (ras_csr_error_valid),
      .ras_csr_error           (ras_csr_error),
      .csr_ras_error_pop       (csr_ras_error_pop),
      .ras_csr_error_count     (ras_csr_error_count),
      .ras_csr_error_overflow  (ras_csr_error_overflow)
  );

  int errors = 0;
  int cycle = 0;
  int watchdog_cycles = WATCHDOG_CYCLES;

  // Memory port settings
  typedef enum {
    READY_GRANT,
    READY_OPEN
  } ready_mode_e;

  ready_mode_e ready_mode = READY_GRANT;
  int grant_wait_max = GRANT_WAIT_MAX;
  int latency_min = 4;
  int latency_max = 10;
  int hold_permille = 0;
  int hold_max = 0;
  int stall_permille = 0;

  // Memory port state
  typedef struct {
    bit write;
    longint mem_line;
    int due;
  } pending_t;

  pending_t pending[NUM_MPORTS][$];
  int grant_wait[NUM_MPORTS];
  int grant_target[NUM_MPORTS];
  int hold_until[NUM_MPORTS];
  bit done_is_write[NUM_MPORTS];
  int writes_outstanding[NUM_MPORTS];
  int writes_outstanding_max[NUM_MPORTS];
  bit offer_open[NUM_MPORTS];
  int offer_cycle[NUM_MPORTS];
  int written[longint];

  // Scrub observation
  block_entry_t table_model[int];
  int dpa_of_channel[longint];
  int scrub_low;
  int scrub_high;
  int scrub_change_cycle;
  bit scrub_sweep_done;
  int scrub_covered[int];
  int scrub_reads_after_change;
  int scrub_reads_total;
  int scrub_first_line;
  string scrub_case;

  // Full block observation
  bit full_block = 1'b0;
  bit line_written[];
  longint full_block_index;
  longint full_ways;
  longint full_granule;
  longint full_writes;
  longint full_responses;
  int full_last_response;
  int full_done_count;
  int full_done_cycle;
  int full_shown;

  initial clk = 1'b0;
  always #5 clk = !clk;

  function automatic void fail(input string message);
    errors++;
    $display("ERROR %0t: %s", $time, message);
  endfunction

  function automatic longint port_key(input int port, input longint mem_line);
    return (longint'(port) << 40) | mem_line;
  endfunction

  // Count cycles and stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_cycles) begin
      $display("FAIL slv_ras_stress_tb: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // Drive ready, either as a grant that waits for valid or held high
  always @(negedge clk) begin
    for (int port = 0; port < NUM_MPORTS; port++) begin
      if (!rst_n) mport_ras_ready[port] = 1'b0;
      else if (ready_mode == READY_OPEN)
        mport_ras_ready[port] = (stall_permille == 0) ||
            ($urandom_range(0, 999) >= stall_permille);
      else mport_ras_ready[port] = ras_mport_valid[port] && (grant_wait[port] >= grant_target[port]);
    end
  end

  // Accept requests and return completions in order
  always @(posedge clk) begin
    // Check that the sanitize ends only after its last write completed
    if (rst_n && ras_dcm_sanitize_done && full_block) begin
      if (full_done_count == 0) full_done_cycle = cycle;
      full_done_count++;
      if (full_writes != longint'(BLOCK_LINES)) begin
        fail($sformatf("sanitize done after %0d of %0d writes", full_writes, BLOCK_LINES));
      end
    end
    if (rst_n && ras_dcm_sanitize_done) begin
      for (int port = 0; port < NUM_MPORTS; port++) begin
        if (writes_outstanding[port] != 0) begin
          fail($sformatf("sanitize done with %0d writes outstanding on port %0d",
                         writes_outstanding[port], port));
        end
      end
    end

    for (int port = 0; port < NUM_MPORTS; port++) begin
      bit accept;
      accept = rst_n && ras_mport_valid[port] && mport_ras_ready[port];

      // Retire the completion the design samples at this edge
      if (mport_ras_done_valid[port] && done_is_write[port]) begin
        writes_outstanding[port]--;
        full_responses++;
        full_last_response = cycle;
      end

      // Time the grant
      if (accept || !ras_mport_valid[port]) begin
        grant_wait[port] = 0;
        if (accept) grant_target[port] = $urandom_range(0, grant_wait_max);
      end else begin
        grant_wait[port]++;
      end

      // Note when each request is first offered
      if (rst_n && ras_mport_valid[port] && !offer_open[port]) begin
        offer_open[port]  = 1'b1;
        offer_cycle[port] = cycle;
      end

      if (accept) begin
        pending_t item;
        offer_open[port] = 1'b0;
        item.write = ras_mport_req[port].write;
        item.mem_line = longint'(ras_mport_req[port].mem_line);
        item.due = cycle + int'($urandom_range(latency_min, latency_max));
        pending[port].push_back(item);
        if (full_block) observe_full_request(port, item.write, item.mem_line);
        if (item.write) begin
          if (!full_block) written[port_key(port, item.mem_line)]++;
          writes_outstanding[port]++;
          if (writes_outstanding[port] > writes_outstanding_max[port])
            writes_outstanding_max[port] = writes_outstanding[port];
          if (writes_outstanding[port] > SANITIZE_LIMIT) begin
            fail($sformatf("port %0d has %0d sanitize writes outstanding, limit %0d", port,
                           writes_outstanding[port], SANITIZE_LIMIT));
          end
        end else if (!full_block) begin
          observe_scrub_read(port, item.mem_line, offer_cycle[port]);
        end
      end

      // Stall completions now and then so that they return in bursts
      if ((hold_permille != 0) && (hold_until[port] < cycle) &&
          ($urandom_range(0, 999) < hold_permille)) begin
        hold_until[port] = cycle + int'($urandom_range(hold_max / 4, hold_max));
      end

      mport_ras_done_valid[port] <= 1'b0;
      mport_ras_done_error[port] <= 1'b0;
      if ((pending[port].size() != 0) && (pending[port][0].due <= cycle) &&
          (hold_until[port] < cycle)) begin
        pending_t item;
        item = pending[port].pop_front();
        mport_ras_done_valid[port] <= 1'b1;
        done_is_write[port] = item.write;
      end
    end
  end

  // Block table lookups
  always @(posedge clk) begin
    dcm_ras_lookup_valid <= 1'b0;
    if (ras_dcm_lookup_valid) begin
      repeat (3) @(posedge clk);
      dcm_ras_lookup_valid <= 1'b1;
      dcm_ras_lookup_entry <= table_model.exists(
          int'(ras_dcm_lookup_block)
      ) ? table_model[int'(ras_dcm_lookup_block)] : block_entry_t'('0);
    end
  end

  // Check one scrub read against the range in force when it was offered
  function automatic void observe_scrub_read(input int port, input longint mem_line,
                                             input int offered);
    longint key;
    int line;
    key = port_key(port, mem_line);
    scrub_reads_total++;
    if (!dpa_of_channel.exists(key)) begin
      fail($sformatf("scrub read of port %0d line %0h outside every assigned block", port,
                     mem_line));
      return;
    end
    line = dpa_of_channel[key];

    // Reads offered within the grace window were decided before the change
    if (offered <= scrub_change_cycle + SCRUB_GRACE) return;
    if (scrub_reads_after_change == 0) scrub_first_line = line;
    scrub_reads_after_change++;
    if ((line < scrub_low) || (line > scrub_high)) begin
      fail($sformatf("scrub read of device line %0d offered at cycle %0d, range %0d to %0d", line,
                     offered, scrub_low, scrub_high));
      return;
    end
    if (scrub_sweep_done) return;
    if (scrub_covered.exists(line)) begin
      fail($sformatf("scrub read device line %0d twice before covering %0d to %0d", line,
                     scrub_low, scrub_high));
    end
    scrub_covered[line] = 1;
    if (scrub_covered.size() == int'(scrub_high - scrub_low + 1)) scrub_sweep_done = 1'b1;
  endfunction

  // Map a line of a block to its channel and channel line by the channel interleave rules
  function automatic void interleave_map(input longint block, input longint offset,
                                         input longint ways, input longint granule,
                                         output int channel, output longint channel_line);
    longint block_bytes;
    longint group;
    longint member;
    longint granule_bytes;
    longint set_byte;
    longint set_granule;
    longint channel_byte;
    block_bytes = longint'(1) << BLOCK_SHIFT;
    group = block / longint'(NUM_MPORTS);
    member = block % longint'(NUM_MPORTS);
    granule_bytes = longint'(256) << granule;
    set_byte = (member % ways) * block_bytes + (offset << LINE_SHIFT);
    set_granule = set_byte / granule_bytes;
    channel = int'((member - member % ways) + set_granule % ways);
    channel_byte = group * block_bytes + (set_granule / ways) * granule_bytes +
        set_byte % granule_bytes;
    channel_line = channel_byte >> LINE_SHIFT;
  endfunction

  // Find the line of a block that a channel line holds, or -1 for a line of no such block
  function automatic longint interleave_unmap(input longint block, input longint channel,
                                              input longint channel_line, input longint ways,
                                              input longint granule);
    longint block_bytes;
    longint group;
    longint member;
    longint granule_bytes;
    longint channel_byte;
    longint group_byte;
    longint set_granule;
    longint set_byte;
    block_bytes = longint'(1) << BLOCK_SHIFT;
    group = block / longint'(NUM_MPORTS);
    member = block % longint'(NUM_MPORTS);
    granule_bytes = longint'(256) << granule;
    channel_byte = channel_line << LINE_SHIFT;
    if (channel_byte / block_bytes != group) return -1;
    if ((channel - channel % ways) != (member - member % ways)) return -1;
    group_byte = channel_byte % block_bytes;
    set_granule = (group_byte / granule_bytes) * ways + channel % ways;
    set_byte = set_granule * granule_bytes + group_byte % granule_bytes;
    if (set_byte / block_bytes != member % ways) return -1;
    return (set_byte % block_bytes) >> LINE_SHIFT;
  endfunction

  // Report a full block fault, printing only the first few
  function automatic void full_fail(input string message);
    full_shown++;
    if (full_shown <= 16) fail(message);
    else errors++;
  endfunction

  // Check one request of a full block sanitize against the interleave rules
  function automatic void observe_full_request(input int port, input bit write,
                                               input longint mem_line);
    longint offset;
    int channel;
    longint channel_line;
    if (!write) begin
      full_fail($sformatf("read of port %0d line %0h during sanitize", port, mem_line));
      return;
    end
    if (full_done_count != 0) begin
      full_fail($sformatf("write of port %0d line %0h after done", port, mem_line));
    end
    full_writes++;
    offset = interleave_unmap(full_block_index, longint'(port), mem_line, full_ways,
                              full_granule);
    if (offset < 0) begin
      full_fail($sformatf("write of port %0d line %0h outside block %0d", port, mem_line,
                          full_block_index));
      return;
    end

    // Map the line back to catch a fault of the reference mapping itself
    interleave_map(full_block_index, offset, full_ways, full_granule, channel, channel_line);
    if ((channel != port) || (channel_line != mem_line)) begin
      full_fail($sformatf("port %0d line %0h gives block line %0d, which maps to port %0d line %0h",
                          port, mem_line, offset, channel, channel_line));
      return;
    end
    if (line_written[offset]) begin
      full_fail($sformatf("block line %0d (port %0d line %0h) written twice", offset, port,
                          mem_line));
    end
    line_written[offset] = 1'b1;
  endfunction

  // Read the host uptime as a wall clock
  function automatic real wall_seconds();
    int file;
    real seconds;
    file = $fopen("/proc/uptime", "r");
    if (file == 0) return -1.0;
    if ($fscanf(file, "%f", seconds) != 1) seconds = -1.0;
    $fclose(file);
    return seconds;
  endfunction

  // Record every channel line of the assigned blocks
  task automatic map_assigned_blocks();
    dpa_of_channel.delete();
    foreach (table_model[block]) begin
      if (table_model[block].state != BLOCK_ASSIGNED) continue;
      for (int offset = 0; offset < BLOCK_LINES; offset++) begin
        channel_addr_t target;
        longint key;
        int line;
        line = block * BLOCK_LINES + offset;
        target = map_line(DPA_LINE_W'(line), table_model[block].ways, table_model[block].granule,
                          BLOCK_SHIFT, NUM_MPORTS);
        key = port_key(int'(target.mport), longint'(target.mem_line));
        if (dpa_of_channel.exists(key)) fail($sformatf("device line %0d maps onto another", line));
        dpa_of_channel[key] = line;
      end
    end
  endtask

  // Program a scrub range with the walker running
  task automatic set_scrub_range(input int low, input int high);
    @(negedge clk);
    csr_ras_scrub_start = DPA_LINE_W'(low);
    csr_ras_scrub_end = DPA_LINE_W'(high);
    scrub_low = low;
    scrub_high = high;
    scrub_change_cycle = cycle;
    scrub_sweep_done = 1'b0;
    scrub_covered.delete();
    scrub_reads_after_change = 0;
    scrub_first_line = -1;
  endtask

  // Wait until the walker has stepped to a line at or past a threshold
  task automatic wait_scrub_step(input int low, input int high, input int bound);
    int start;
    logic [DPA_LINE_W-1:0] last;
    start = cycle;
    last  = ras_csr_scrub_position;
    forever begin
      @(negedge clk);
      if ((ras_csr_scrub_position != last) && (int'(ras_csr_scrub_position) >= low) &&
          (int'(ras_csr_scrub_position) <= high))
        break;
      last = ras_csr_scrub_position;
      if (cycle - start > bound) begin
        fail($sformatf("scrub never stepped into lines %0d to %0d", low, high));
        return;
      end
    end

    // Let the walker settle into its interval wait
    repeat (4) @(negedge clk);
  endtask

  // Wait for the walker to read every line of the range once
  task automatic wait_scrub_sweep(input int bound);
    int start;
    start = cycle;
    while (!scrub_sweep_done && (cycle - start <= bound)) @(negedge clk);
    if (!scrub_sweep_done) begin
      fail($sformatf("scrub covered %0d of lines %0d to %0d in %0d cycles", scrub_covered.size(),
                     scrub_low, scrub_high, bound));
    end else begin
      $display("%0t: scrub covered lines %0d to %0d in %0d cycles", $time, scrub_low, scrub_high,
               cycle - start);
    end
  endtask

  // Sanitize one block within a cycle bound and compare its writes with map_line
  task automatic sanitize(input int block, input ways_e ways, input int granule,
                          input int bound);
    int start;
    written.delete();
    @(negedge clk);
    dcm_ras_sanitize_valid = 1'b1;
    dcm_ras_sanitize_block = BLOCK_IDX_W'(block);
    dcm_ras_sanitize_ways = ways;
    dcm_ras_sanitize_granule = GRANULE_W'(granule);
    while (!ras_dcm_sanitize_ready) @(negedge clk);
    @(negedge clk);
    dcm_ras_sanitize_valid = 1'b0;
    start = cycle;
    while (!ras_dcm_sanitize_done && (cycle - start <= bound)) @(negedge clk);
    if (!ras_dcm_sanitize_done) begin
      fail($sformatf("sanitize of block %0d not done within %0d cycles", block, bound));
      finish();
    end

    for (int offset = 0; offset < BLOCK_LINES; offset++) begin
      channel_addr_t target;
      longint key;
      target = map_line(
          DPA_LINE_W'(block * BLOCK_LINES + offset),
          ways,
          GRANULE_W'(granule),
          BLOCK_SHIFT,
          NUM_MPORTS
      );
      key = port_key(int'(target.mport), longint'(target.mem_line));
      if (!written.exists(key) || written[key] != 1) begin
        fail($sformatf("block %0d line %0d written %0d times", block, offset,
                       written.exists(key) ? written[key] : 0));
        break;
      end
      written.delete(key);
    end
    if (written.size() != 0) fail($sformatf("%0d stray sanitize writes", written.size()));
    $display("%0t: sanitized block %0d ways %0d granule %0d in %0d cycles (bound %0d)", $time,
             block, ways, granule, cycle - start, bound);
  endtask

  // Sanitize one block and check every write from the port side
  task automatic sanitize_full(input int block, input ways_e ways, input int granule,
                               input int bound);
    int start;
    int missing;
    int first_missing;
    longint progress;
    real wall_start;
    real wall_end;

    // Clear the line map and counters
    line_written = new[BLOCK_LINES];
    full_block_index = longint'(block);
    full_ways = (ways == WAYS_4) ? 4 : (ways == WAYS_2) ? 2 : 1;
    full_granule = longint'(granule);
    full_writes = 0;
    full_responses = 0;
    full_last_response = -1;
    full_done_count = 0;
    full_done_cycle = -1;
    full_shown = 0;

    $display("%0t: sanitizing block %0d, %0d lines of %0d B, %0d-way, granule %0d B", $time,
             block, BLOCK_LINES, 1 << LINE_SHIFT, full_ways, 256 << granule);
    $display("  ready low %0d per mille, completion latency %0d to %0d, bound %0d cycles",
             stall_permille, latency_min, latency_max, bound);

    // Hand the block over
    wall_start = wall_seconds();
    @(negedge clk);
    dcm_ras_sanitize_valid = 1'b1;
    dcm_ras_sanitize_block = BLOCK_IDX_W'(block);
    dcm_ras_sanitize_ways = ways;
    dcm_ras_sanitize_granule = GRANULE_W'(granule);
    while (!ras_dcm_sanitize_ready) @(negedge clk);
    @(negedge clk);
    dcm_ras_sanitize_valid = 1'b0;
    start = cycle;

    // Wait for done and show progress every 2^20 writes
    progress = longint'(1) << 20;
    while ((full_done_count == 0) && (cycle - start <= bound)) begin
      @(negedge clk);
      if (full_writes >= progress) begin
        $display("%0t: %0d lines written after %0d cycles", $time, full_writes, cycle - start);
        progress += longint'(1) << 20;
      end
    end
    wall_end = wall_seconds();
    if (full_done_count == 0) begin
      fail($sformatf("sanitize of block %0d not done within %0d cycles: %0d writes, %0d responses",
                     block, bound, full_writes, full_responses));
      finish();
    end

    // Watch for traffic after done
    repeat (256) @(negedge clk);
    if (full_done_count != 1) fail($sformatf("done held for %0d cycles", full_done_count));

    // Look for lines never written
    missing = 0;
    first_missing = -1;
    foreach (line_written[offset]) begin
      if (!line_written[offset]) begin
        if (missing == 0) first_missing = offset;
        missing++;
      end
    end
    if (missing != 0) begin
      fail($sformatf("%0d block lines never written, the first is line %0d", missing,
                     first_missing));
    end
    if (full_writes != longint'(BLOCK_LINES) || full_responses != longint'(BLOCK_LINES)) begin
      fail($sformatf("%0d writes and %0d responses for %0d lines", full_writes, full_responses,
                     BLOCK_LINES));
    end
    if (full_last_response >= full_done_cycle) begin
      fail($sformatf("done at cycle %0d, last write response at cycle %0d", full_done_cycle,
                     full_last_response));
    end

    $display("%0t: sanitized block %0d: %0d lines written once each, %0d cycles", $time, block,
             BLOCK_LINES - missing, full_done_cycle - start);
    $display("  last response at cycle %0d, done at cycle %0d, %0.3f lines a cycle",
             full_last_response - start, full_done_cycle - start,
             real'(full_writes) / real'(full_done_cycle - start));
    if ((wall_start < 0.0) || (wall_end < 0.0)) begin
      $display("  wall time not available");
    end else begin
      $display("  wall time %0.1f s, %0.0f cycles a second", wall_end - wall_start,
               real'(full_done_cycle - start) / (wall_end - wall_start));
    end
  endtask

  function automatic int lane_lines(input ways_e ways);
    return BLOCK_LINES >> ((ways == WAYS_4) ? 2 : (ways == WAYS_2) ? 1 : 0);
  endfunction

  // Allow each write a full grant wait and each window of writes the slowest completion
  function automatic int grant_bound(input ways_e ways);
    int lines;
    lines = lane_lines(ways);
    return lines * (grant_wait_max + 1) +
        (lines / SANITIZE_LIMIT + 1) * (latency_max + hold_max + SANITIZE_LIMIT) + 64;
  endfunction

  // Run one scrub range change
  task automatic scrub_case_run(input string name);
    int position;
    int reads_before;
    case (name)
      "start_above_position": begin
        $display("Scrubbing lines %0d to %0d", BLOCK_LINES + 16, 3 * BLOCK_LINES - 1);
        set_scrub_range(BLOCK_LINES + 16, 3 * BLOCK_LINES - 1);
        csr_ras_scrub_enable = 1'b1;
        wait_scrub_step(BLOCK_LINES + 40, BLOCK_LINES + 200, 20000);
        $display("%0t: moving the start above position %0d", $time, ras_csr_scrub_position);
        set_scrub_range(3 * BLOCK_LINES - 96, 3 * BLOCK_LINES + 95);
        wait_scrub_sweep(192 * 100);
      end

      "end_below_position": begin
        $display("Scrubbing lines %0d to %0d", 3 * BLOCK_LINES - 96, 3 * BLOCK_LINES + 95);
        set_scrub_range(3 * BLOCK_LINES - 96, 3 * BLOCK_LINES + 95);
        csr_ras_scrub_enable = 1'b1;
        wait_scrub_step(3 * BLOCK_LINES + 32, 3 * BLOCK_LINES + 95, 20000);
        $display("%0t: moving the end below position %0d", $time, ras_csr_scrub_position);
        set_scrub_range(2 * BLOCK_LINES + 600, 2 * BLOCK_LINES + 759);
        wait_scrub_sweep(160 * 100);
      end

      "end_below_start": begin
        $display("Scrubbing lines %0d to %0d", 2 * BLOCK_LINES + 600, 2 * BLOCK_LINES + 759);
        set_scrub_range(2 * BLOCK_LINES + 600, 2 * BLOCK_LINES + 759);
        csr_ras_scrub_enable = 1'b1;
        wait_scrub_step(2 * BLOCK_LINES + 640, 2 * BLOCK_LINES + 759, 20000);
        $display("%0t: moving the end below the start at position %0d", $time,
                 ras_csr_scrub_position);
        set_scrub_range(4 * BLOCK_LINES + 200, 4 * BLOCK_LINES + 100);
        repeat (4000) @(negedge clk);
        if (scrub_reads_after_change != 0) fail("scrub kept reading with the end below the start");

        $display("%0t: enabling the scrub again with the end below the start", $time);
        csr_ras_scrub_enable = 1'b0;
        repeat (100) @(negedge clk);
        set_scrub_range(4 * BLOCK_LINES + 200, 4 * BLOCK_LINES + 100);
        csr_ras_scrub_enable = 1'b1;
        repeat (4000) @(negedge clk);
        if (scrub_reads_after_change != 0) fail("scrub read with the end below the start");
      end

      // Reprogram with ENABLE clear while a slow read is still in flight
      "reenable_above", "reenable_inside": begin
        latency_min = 300;
        latency_max = 300;
        $display("Scrubbing lines %0d to %0d with reads taking %0d cycles", 2 * BLOCK_LINES,
                 2 * BLOCK_LINES + 255, latency_max);
        set_scrub_range(2 * BLOCK_LINES, 2 * BLOCK_LINES + 255);
        csr_ras_scrub_enable = 1'b1;
        wait_scrub_step(2 * BLOCK_LINES + 4, 2 * BLOCK_LINES + 255, 20000);
        reads_before = scrub_reads_total;
        while (scrub_reads_total == reads_before) @(negedge clk);
        position = int'(ras_csr_scrub_position);
        $display("%0t: clearing ENABLE with the read of line %0d in flight", $time, position);
        csr_ras_scrub_enable = 1'b0;
        repeat (20) @(negedge clk);
        if (name == "reenable_above") set_scrub_range(position + 64, position + 191);
        else set_scrub_range(position - 64, position + 63);
        csr_ras_scrub_enable = 1'b1;
        $display("%0t: enabled again on lines %0d to %0d", $time, scrub_low, scrub_high);
        wait_scrub_sweep(128 * 400);
        if (scrub_first_line != scrub_low) begin
          fail($sformatf("first read after enabling again was line %0d, first line is %0d",
                         scrub_first_line, scrub_low));
        end
      end

      default: fail({"unknown scrub case ", name});
    endcase
  endtask

  // Sanitize one block streaming, then again with random backpressure if asked
  task automatic run_full_block();
    int ways_number;
    int granule;
    int block;
    int stall;
    ways_e ways;
    int lanes;
    int stream_bound;
    int stall_bound;
    ways_number = 4;
    granule = 0;
    block = 6;
    stall = 0;
    void'($value$plusargs("ways=%d", ways_number));
    void'($value$plusargs("granule=%d", granule));
    void'($value$plusargs("block=%d", block));
    void'($value$plusargs("stall=%d", stall));
    case (ways_number)
      1: ways = WAYS_1;
      2: ways = WAYS_2;
      4: ways = WAYS_4;
      default: begin
        fail($sformatf("no interleave of %0d ways", ways_number));
        return;
      end
    endcase
    if ((granule < 0) || (granule > GRANULE_MAX)) begin
      fail($sformatf("no granule code %0d", granule));
      return;
    end
    full_block = 1'b1;
    lanes = lane_lines(ways);
    stream_bound = lanes + 64;
    stall_bound = (stall == 0) ? 0 : 2 * lanes + 8192;

    // Stop a hung run soon after the slowest sanitize should have ended
    watchdog_cycles = cycle + stream_bound + stall_bound + 4096;
    $display("Full block sanitize, block size %0d B, watchdog at cycle %0d",
             longint'(1) << BLOCK_SHIFT, watchdog_cycles);

    // Accept every write at once and complete it soon after
    ready_mode = READY_OPEN;
    stall_permille = 0;
    latency_min = 4;
    latency_max = 4;
    hold_permille = 0;
    sanitize_full(block, ways, granule, stream_bound);
    report_outstanding();

    // Drop ready at random and hold completions back now and then
    if (stall != 0) begin
      stall_permille = stall;
      latency_min = 1;
      latency_max = 40;
      hold_permille = 1;
      hold_max = 64;
      for (int port = 0; port < NUM_MPORTS; port++) writes_outstanding_max[port] = 0;
      sanitize_full(block, ways, granule, stall_bound);
      report_outstanding();
    end
  endtask

  task automatic report_outstanding();
    for (int port = 0; port < NUM_MPORTS; port++) begin
      $display("port %0d: at most %0d sanitize writes outstanding", port,
               writes_outstanding_max[port]);
    end
  endtask

  task automatic finish();
    if (errors == 0) begin
      $display("PASS slv_ras_stress_tb");
      $finish;
    end else begin
      $display("FAIL slv_ras_stress_tb: %0d errors", errors);
      $fatal(1, "%0d errors", errors);
    end
  endtask

  initial begin
    rst_n = 1'b0;
    csr_ras_scrub_enable = 1'b0;
    csr_ras_scrub_start = '0;
    csr_ras_scrub_end = '0;
    csr_ras_scrub_interval = '0;
    dcm_ras_sanitize_valid = 1'b0;
    dcm_ras_sanitize_block = '0;
    dcm_ras_sanitize_ways = WAYS_1;
    dcm_ras_sanitize_granule = '0;
    hport_ras_error_valid = '0;
    hport_ras_error = '0;
    trk_ras_error_valid = '0;
    trk_ras_error = '0;
    dbuf_ras_error_valid = 1'b0;
    dbuf_ras_error = '0;
    csr_ras_error_pop = 1'b0;
    mport_ras_ready = '0;
    mport_ras_done_valid = '0;
    mport_ras_done_error = '0;
    scrub_low = 0;
    scrub_high = -1;
    scrub_change_cycle = 0;
    scrub_sweep_done = 1'b0;
    scrub_reads_total = 0;
    for (int port = 0; port < NUM_MPORTS; port++) begin
      grant_wait[port] = 0;
      grant_target[port] = 0;
      hold_until[port] = -1;
      done_is_write[port] = 1'b0;
      writes_outstanding[port] = 0;
      writes_outstanding_max[port] = 0;
      offer_open[port] = 1'b0;
      offer_cycle[port] = 0;
    end

    // Assign blocks 1 to 3 at four ways and blocks 4 and 5 at two ways
    if (!$test$plusargs("full_block")) begin
      for (int block = 1; block <= 5; block++) begin
        table_model[block] = '{
            state: BLOCK_ASSIGNED,
            coherent: 1'b0,
            owners: 8'h01,
            ways: (block < 4) ? WAYS_4 : WAYS_2,
            granule: (block < 4) ? 3'd1 : 3'd0,
            unsanitized: 1'b0
        };
      end
      map_assigned_blocks();
    end

    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    if ($test$plusargs("grant")) begin
      ready_mode = READY_GRANT;
      grant_wait_max = GRANT_WAIT_MAX;
      latency_min = 1;
      latency_max = 80;
      hold_permille = 4;
      hold_max = 200;
      $display("Sanitizing with grants that wait for valid and long, bursty completions");
      sanitize(5, WAYS_1, 0, grant_bound(WAYS_1));
      sanitize(9, WAYS_2, 1, grant_bound(WAYS_2));
      sanitize(14, WAYS_4, 3, grant_bound(WAYS_4));
      sanitize(7, WAYS_1, 4, grant_bound(WAYS_1));
      report_outstanding();

      $display("Scrubbing block 2 while sanitizing blocks 12 and 6");
      csr_ras_scrub_interval = 16'd3;
      set_scrub_range(2 * BLOCK_LINES, 3 * BLOCK_LINES - 1);
      csr_ras_scrub_enable = 1'b1;
      fork
        begin
          sanitize(12, WAYS_4, 2, 400000);
          sanitize(6, WAYS_2, 4, 400000);
        end
        wait_scrub_sweep(800000);
      join
      csr_ras_scrub_enable = 1'b0;
      repeat (400) @(negedge clk);
    end else if ($test$plusargs("stream")) begin
      ready_mode = READY_OPEN;
      latency_min = 8;
      latency_max = 8;
      $display("Sanitizing with ready held high and a short fixed latency");
      sanitize(5, WAYS_1, 0, lane_lines(WAYS_1) + latency_max + 16);
      sanitize(9, WAYS_2, 1, lane_lines(WAYS_2) + latency_max + 16);
      sanitize(14, WAYS_4, 3, lane_lines(WAYS_4) + latency_max + 16);
    end else if ($test$plusargs("window")) begin
      ready_mode = READY_OPEN;
      latency_min = 120;
      latency_max = 240;
      hold_permille = 8;
      hold_max = 300;
      $display("Sanitizing with completions held back for hundreds of cycles");
      sanitize(5, WAYS_1, 0, grant_bound(WAYS_1));
      sanitize(14, WAYS_4, 3, grant_bound(WAYS_4));
      ready_mode = READY_GRANT;
      grant_wait_max = 2;
      sanitize(9, WAYS_2, 1, grant_bound(WAYS_2));
      report_outstanding();
      for (int port = 0; port < NUM_MPORTS; port++) begin
        if (writes_outstanding_max[port] == 0) fail($sformatf("port %0d saw no sanitize", port));
      end
    end else if ($test$plusargs("full_block")) begin
      run_full_block();
    end else if ($value$plusargs("scrub_case=%s", scrub_case)) begin
      ready_mode = READY_GRANT;
      grant_wait_max = 3;
      latency_min = 4;
      latency_max = 10;
      csr_ras_scrub_interval = 16'd40;
      scrub_case_run(scrub_case);
      $display("%0d scrub reads in all", scrub_reads_total);
      csr_ras_scrub_enable = 1'b0;
    end else begin
      fail("no test selected");
    end
    finish();
  end

endmodule
