// RAS smoke test

module slv_ras_smoke_tb;
  import slv_pkg::*;

  localparam int unsigned NUM_HOSTS = 8;
  localparam int unsigned NUM_PIPES = 2;
  localparam int unsigned NUM_MPORTS = 4;
  localparam int unsigned BLOCK_SHIFT = 16;
  localparam int unsigned BLOCK_LINES = 1 << (BLOCK_SHIFT - LINE_SHIFT);
  localparam int unsigned TABLE_BLOCKS = 2048;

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
  longint cycle = 0;

  // Memory model state
  typedef struct {
    bit write;
    longint mem_line;
    longint due;
  } pending_t;

  pending_t pending[NUM_MPORTS][$];
  int written[longint];
  int scrub_reads[longint];
  longint bad_line;
  int bad_port;
  block_entry_t table_model[int];
  int lookups = 0;
  int lookup_blocks[$];

  initial clk = 1'b0;
  always #5 clk = !clk;

  task automatic fail(input string message);
    errors++;
    $display("ERROR %0t: %s", $time, message);
  endtask

  function automatic longint port_key(input int port, input longint mem_line);
    return (longint'(port) << 40) | mem_line;
  endfunction

  // Memory ports with random back-pressure and latency
  always_ff @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    for (int port = 0; port < NUM_MPORTS; port++) begin
      mport_ras_ready[port] <= ($urandom_range(0, 3) != 0);
    end
  end

  always @(posedge clk) begin
    for (int port = 0; port < NUM_MPORTS; port++) begin
      mport_ras_done_valid[port] <= 1'b0;
      mport_ras_done_error[port] <= 1'b0;
      if (ras_mport_valid[port] && mport_ras_ready[port]) begin
        pending_t item;
        item.write = ras_mport_req[port].write;
        item.mem_line = longint'(ras_mport_req[port].mem_line);
        item.due = cycle + $urandom_range(5, 20);
        pending[port].push_back(item);
        if (item.write) written[port_key(port, item.mem_line)]++;
        else scrub_reads[port_key(port, item.mem_line)]++;
      end
      if ((pending[port].size() != 0) && (pending[port][0].due <= cycle)) begin
        pending_t item;
        item = pending[port].pop_front();
        mport_ras_done_valid[port] <= 1'b1;
        mport_ras_done_error[port] <= !item.write && (port == bad_port) &&
            (item.mem_line == bad_line);
      end
    end
  end

  // Block table lookups
  always @(posedge clk) begin
    dcm_ras_lookup_valid <= 1'b0;
    if (ras_dcm_lookup_valid) begin
      lookups++;
      lookup_blocks.push_back(int'(ras_dcm_lookup_block));
      repeat (3) @(posedge clk);
      dcm_ras_lookup_valid <= 1'b1;
      dcm_ras_lookup_entry <= table_model.exists(
          int'(ras_dcm_lookup_block)
      ) ? table_model[int'(ras_dcm_lookup_block)] : block_entry_t'('0);
    end
  end

  // Sanitize one block and compare its writes with map_line over every line of the block
  task automatic sanitize(input int block, input ways_e ways, input int granule);
    int timeout;
    written.delete();
    @(negedge clk);
    dcm_ras_sanitize_valid = 1'b1;
    dcm_ras_sanitize_block = BLOCK_IDX_W'(block);
    dcm_ras_sanitize_ways = ways;
    dcm_ras_sanitize_granule = GRANULE_W'(granule);
    while (!ras_dcm_sanitize_ready) @(negedge clk);
    @(negedge clk);
    dcm_ras_sanitize_valid = 1'b0;
    timeout = 0;
    while (!ras_dcm_sanitize_done && timeout < 20000) begin
      @(negedge clk);
      timeout++;
    end
    if (!ras_dcm_sanitize_done) begin
      fail($sformatf("sanitize of block %0d never finished", block));
      return;
    end
    for (int port = 0; port < NUM_MPORTS; port++) begin
      foreach (pending[port][index]) begin
        if (pending[port][index].write) fail("sanitize done with writes outstanding");
      end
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
        fail($sformatf("block %0d line %0d not written exactly once", block, offset));
        break;
      end
      written.delete(key);
    end
    if (written.size() != 0) fail($sformatf("%0d stray sanitize writes", written.size()));
    $display("%0t: sanitized block %0d ways %0d granule %0d", $time, block, ways, granule);
  endtask

  // Pop and compare one record
  task automatic expect_record(input error_record_t expected);
    @(negedge clk);
    if (!ras_csr_error_valid) begin
      fail("error queue empty");
      return;
    end
    if (ras_csr_error !== expected) begin
      fail($sformatf("record %h, expected %h", ras_csr_error, expected));
    end
    csr_ras_error_pop = 1'b1;
    @(negedge clk);
    csr_ras_error_pop = 1'b0;
  endtask

  function automatic error_record_t record(input error_code_e code, input int host, input int tag);
    error_record_t value;
    value = '0;
    value.code = code;
    value.host = HOST_W'(host);
    value.tag = TAG_W'(tag);
    return value;
  endfunction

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
    bad_port = -1;
    bad_line = -1;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    $display("Pushing records from every source in one cycle");
    @(negedge clk);
    for (int host = 0; host < NUM_HOSTS; host++) begin
      hport_ras_error_valid[host] = (host % 2 == 0);
      hport_ras_error[host] = record(ERR_PROTOCOL, host, 10 + host);
    end
    trk_ras_error_valid = '1;
    trk_ras_error[0] = record(ERR_WRITE, 1, 40);
    trk_ras_error[1] = record(ERR_WRITE, 2, 41);
    dbuf_ras_error_valid = 1'b1;
    dbuf_ras_error = record(ERR_POISON_READ, 3, 50);
    @(negedge clk);
    hport_ras_error_valid = '0;
    trk_ras_error_valid   = '0;
    dbuf_ras_error_valid  = 1'b0;
    if (ras_csr_error_count != 7) fail($sformatf("count %0d, expected 7", ras_csr_error_count));
    for (int host = 0; host < NUM_HOSTS; host += 2)
    expect_record(record(ERR_PROTOCOL, host, 10 + host));
    expect_record(record(ERR_WRITE, 1, 40));
    expect_record(record(ERR_WRITE, 2, 41));
    expect_record(record(ERR_POISON_READ, 3, 50));

    $display("Overfilling the queue");
    for (int round = 0; round < 2; round++) begin
      @(negedge clk);
      hport_ras_error_valid = '1;
      for (int host = 0; host < NUM_HOSTS; host++) begin
        hport_ras_error[host] = record(ERR_PROTOCOL, host, round * 8 + host);
      end
      trk_ras_error_valid = '1;
    end
    @(negedge clk);
    hport_ras_error_valid = '0;
    trk_ras_error_valid   = '0;
    if (ras_csr_error_count != 16) fail("queue should be full");
    if (ras_csr_error_overflow != 4) begin
      fail($sformatf("overflow %0d, expected 4", ras_csr_error_overflow));
    end
    for (int index = 0; index < 16; index++) begin
      error_record_t expected;
      if (index < 8) expected = record(ERR_PROTOCOL, index, index);
      else if (index < 10) expected = record(ERR_WRITE, index - 7, 39 + index - 7);
      else expected = record(ERR_PROTOCOL, index - 10, 8 + index - 10);
      expect_record(expected);
    end
    if (ras_csr_error_valid) fail("queue should be empty");

    // The 4 KB granule at four ways runs alone so that its result is reported on its own
    if ($test$plusargs("granule4")) begin
      $display("Sanitizing at four ways and 4 KB");
      sanitize(14, WAYS_4, 4);
      sanitize(6, WAYS_2, 4);
      if (errors == 0) $display("PASS slv_ras_smoke_tb");
      else $display("FAIL slv_ras_smoke_tb: %0d errors", errors);
      $finish;
    end

    $display("Sanitizing under every interleave");
    sanitize(5, WAYS_1, 0);
    sanitize(9, WAYS_2, 1);
    sanitize(14, WAYS_4, 3);
    sanitize(2, WAYS_4, 0);
    sanitize(7, WAYS_1, 4);

    $display("Scrubbing blocks 2 to 3 while sanitizing block 12");
    table_model[2] = '{
        state: BLOCK_ASSIGNED,
        coherent: 1'b0,
        owners: 8'h01,
        ways: WAYS_4,
        granule: 3'd1,
        unsanitized: 1'b0
    };
    table_model[3] = '{
        state: BLOCK_FREE,
        coherent: 1'b0,
        owners: 8'h00,
        ways: WAYS_4,
        granule: 3'd1,
        unsanitized: 1'b0
    };
    begin
      channel_addr_t target;
      target   = map_line(DPA_LINE_W'(2 * BLOCK_LINES + 77), WAYS_4, 3'd1, BLOCK_SHIFT, NUM_MPORTS);
      bad_port = int'(target.mport);
      bad_line = longint'(target.mem_line);
    end
    scrub_reads.delete();
    csr_ras_scrub_start = DPA_LINE_W'(2 * BLOCK_LINES);
    csr_ras_scrub_end = DPA_LINE_W'(4 * BLOCK_LINES - 1);
    csr_ras_scrub_interval = 16'd2;
    csr_ras_scrub_enable = 1'b1;
    fork
      sanitize(12, WAYS_4, 2);
      begin
        int timeout;
        timeout = 0;
        while (timeout < 200000 && scrub_reads.size() < BLOCK_LINES) begin
          @(negedge clk);
          timeout++;
        end
      end
    join
    repeat (100) @(negedge clk);
    csr_ras_scrub_enable = 1'b0;
    repeat (40) @(negedge clk);
    for (int offset = 0; offset < BLOCK_LINES; offset++) begin
      channel_addr_t target;
      target =
          map_line(DPA_LINE_W'(2 * BLOCK_LINES + offset), WAYS_4, 3'd1, BLOCK_SHIFT, NUM_MPORTS);
      if (!scrub_reads.exists(port_key(int'(target.mport), longint'(target.mem_line)))) begin
        fail($sformatf("scrub missed block 2 line %0d", offset));
        break;
      end
      scrub_reads.delete(port_key(int'(target.mport), longint'(target.mem_line)));
    end
    if (scrub_reads.size() != 0)
      fail($sformatf("%0d scrub reads outside block 2", scrub_reads.size()));
    if (lookups < 2) fail("scrub should look up blocks 2 and 3");
    begin
      error_record_t expected;
      expected = '0;
      expected.code = ERR_SCRUB;
      expected.mport = MPORT_W'(bad_port);
      expected.mem_line = MEM_LINE_W'(bad_line);
      if (ras_csr_error_count < 1) fail("scrub error not recorded");
      else expect_record(expected);
      while (ras_csr_error_valid) begin
        if (ras_csr_error !== expected) fail("unexpected record after the scrub error");
        expect_record(expected);
      end
    end

    // Walk from the last four lines of the table into the four lines past it
    $display("Scrubbing across the end of the block table");
    table_model[TABLE_BLOCKS-1] = '{
        state: BLOCK_ASSIGNED,
        coherent: 1'b0,
        owners: 8'h04,
        ways: WAYS_1,
        granule: 3'd0,
        unsanitized: 1'b0
    };
    table_model[0] = '{
        state: BLOCK_ASSIGNED,
        coherent: 1'b0,
        owners: 8'h04,
        ways: WAYS_1,
        granule: 3'd0,
        unsanitized: 1'b0
    };
    bad_port = -1;
    bad_line = -1;
    scrub_reads.delete();
    lookup_blocks.delete();
    csr_ras_scrub_start = DPA_LINE_W'(TABLE_BLOCKS * BLOCK_LINES - 4);
    csr_ras_scrub_end = DPA_LINE_W'(TABLE_BLOCKS * BLOCK_LINES + 3);
    csr_ras_scrub_interval = 16'd2;
    @(negedge clk);
    csr_ras_scrub_enable = 1'b1;
    begin
      int timeout;
      int passes;
      timeout = 0;
      passes  = 0;
      while (timeout < 20000 && passes < 3) begin
        @(negedge clk);
        timeout++;
        passes = 3;
        for (int offset = BLOCK_LINES - 4; offset < BLOCK_LINES; offset++) begin
          channel_addr_t target;
          longint key;
          target = map_line(
              DPA_LINE_W'((TABLE_BLOCKS - 1) * BLOCK_LINES + offset),
              WAYS_1,
              3'd0,
              BLOCK_SHIFT,
              NUM_MPORTS
          );
          key = port_key(int'(target.mport), longint'(target.mem_line));
          if (!scrub_reads.exists(key)) passes = 0;
          else if (scrub_reads[key] < passes) passes = scrub_reads[key];
        end
      end
      if (passes < 3) fail("scrub did not pass the last table lines three times");
    end
    csr_ras_scrub_enable = 1'b0;
    repeat (40) @(negedge clk);
    for (int offset = BLOCK_LINES - 4; offset < BLOCK_LINES; offset++) begin
      channel_addr_t target;
      target = map_line(
          DPA_LINE_W'((TABLE_BLOCKS - 1) * BLOCK_LINES + offset),
          WAYS_1,
          3'd0,
          BLOCK_SHIFT,
          NUM_MPORTS
      );
      scrub_reads.delete(port_key(int'(target.mport), longint'(target.mem_line)));
    end
    if (scrub_reads.size() != 0)
      fail($sformatf("%0d scrub reads of lines past the block table", scrub_reads.size()));
    foreach (lookup_blocks[index]) begin
      if (lookup_blocks[index] != TABLE_BLOCKS - 1) begin
        fail($sformatf(
             "lookup of block %0d while scrubbing the end of the table", lookup_blocks[index]));
      end
    end
    if (lookup_blocks.size() == 0) fail("scrub did not look up the last block");
    if (ras_csr_error_valid) fail("scrub past the table logged a record");

    if (errors == 0) $display("PASS slv_ras_smoke_tb");
    else $display("FAIL slv_ras_smoke_tb: %0d errors", errors);
    $finish;
  end

  initial begin
    #20000000;
    $display("FAIL slv_ras_smoke_tb: timeout");
    $finish;
  end

endmodule
