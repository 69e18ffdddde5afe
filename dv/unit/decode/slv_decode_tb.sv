// Address decode unit testbench

module slv_decode_tb;
  import slv_pkg::*;

  localparam int unsigned NUM_HOSTS = 2;
  localparam int unsigned NUM_MPORTS = 4;
  localparam int unsigned BLOCK_SHIFT = 16;
  localparam int unsigned BLOCK_LINES_SHIFT = BLOCK_SHIFT - LINE_SHIFT;
  localparam longint BLOCK_LINES = longint'(1) << BLOCK_LINES_SHIFT;
  localparam longint GROUP_LINES = longint'(NUM_MPORTS) * BLOCK_LINES;
  localparam int unsigned LATENCY = 2;

  typedef struct {
    int unsigned            cycle;
    logic [HOST_W-1:0]      host;
    logic                   rwd;
    logic [TAG_W-1:0]       tag;
    op_e                    op;
    logic [SLOT_IDX_W-1:0]  slot;
    logic                   generation;
    status_e                status;
    logic                   mapped;
    logic                   coherent;
    logic [BLOCK_IDX_W-1:0] block;
    longint                 dpa_line;
    int unsigned            mport;
    longint                 mem_line;
  } expected_t;

  logic clk;
  logic rst_n;
  logic qos_dec_valid;
  pipe_req_t qos_dec_req;
  range_t [NUM_HOSTS-1:0][RANGES_PER_HOST-1:0] csr_dec_range;
  logic dec_dcm_bt_ren;
  logic [BLOCK_IDX_W-1:0] dec_dcm_bt_addr;
  block_entry_t dcm_dec_bt_entry;
  logic dcm_dec_generation;
  logic dec_trk_valid;
  trk_req_t dec_trk_req;
  logic [1:0] dec_dcm_gen_busy;

  slv_decode #(
      .NUM_HOSTS  (NUM_HOSTS),
      .NUM_MPORTS (NUM_MPORTS),
      .BLOCK_SHIFT(BLOCK_SHIFT)
  ) u_decode (
      .clk               (clk),
      .rst_n             (rst_n),
      .qos_dec_valid     (qos_dec_valid),
      .qos_dec_req       (qos_dec_req),
      .csr_dec_range     (csr_dec_range),
      .dec_dcm_bt_ren    (dec_dcm_bt_ren),
      .dec_dcm_bt_addr   (dec_dcm_bt_addr),
      .dcm_dec_bt_entry  (dcm_dec_bt_entry),
      .dcm_dec_generation(dcm_dec_generation),
      .dec_trk_valid     (dec_trk_valid),
      .dec_trk_req       (dec_trk_req),
      .dec_dcm_gen_busy  (dec_dcm_gen_busy)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Block table with one cycle of read latency
  block_entry_t block_table[NUM_BLOCKS];

  always @(posedge clk) begin
    if (dec_dcm_bt_ren) begin
      dcm_dec_bt_entry <= block_table[dec_dcm_bt_addr];
    end
  end

  // Reference mapping, written from the interleave rule
  // Each set of W blocks of a group of NUM_MPORTS blocks is striped over W channels at the
  // granule, and every channel keeps one block's worth of the group.
  function automatic void model_channel(input longint dpa_line, input ways_e ways,
                                        input logic [GRANULE_W-1:0] granule,
                                        output int unsigned mport, output longint mem_line);
    longint block;
    longint offset;
    longint group;
    longint index_in_group;
    longint ways_count;
    longint set_index;
    longint position;
    longint granule_lines;
    longint set_offset;
    longint granule_number;
    block = dpa_line / BLOCK_LINES;
    offset = dpa_line % BLOCK_LINES;
    group = block / longint'(NUM_MPORTS);
    index_in_group = block % longint'(NUM_MPORTS);
    ways_count = (ways == WAYS_4) ? 4 : (ways == WAYS_2) ? 2 : 1;
    set_index = index_in_group / ways_count;
    position = index_in_group % ways_count;
    granule_lines = 4 * (longint'(1) << granule);
    set_offset = position * BLOCK_LINES + offset;
    granule_number = set_offset / granule_lines;
    mport = int'(set_index * ways_count + granule_number % ways_count);
    mem_line = group * BLOCK_LINES + (granule_number / ways_count) * granule_lines
               + set_offset % granule_lines;
  endfunction

  // Reference hash, an XOR fold of the device line
  function automatic logic [LINE_HASH_W-1:0] model_hash(input longint dpa_line);
    logic [LINE_HASH_W-1:0] hash;
    hash = '0;
    for (int unsigned bit_index = 0; bit_index < DPA_LINE_W; bit_index++) begin
      hash[bit_index%LINE_HASH_W] ^= dpa_line[bit_index];
    end
    return hash;
  endfunction

  // Reference decode of one request
  function automatic expected_t model_decode(input pipe_req_t req, input logic generation);
    expected_t result;
    longint hpa_block;
    block_entry_t entry;
    logic allowed_state;
    result = '{
        cycle: 0,
        host: '0,
        rwd: 1'b0,
        tag: '0,
        op: OP_BAD,
        slot: '0,
        generation: 1'b0,
        status: STATUS_OK,
        mapped: 1'b0,
        coherent: 1'b0,
        block: '0,
        dpa_line: 0,
        mport: 0,
        mem_line: 0
    };
    result.host = req.host;
    result.rwd = req.rwd;
    result.tag = req.tag;
    result.op = req.op;
    result.slot = req.slot;
    result.generation = generation;
    hpa_block = longint'(req.hpa_line) >> BLOCK_LINES_SHIFT;
    result.mapped = 1'b0;
    for (int range = 0; range < RANGES_PER_HOST; range++) begin
      range_t candidate;
      candidate = csr_dec_range[req.host][range];
      if (!result.mapped && candidate.enable && hpa_block >= longint'(candidate.hpa_base)
          && hpa_block <= longint'(candidate.hpa_limit)) begin
        result.mapped = 1'b1;
        result.block = BLOCK_IDX_W'(longint'(candidate.dpa_base) + hpa_block
                                    - longint'(candidate.hpa_base));
      end
    end
    entry = block_table[result.block];
    result.coherent = entry.coherent;
    result.dpa_line = longint'(result.block) * BLOCK_LINES + longint'(req.hpa_line) % BLOCK_LINES;
    model_channel(result.dpa_line, entry.ways, entry.granule, result.mport, result.mem_line);
    allowed_state = (entry.state == BLOCK_ASSIGNED)
                    || (entry.state == BLOCK_REVOKING && req.op == OP_WRBACK);
    if (req.op == OP_BAD) begin
      result.status = STATUS_OPCODE_ERR;
    end else if (!result.mapped) begin
      result.status = STATUS_DECODE_ERR;
    end else if (!entry.owners[req.host] || !allowed_state
                 || (req.op == OP_WRNC && entry.coherent)) begin
      result.status = STATUS_ACCESS_ERR;
    end else begin
      result.status = STATUS_OK;
    end
    return result;
  endfunction

  // Scoreboard
  expected_t expected_queue[$];
  int unsigned cycle;
  int unsigned errors;
  int unsigned checked;
  int unsigned mapping_checked;
  logic record_channels;
  bit channel_seen[NUM_MPORTS][longint];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && dec_trk_valid) begin
      expected_t expected;
      if (expected_queue.size() == 0) begin
        $display("FAIL: result with tag %0d and nothing outstanding", dec_trk_req.tag);
        errors = errors + 1;
      end else begin
        expected = expected_queue.pop_front();
        check_result(expected);
      end
    end
  end

  task automatic report(input string what, input expected_t expected);
    errors = errors + 1;
    if (errors <= 20) begin
      $display("FAIL: tag %0d host %0d op %s: %s", expected.tag, expected.host, expected.op.name(),
               what);
    end
  endtask

  task automatic check_result(input expected_t expected);
    checked = checked + 1;
    if (cycle != expected.cycle + LATENCY) begin
      report($sformatf("result at cycle %0d, expected %0d", cycle, expected.cycle + LATENCY),
             expected);
    end
    if (dec_trk_req.host != expected.host || dec_trk_req.rwd != expected.rwd
        || dec_trk_req.tag != expected.tag || dec_trk_req.op != expected.op
        || dec_trk_req.slot != expected.slot
        || dec_trk_req.generation != expected.generation) begin
      report("request fields changed", expected);
    end
    if (dec_trk_req.status != expected.status) begin
      report($sformatf("status %s, expected %s", dec_trk_req.status.name(), expected.status.name()),
             expected);
    end
    if (expected.mapped) begin
      if (dec_trk_req.block != expected.block
          || longint'(dec_trk_req.dpa_line) != expected.dpa_line) begin
        report($sformatf(
               "block %0d line %0h, expected block %0d line %0h",
               dec_trk_req.block,
               dec_trk_req.dpa_line,
               expected.block,
               expected.dpa_line
               ), expected);
      end
      if (dec_trk_req.coherent != expected.coherent) begin
        report("coherent bit differs", expected);
      end
      if (int'(dec_trk_req.mport) != int'(expected.mport)
          || longint'(dec_trk_req.mem_line) != expected.mem_line) begin
        report($sformatf(
               "line %0h to port %0d line %0h, expected port %0d line %0h",
               expected.dpa_line,
               dec_trk_req.mport,
               dec_trk_req.mem_line,
               expected.mport,
               expected.mem_line
               ), expected);
      end
      if (dec_trk_req.line_hash != model_hash(expected.dpa_line)) begin
        report("line hash differs", expected);
      end
      mapping_checked = mapping_checked + 1;
      if (record_channels) begin
        if (channel_seen[dec_trk_req.mport].exists(longint'(dec_trk_req.mem_line))) begin
          report($sformatf(
                 "port %0d line %0h reached twice", dec_trk_req.mport, dec_trk_req.mem_line),
                 expected);
        end
        channel_seen[dec_trk_req.mport][longint'(dec_trk_req.mem_line)] = 1'b1;
      end
    end
  endtask

  // Drive one request for a cycle
  task automatic send(input logic [HOST_W-1:0] host, input op_e op, input longint hpa_line,
                      input logic [TAG_W-1:0] tag);
    pipe_req_t req;
    expected_t expected;
    logic generation;
    req = '0;
    req.host = host;
    req.rwd = (op == OP_WRNC || op == OP_WRBACK);
    req.tag = tag;
    req.op = op;
    req.hpa_line = HPA_LINE_W'(hpa_line);
    req.slot = SLOT_IDX_W'($urandom);
    generation = 1'($urandom);
    @(negedge clk);
    qos_dec_valid = 1'b1;
    qos_dec_req = req;
    dcm_dec_generation = generation;
    expected = model_decode(req, generation);
    expected.cycle = cycle;
    expected_queue.push_back(expected);
  endtask

  task automatic idle(input int unsigned cycles);
    for (int unsigned count = 0; count < cycles; count++) begin
      @(negedge clk);
      qos_dec_valid = 1'b0;
      qos_dec_req = pipe_req_t'($urandom);
      dcm_dec_generation = 1'($urandom);
    end
  endtask

  task automatic drain();
    idle(LATENCY + 2);
    if (expected_queue.size() != 0) begin
      $display("FAIL: %0d requests never left decode", expected_queue.size());
      errors = errors + 1;
      expected_queue.delete();
    end
  endtask

  // Program one range
  task automatic set_range(input int unsigned host, input int unsigned range, input logic enable,
                           input longint hpa_base, input longint hpa_limit, input int dpa_base);
    csr_dec_range[host][range].enable = enable;
    csr_dec_range[host][range].hpa_base = HPA_BLOCK_W'(hpa_base);
    csr_dec_range[host][range].hpa_limit = HPA_BLOCK_W'(hpa_limit);
    csr_dec_range[host][range].dpa_base = BLOCK_IDX_W'(dpa_base);
  endtask

  function automatic block_entry_t make_entry(input block_state_e state, input logic coherent,
                                              input logic [MAX_HOSTS-1:0] owners, input ways_e ways,
                                              input logic [GRANULE_W-1:0] granule);
    block_entry_t entry;
    entry = '0;
    entry.state = state;
    entry.coherent = coherent;
    entry.owners = owners;
    entry.ways = ways;
    entry.granule = granule;
    return entry;
  endfunction

  // Enumerate every line of one group per interleave mode
  localparam longint MAP_HPA_BASE = 64'h0_0012_3456;
  localparam longint MAP_DPA_BASE = 64;
  localparam longint MAP_BLOCKS = 16 * longint'(NUM_MPORTS);

  task automatic test_map();
    int mode;
    $display("map: %0d lines per group, block shift %0d", GROUP_LINES, BLOCK_SHIFT);
    set_range(0, 2, 1'b1, MAP_HPA_BASE, MAP_HPA_BASE + MAP_BLOCKS - 1, int'(MAP_DPA_BASE));
    mode = 0;
    for (int ways = 0; ways < 3; ways++) begin
      for (int granule = 0; granule <= int'(GRANULE_MAX); granule++) begin
        int unsigned group;
        int unsigned errors_before;
        group = int'(MAP_DPA_BASE) / NUM_MPORTS + mode;
        for (int unsigned index = 0; index < NUM_MPORTS; index++) begin
          block_table[group*NUM_MPORTS+index] =
              make_entry(BLOCK_ASSIGNED, 1'b0, 8'b0000_0001, ways_e'(ways), GRANULE_W'(granule));
        end
        foreach (channel_seen[port]) channel_seen[port].delete();
        record_channels = 1'b1;
        errors_before   = errors;

        // Send the group in order, then check every channel window is full
        for (longint line = 0; line < GROUP_LINES; line++) begin
          longint hpa_line;
          hpa_line = (MAP_HPA_BASE + longint'(group * NUM_MPORTS) - MAP_DPA_BASE) * BLOCK_LINES
                     + line;
          send(0, (line % 3 == 0) ? OP_WRNC : OP_RDNC, hpa_line, TAG_W'(line));
        end
        drain();
        record_channels = 1'b0;
        for (int unsigned port = 0; port < NUM_MPORTS; port++) begin
          longint low;
          longint mem_line;
          low = longint'(group) * BLOCK_LINES;
          if (longint'(channel_seen[port].size()) != BLOCK_LINES) begin
            $display("FAIL: ways code %0d granule %0d: port %0d holds %0d lines, expected %0d",
                     ways, granule, port, channel_seen[port].size(), BLOCK_LINES);
            errors = errors + 1;
          end
          if (channel_seen[port].first(mem_line) != 0) begin
            do begin
              if (mem_line < low || mem_line >= low + BLOCK_LINES) begin
                $display("FAIL: ways code %0d granule %0d: port %0d line %0h outside the group",
                         ways, granule, port, mem_line);
                errors = errors + 1;
                break;
              end
            end while (channel_seen[port].next(
                mem_line
            ));
          end
        end
        $display("map: ways code %0d granule %0d on group %0d: %s", ways, granule, group,
                 (errors == errors_before) ? "bijective and matches the model" : "FAILED");
        mode++;
      end
    end
  endtask

  // Refusal precedence, one directed case at a time
  localparam longint HOST0_BASE = 64'h0_0000_1000;
  localparam int HOST0_DPA = 8;

  task automatic expect_case(input string name, input logic [HOST_W-1:0] host, input op_e op,
                             input longint hpa_block, input status_e status);
    expected_t   expected;
    int unsigned errors_before;
    errors_before = errors;
    expected = model_decode(
        '{
            host: host,
            rwd: 1'b0,
            tag: '0,
            op: op,
            hpa_line: HPA_LINE_W'(hpa_block * BLOCK_LINES + 5),
            slot: '0
        },
        1'b0
    );
    if (expected.status != status) begin
      $display("FAIL: case %s: reference model gives %s, table says %s", name,
               expected.status.name(), status.name());
      errors = errors + 1;
    end
    send(host, op, hpa_block * BLOCK_LINES + 5, 7'h55);
    drain();
    $display("refuse: %-34s %-18s %s", name, status.name(),
             (errors == errors_before) ? "ok" : "FAILED");
  endtask

  task automatic test_refuse();
    $display("refuse: directed cases in precedence order");
    set_range(0, 1, 1'b1, HOST0_BASE, HOST0_BASE + 7, HOST0_DPA);
    set_range(0, 3, 1'b0, HOST0_BASE + 100, HOST0_BASE + 107, HOST0_DPA + 8);
    set_range(1, 0, 1'b1, HOST0_BASE + 200, HOST0_BASE + 201, HOST0_DPA);
    for (int block = 0; block < 16; block++) begin
      block_table[HOST0_DPA+block] = make_entry(BLOCK_ASSIGNED, 1'b0, 8'b0000_0001, WAYS_1, 0);
    end
    block_table[HOST0_DPA+1] = make_entry(BLOCK_FREE, 1'b0, 8'b0000_0001, WAYS_1, 0);
    block_table[HOST0_DPA+2] = make_entry(BLOCK_ASSIGNED, 1'b0, 8'b0000_0010, WAYS_1, 0);
    block_table[HOST0_DPA+3] = make_entry(BLOCK_ASSIGNED, 1'b1, 8'b0000_0011, WAYS_1, 0);
    block_table[HOST0_DPA+4] = make_entry(BLOCK_REVOKING, 1'b0, 8'b0000_0001, WAYS_1, 0);
    block_table[HOST0_DPA+5] = make_entry(BLOCK_SANITIZING, 1'b0, 8'b0000_0001, WAYS_1, 0);
    block_table[HOST0_DPA+6] = make_entry(BLOCK_REVOKING, 1'b1, 8'b0000_0010, WAYS_1, 0);

    expect_case("bad opcode outside every range", 0, OP_BAD, HOST0_BASE + 50, STATUS_OPCODE_ERR);
    expect_case("bad opcode on a free block", 0, OP_BAD, HOST0_BASE + 1, STATUS_OPCODE_ERR);
    expect_case("bad opcode on an owned block", 0, OP_BAD, HOST0_BASE, STATUS_OPCODE_ERR);
    expect_case("read outside every range", 0, OP_RDNC, HOST0_BASE + 50, STATUS_DECODE_ERR);
    expect_case("read below the base", 0, OP_RDS, HOST0_BASE - 1, STATUS_DECODE_ERR);
    expect_case("read above the limit", 0, OP_RDE, HOST0_BASE + 8, STATUS_DECODE_ERR);
    expect_case("read in a disabled range", 0, OP_RDNC, HOST0_BASE + 100, STATUS_DECODE_ERR);
    expect_case("read through another host's range", 1, OP_RDNC, HOST0_BASE, STATUS_DECODE_ERR);
    expect_case("read at the base", 0, OP_RDNC, HOST0_BASE, STATUS_OK);
    expect_case("read at the limit", 0, OP_RDNC, HOST0_BASE + 7, STATUS_OK);
    expect_case("read of a free block", 0, OP_RDNC, HOST0_BASE + 1, STATUS_ACCESS_ERR);
    expect_case("read of another owner's block", 0, OP_RDS, HOST0_BASE + 2, STATUS_ACCESS_ERR);
    expect_case("host 1 read past its limit", 1, OP_RDS, HOST0_BASE + 202, STATUS_DECODE_ERR);
    expect_case("host 1 read of a block not its own", 1, OP_RDS, HOST0_BASE + 200,
                STATUS_ACCESS_ERR);
    expect_case("WrNC to a coherent block", 0, OP_WRNC, HOST0_BASE + 3, STATUS_ACCESS_ERR);
    expect_case("WrBack to a coherent block", 0, OP_WRBACK, HOST0_BASE + 3, STATUS_OK);
    expect_case("RdE of a coherent block", 0, OP_RDE, HOST0_BASE + 3, STATUS_OK);
    expect_case("WrNC to a private block", 0, OP_WRNC, HOST0_BASE, STATUS_OK);
    expect_case("WrBack by an owner while revoking", 0, OP_WRBACK, HOST0_BASE + 4, STATUS_OK);
    expect_case("read while revoking", 0, OP_RDNC, HOST0_BASE + 4, STATUS_ACCESS_ERR);
    expect_case("WrNC while revoking", 0, OP_WRNC, HOST0_BASE + 4, STATUS_ACCESS_ERR);
    expect_case("WrBack by a non-owner while revoking", 0, OP_WRBACK, HOST0_BASE + 6,
                STATUS_ACCESS_ERR);
    expect_case("WrBack while sanitizing", 0, OP_WRBACK, HOST0_BASE + 5, STATUS_ACCESS_ERR);
    expect_case("read while sanitizing", 0, OP_RDE, HOST0_BASE + 5, STATUS_ACCESS_ERR);
  endtask

  // Random traffic against random ranges and block entries
  task automatic test_random(input int unsigned count);
    op_e ops[6] = '{OP_RDNC, OP_RDS, OP_RDE, OP_WRNC, OP_WRBACK, OP_BAD};
    int unsigned errors_before;
    $display("random: %0d requests over random ranges and block states", count);
    errors_before = errors;

    // Give each host four disjoint ranges in its own HPA region
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      for (int unsigned range = 0; range < RANGES_PER_HOST; range++) begin
        longint base;
        longint limit;
        logic   enable;
        base = longint'(host) * 64'h1_0000_0000 + longint'(range) * 64'h100_0000
               + longint'($urandom_range(0, 1000));
        limit = base + longint'($urandom_range(0, 300));
        enable = ($urandom_range(0, 7) != 0);
        set_range(host, range, enable, base, limit, $urandom_range(0, NUM_BLOCKS - 1));
      end
    end

    // Make half of the blocks assigned
    for (int unsigned block = 0; block < NUM_BLOCKS; block++) begin
      block_state_e state;
      ways_e ways;
      logic [GRANULE_W-1:0] granule;
      state = ($urandom_range(0, 1) == 0) ? BLOCK_ASSIGNED : block_state_e'($urandom_range(0, 3));
      ways = ways_e'($urandom_range(0, 2));
      granule = GRANULE_W'($urandom_range(0, GRANULE_MAX));
      block_table[block] = make_entry(state, 1'($urandom), MAX_HOSTS'($urandom), ways, granule);
    end

    // Aim most requests near or inside a range, some anywhere
    for (int unsigned index = 0; index < count; index++) begin
      int unsigned host;
      int unsigned range_host;
      range_t target;
      longint hpa_block;
      host = $urandom_range(0, NUM_HOSTS - 1);
      range_host = ($urandom_range(0, 3) == 0) ? $urandom_range(0, NUM_HOSTS - 1) : host;
      target = csr_dec_range[range_host][$urandom_range(0, RANGES_PER_HOST-1)];
      if ($urandom_range(0, 9) == 0) begin
        hpa_block = longint'({$urandom, $urandom}) & ((longint'(1) << HPA_BLOCK_W) - 1);
      end else begin
        hpa_block = longint'(target.hpa_base) + longint'($urandom_range(0, 310)) - 5;
      end
      send(HOST_W'(host), ops[$urandom_range(0, 5)],
           hpa_block * BLOCK_LINES + longint'($urandom_range(0, 32'(BLOCK_LINES - 1))),
           TAG_W'(index));
      if ($urandom_range(0, 7) == 0) begin
        idle($urandom_range(1, 3));
      end
    end
    drain();
    $display("random: %s",
             (errors == errors_before) ? "every result matches the reference" : "FAILED");
  endtask

  // Run the selected test
  initial begin
    string test;
    int unsigned count;
    if (!$value$plusargs("test=%s", test)) test = "all";
    if (!$value$plusargs("count=%d", count)) count = 20000;
    errors = 0;
    checked = 0;
    mapping_checked = 0;
    record_channels = 1'b0;
    cycle = 0;
    csr_dec_range = '0;
    foreach (block_table[block]) block_table[block] = '0;
    qos_dec_valid = 1'b0;
    qos_dec_req = '0;
    dcm_dec_generation = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    $display("reset released, running %s", test);

    if (test == "map" || test == "all") test_map();
    if (test == "refuse" || test == "all") test_refuse();
    if (test == "random" || test == "all") test_random(count);
    idle(2);

    if (checked == 0) begin
      $display("FAIL: no result was checked");
      errors = errors + 1;
    end
    $display("%0d results checked, %0d with a mapping, %0d errors", checked, mapping_checked,
             errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
