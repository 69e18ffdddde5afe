// Top-level tests of the registers

class slv_tb_regs_tests extends slv_tb_qos_edge_tests;

  function new(virtual slv_tb_ctrl_if vif, int num_hosts, int num_mports, int block_shift);
    super.new(vif, num_hosts, num_mports, block_shift);
  endfunction

  typedef enum int {
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_WO,
    ACCESS_W1C,
    ACCESS_RP
  } access_e;

  typedef struct {
    bit [APB_ADDR_W-1:0] addr;
    string name;
    access_e access;
    bit [31:0] reset;
    bit [31:0] mask;
  } reg_info_t;

  reg_info_t registers[$];

  task run_test(string name);
    case (name)
      "regs_readback": test_regs_readback();
      "regs_cmd_queue": test_regs_cmd_queue();
      "regs_event_overflow": test_regs_event_overflow();
      "regs_irq": test_regs_irq();
      "port_reset_register_traffic": test_port_reset_register_traffic();
      default: super.run_test(name);
    endcase
  endtask

  function void add_register(bit [APB_ADDR_W-1:0] addr, string name, access_e access,
                             bit [31:0] reset, bit [31:0] mask);
    reg_info_t info;
    info = '{addr: addr, name: name, access: access, reset: reset, mask: mask};
    registers.push_back(info);
  endfunction

  // Register map of the build, with reset values and implemented bits
  function void build_register_table();
    int entries;
    int tracker_half;
    registers.delete();
    entries = (num_hosts >= 8) ? 256 : 64;
    tracker_half = entries / 2;
    add_register('h000, "ID", ACCESS_RO, 32'h534C_5601, '1);
    add_register('h004, "PARAM_PORTS", ACCESS_RO,
                 {8'(RANGES_PER_HOST), 8'd2, 8'(num_mports), 8'(num_hosts)}, '1);
    add_register('h008, "PARAM_POOLS", ACCESS_RO, {16'(entries), 16'(entries)}, '1);
    add_register('h00C, "PARAM_BLOCKS", ACCESS_RO, {8'd0, 8'(block_shift), 16'(NUM_BLOCKS)}, '1);
    add_register('h010, "STATUS", ACCESS_RO, 32'h1, 32'h3);
    add_register('h020, "IRQ_STATUS", ACCESS_W1C, 32'h0, 32'h1F);
    add_register('h024, "IRQ_ENABLE", ACCESS_RW, 32'h0, 32'h1F);
    add_register('h040, "CMD", ACCESS_WO, 32'h0, 32'h0);
    add_register('h044, "CMD_COUNT", ACCESS_RO, 32'h0, 32'h7);
    add_register('h048, "EVENT", ACCESS_RP, 32'h0, '1);
    add_register('h04C, "EVENT_COUNT", ACCESS_RO, 32'h0, 32'h1F);
    add_register('h050, "EVENT_OVERFLOW", ACCESS_RO, 32'h0, 32'hFFFF);
    add_register('h054, "ERROR_LO", ACCESS_RO, 32'h0, '1);
    add_register('h058, "ERROR_HI", ACCESS_RP, 32'h0, 32'hF7FF_3003);
    add_register('h05C, "ERROR_COUNT", ACCESS_RO, 32'h0, 32'h1F);
    add_register('h060, "ERROR_OVERFLOW", ACCESS_RO, 32'h0, 32'hFFFF);
    add_register('h080, "PORT_RESET", ACCESS_RW, 32'h0, 32'((1 << num_hosts) - 1));
    add_register('h084, "PORT_RESET_ACTIVE", ACCESS_RO, 32'h0, 32'((1 << num_hosts) - 1));
    add_register('h0A0, "SCRUB_CTRL", ACCESS_RW, 32'h0, 32'h1);
    add_register('h0A4, "SCRUB_INTERVAL", ACCESS_RW, 32'h0, 32'hFFFF);
    add_register('h0A8, "SCRUB_START_LO", ACCESS_RW, 32'h0, '1);
    add_register('h0AC, "SCRUB_START_HI", ACCESS_RW, 32'h0, 32'h1);
    add_register('h0B0, "SCRUB_END_LO", ACCESS_RW, 32'h0, '1);
    add_register('h0B4, "SCRUB_END_HI", ACCESS_RW, 32'h0, 32'h1);
    add_register('h0B8, "SCRUB_POSITION_LO", ACCESS_RO, 32'h0, '1);
    add_register('h0BC, "SCRUB_POSITION_HI", ACCESS_RO, 32'h0, 32'h1);
    add_register('h0C0, "LOAD_THRESHOLD0", ACCESS_RW, 32'(tracker_half / 4), 32'h1FF);
    add_register('h0C4, "LOAD_THRESHOLD1", ACCESS_RW, 32'(tracker_half / 2), 32'h1FF);
    add_register('h0C8, "LOAD_THRESHOLD2", ACCESS_RW, 32'(tracker_half * 3 / 4), 32'h1FF);
    add_register('h100, "RANGE_HPA_BASE_LO", ACCESS_RW, 32'h0, '1);
    add_register('h104, "RANGE_HPA_BASE_HI", ACCESS_RW, 32'h0, 32'hF);
    add_register('h108, "RANGE_HPA_LIMIT_LO", ACCESS_RW, 32'h0, '1);
    add_register('h10C, "RANGE_HPA_LIMIT_HI", ACCESS_RW, 32'h0, 32'hF);
    add_register('h110, "RANGE_DPA_BASE", ACCESS_RW, 32'h0, 32'h7FF);
    add_register('h114, "RANGE_ENABLE", ACCESS_RW, 32'h0, 32'h1);
    add_register('h118, "RANGE_SELECT", ACCESS_RW, 32'h0, 32'h703);
    add_register('h11C, "RANGE_COMMIT", ACCESS_RW, 32'h0, 32'hF);
    for (int host = 0; host < num_hosts; host++) begin
      bit [APB_ADDR_W-1:0] base;
      base = REG_QOS_BASE + APB_ADDR_W'(host) * QOS_HOST_STRIDE;
      add_register(base + QOS_WEIGHT, $sformatf("QOS_WEIGHT of host %0d", host), ACCESS_RW, 32'h1,
                   32'hFF);
      add_register(base + QOS_RATE, $sformatf("QOS_RATE of host %0d", host), ACCESS_RW, 32'h0,
                   32'hFFFF);
      add_register(base + QOS_BURST, $sformatf("QOS_BURST of host %0d", host), ACCESS_RW, 32'd16,
                   32'hFFFF);
      add_register(base + QOS_MIN, $sformatf("QOS_MIN of host %0d", host), ACCESS_RW, 32'h0,
                   32'hFFFF);
      base = REG_PORT_ERR_BASE + APB_ADDR_W'(host) * PORT_ERR_HOST_STRIDE;
      add_register(base + PORT_ERR_COUNT0, $sformatf("PORT_ERR_COUNT0 of host %0d", host),
                   ACCESS_W1C, 32'h0, '1);
      add_register(base + PORT_ERR_COUNT1, $sformatf("PORT_ERR_COUNT1 of host %0d", host),
                   ACCESS_W1C, 32'h0, 32'hFFFF);
      for (int index = 0; index < RANGES_PER_HOST; index++) begin
        bit [APB_ADDR_W-1:0] view;
        string suffix;
        view = REG_RANGE_VIEW_BASE + APB_ADDR_W'(host) * RANGE_VIEW_HOST_STRIDE
               + APB_ADDR_W'(index) * RANGE_VIEW_STRIDE;
        suffix = $sformatf(" of range %0d of host %0d", index, host);
        add_register(view + RANGE_VIEW_HPA_BASE_LO, {"HPA_BASE_LO", suffix}, ACCESS_RO, 0, '1);
        add_register(view + RANGE_VIEW_HPA_BASE_HI, {"HPA_BASE_HI", suffix}, ACCESS_RO, 0, 32'hF);
        add_register(view + RANGE_VIEW_HPA_LIMIT_LO, {"HPA_LIMIT_LO", suffix}, ACCESS_RO, 0, '1);
        add_register(view + RANGE_VIEW_HPA_LIMIT_HI, {"HPA_LIMIT_HI", suffix}, ACCESS_RO, 0,
                     32'hF);
        add_register(view + RANGE_VIEW_DPA_BASE, {"DPA_BASE", suffix}, ACCESS_RO, 0, 32'h7FF);
        add_register(view + RANGE_VIEW_ENABLE, {"ENABLE", suffix}, ACCESS_RO, 0, 32'h1);
      end
    end
  endfunction

  function bit is_register(bit [APB_ADDR_W-1:0] addr);
    foreach (registers[i]) if (registers[i].addr == addr) return 1'b1;
    return 1'b0;
  endfunction

  // One APB transfer whose pslverr is an expected result rather than a failure
  task raw_read(input bit [APB_ADDR_W-1:0] addr, output bit [31:0] data, output bit error);
    apb.read(addr, data, error);
  endtask

  task raw_write(input bit [APB_ADDR_W-1:0] addr, input bit [31:0] data, output bit error);
    apb.write(addr, data, error);
  endtask

  task expect_read(input bit [APB_ADDR_W-1:0] addr, input bit [31:0] expected, input string what);
    bit [31:0] word;
    reg_read(addr, word);
    model.bump("register values checked");
    if (word != expected)
      model.error($sformatf("%0s (0x%03h) reads 0x%08h, expected 0x%08h", what, addr, word,
                            expected));
  endtask

  // Every register written and read back, reserved bits, and addresses that hold no register
  task test_regs_readback();
    bit [31:0] patterns[$];
    bit [31:0] word;
    bit error;
    bit [APB_ADDR_W-1:0] holes[$];
    bit [APB_ADDR_W-1:0] unaligned[$];
    required = '{"register values checked", "illegal addresses checked",
                 "read-only writes checked"};
    min_transactions = 0;
    wait_init();
    repeat (20) @(posedge vif.clk);
    build_register_table();
    $display("cycle %0d: %0d registers in the map of this build", cycle, registers.size());

    // Reset values
    foreach (registers[i]) begin
      if (registers[i].access == ACCESS_WO) begin
        expect_read(registers[i].addr, 32'h0, {registers[i].name, " after reset, write-only"});
      end else begin
        expect_read(registers[i].addr, registers[i].reset, {registers[i].name, " after reset"});
      end
    end

    // Write patterns to read-write registers, unimplemented bits read zero
    patterns = '{32'hFFFF_FFFF, 32'h0000_0000, 32'hA5A5_A5A5, 32'h5A5A_5A5A, rng.next(), rng.next()};
    foreach (registers[i]) begin
      reg_info_t info;
      info = registers[i];
      if (info.access != ACCESS_RW) continue;
      if (info.addr == REG_RANGE_COMMIT || info.addr == REG_PORT_RESET) continue;
      if ((info.addr & 16'hF0F) == (REG_QOS_BASE + QOS_MIN)) continue;
      foreach (patterns[p]) begin
        reg_write(info.addr, patterns[p]);
        expect_read(info.addr, patterns[p] & info.mask, {info.name, " after a write"});
      end
      reg_write(info.addr, info.reset);
      expect_read(info.addr, info.reset, {info.name, " restored"});
    end

    // QOS_MIN with settings whose sum fits every pool
    for (int host = 0; host < num_hosts; host++) begin
      bit [APB_ADDR_W-1:0] addr;
      addr = REG_QOS_BASE + APB_ADDR_W'(host) * QOS_HOST_STRIDE + QOS_MIN;
      reg_write(addr, 32'hFFFF_0000 | 32'((host + 1) << 8) | 32'(host + 2));
      expect_read(addr, 32'((host + 1) << 8) | 32'(host + 2),
                  $sformatf("QOS_MIN of host %0d after a write", host));
    end
    for (int host = 0; host < num_hosts; host++) begin
      bit [APB_ADDR_W-1:0] addr;
      addr = REG_QOS_BASE + APB_ADDR_W'(host) * QOS_HOST_STRIDE + QOS_MIN;
      reg_write(addr, 32'h0);
      expect_read(addr, 32'h0, $sformatf("QOS_MIN of host %0d restored", host));
    end

    // Hold every port in reset with PORT_RESET
    reg_write(REG_PORT_RESET, 32'hFFFF_FFFF);
    expect_read(REG_PORT_RESET, 32'((1 << num_hosts) - 1), "PORT_RESET after a write");
    repeat (8) @(posedge vif.clk);
    expect_read(REG_PORT_RESET_ACTIVE, 32'((1 << num_hosts) - 1), "PORT_RESET_ACTIVE during the resets");
    reg_write(REG_PORT_RESET, 32'h0);
    expect_read(REG_PORT_RESET, 32'h0, "PORT_RESET cleared");
    begin
      longint started;
      started = cycle;
      do begin
        reg_read(REG_PORT_RESET_ACTIVE, word);
        if (cycle - started > 20_000) begin
          model.error("PORT_RESET_ACTIVE still set 20000 cycles after PORT_RESET was cleared");
          break;
        end
      end while (word != 0);
    end

    // RANGE_COMMIT reads the result of the last commit
    begin
      int result;
      set_range(0, 0, 1'b1, 'h10, 'h10, 100, result);
      set_range(0, 1, 1'b1, 'h10, 'h10, 200, result);
      expect_read(REG_RANGE_COMMIT, 32'(RANGE_HPA_OVERLAP), "RANGE_COMMIT after an HPA overlap");
      set_range(0, 1, 1'b0, 0, 0, 0, result);
      expect_read(REG_RANGE_COMMIT, 32'(RANGE_ACCEPTED), "RANGE_COMMIT after an accepted commit");
    end

    // Read-only registers ignore writes without an error
    drain_events();
    foreach (registers[i]) begin
      reg_info_t info;
      bit [31:0] old_value;
      info = registers[i];
      if (info.access != ACCESS_RO && info.access != ACCESS_RP) continue;
      if (info.addr == 'h0B8 || info.addr == 'h0BC) continue;
      if (info.access == ACCESS_RO) reg_read(info.addr, old_value);
      else old_value = 32'h0;
      raw_write(info.addr, 32'hFFFF_FFFF, error);
      model.bump("read-only writes checked");
      if (error) model.error($sformatf("write to read-only %0s (0x%03h) answered with pslverr",
                                       info.name, info.addr));
      expect_read(info.addr, old_value, {info.name, " after a write to it"});
    end

    // Write-only CMD reads zero
    expect_read(REG_CMD, 32'h0, "CMD");

    // Addresses that hold no register, and unaligned addresses
    holes = '{'h014, 'h018, 'h01C, 'h028, 'h02C, 'h030, 'h03C, 'h064, 'h068, 'h07C, 'h088, 'h08C,
              'h09C, 'h0CC, 'h0D0, 'h0FC, 'h120, 'h180, 'h1FC, 'h418, 'h41C, 'h47C, 'h800,
              'h1000, 'h4000, 'h8000, 'hFFFC};
    for (int host = num_hosts; host <= MAX_HOSTS; host++) begin
      holes.push_back(REG_QOS_BASE + APB_ADDR_W'(host) * QOS_HOST_STRIDE);
      holes.push_back(REG_QOS_BASE + APB_ADDR_W'(host) * QOS_HOST_STRIDE + QOS_MIN);
      holes.push_back(REG_PORT_ERR_BASE + APB_ADDR_W'(host) * PORT_ERR_HOST_STRIDE);
      holes.push_back(REG_PORT_ERR_BASE + APB_ADDR_W'(host) * PORT_ERR_HOST_STRIDE + 4);
      holes.push_back(REG_RANGE_VIEW_BASE + APB_ADDR_W'(host) * RANGE_VIEW_HOST_STRIDE);
      holes.push_back(REG_RANGE_VIEW_BASE + APB_ADDR_W'(host) * RANGE_VIEW_HOST_STRIDE
                      + RANGE_VIEW_ENABLE);
    end
    unaligned = '{'h001, 'h002, 'h003, 'h0C1, 'h0C2, 'h0C3, 'h201, 'h203, 'h206, 'h11D, 'h0A2};
    foreach (holes[i]) check_illegal(holes[i], "no register");
    foreach (unaligned[i]) check_illegal(unaligned[i], "unaligned");

    // Clear the protocol error counters with nothing counted
    for (int host = 0; host < num_hosts; host++) begin
      bit [APB_ADDR_W-1:0] base;
      base = REG_PORT_ERR_BASE + APB_ADDR_W'(host) * PORT_ERR_HOST_STRIDE;
      reg_write(base + PORT_ERR_COUNT0, 32'hFFFF_FFFF);
      reg_write(base + PORT_ERR_COUNT1, 32'hFFFF_FFFF);
      expect_read(base + PORT_ERR_COUNT0, 32'h0, $sformatf("PORT_ERR_COUNT0 of host %0d cleared", host));
      expect_read(base + PORT_ERR_COUNT1, 32'h0, $sformatf("PORT_ERR_COUNT1 of host %0d cleared", host));
    end
    check_port_counters();
    check_logs();
  endtask

  // Duplicate tags on REQ and RWD counted in their bytes, and cleared byte by byte
  task check_port_counters();
    slv_model_txn first;
    slv_model_txn copy;
    bit [APB_ADDR_W-1:0] base;
    for (int channel = 0; channel < 2; channel++) begin
      stop_responses(0);
      first = host_ctl[0].send(channel[0], channel[0] ? RWD_WRNC : REQ_RDNC,
                               HPA_LINE_W'(line_addr('h10, 1)), rng.line());
      first.want_tag = 5 + channel;
      wait_issued(first);
      copy = host_ctl[0].send(channel[0], channel[0] ? RWD_WRNC : REQ_RDNC,
                              HPA_LINE_W'(line_addr('h10, 2)), rng.line());
      copy.want_tag = 5 + channel;
      copy.dup = 1'b1;
      wait_issued(copy);
      host_ctl[0].ndr_ready_percent = -1;
      host_ctl[0].drs_ready_percent = -1;
      wait_txn(first, 5_000);
    end
    repeat (20) @(posedge vif.clk);
    base = REG_PORT_ERR_BASE;
    expect_read(base + PORT_ERR_COUNT0, 32'h0000_0101,
                "PORT_ERR_COUNT0 of host 0 after a duplicate tag on REQ and one on RWD");
    expect_read(base + PORT_ERR_COUNT1, 32'h0, "PORT_ERR_COUNT1 of host 0");
    for (int host = 1; host < num_hosts; host++)
      expect_read(REG_PORT_ERR_BASE + APB_ADDR_W'(host) * PORT_ERR_HOST_STRIDE, 32'h0,
                  $sformatf("PORT_ERR_COUNT0 of host %0d", host));
    reg_write(base + PORT_ERR_COUNT0, 32'h0);
    expect_read(base + PORT_ERR_COUNT0, 32'h0000_0101, "PORT_ERR_COUNT0 after writing zero");
    reg_write(base + PORT_ERR_COUNT0, 32'h0000_8000);
    expect_read(base + PORT_ERR_COUNT0, 32'h0000_0001, "PORT_ERR_COUNT0 after clearing its RWD byte");
    reg_write(base + PORT_ERR_COUNT0, 32'h0000_0001);
    expect_read(base + PORT_ERR_COUNT0, 32'h0, "PORT_ERR_COUNT0 after clearing its REQ byte");
  endtask

  task wait_issued(input slv_model_txn txn);
    longint started;
    started = cycle;
    while (!txn.issued) begin
      @(posedge vif.clk);
      if (cycle - started > 5_000) fail_now($sformatf("%0s was never sent", txn.describe()));
    end
  endtask

  // pslverr on read and write, read data zero, and the write changes nothing
  task check_illegal(input bit [APB_ADDR_W-1:0] addr, input string what);
    bit [31:0] word;
    bit [31:0] old_value;
    bit [31:0] after;
    bit error;
    bit [APB_ADDR_W-1:0] aligned;
    aligned = addr & ~APB_ADDR_W'(3);
    if (is_register(aligned)) reg_read(aligned, old_value);
    raw_read(addr, word, error);
    model.bump("illegal addresses checked");
    if (!error || word != 0)
      model.error($sformatf("read of 0x%04h (%0s) gave pslverr %0d and data 0x%08h, expected pslverr 1 and zero",
                            addr, what, error, word));
    raw_write(addr, 32'hFFFF_FFFF, error);
    if (!error)
      model.error($sformatf("write to 0x%04h (%0s) completed without pslverr", addr, what));
    if (is_register(aligned)) begin
      reg_read(aligned, after);
      if (after != old_value)
        model.error($sformatf("write to 0x%04h (%0s) changed 0x%04h from 0x%08h to 0x%08h", addr,
                              what, aligned, old_value, after));
    end
  endtask

  // Pop the event log without the checks of fm_command, returning the words in order
  task pop_events(output bit [31:0] words[$]);
    bit [31:0] word;
    words.delete();
    forever begin
      reg_read(REG_EVENT, word);
      if (!word[31]) break;
      words.push_back(word);
    end
  endtask

  // Result events compare without their host field, which a command does not set
  localparam bit [31:0] EVENT_HOST_BITS = 32'h0700_0000;

  function bit [31:0] result_event(int result, int block);
    return {1'b1, 4'(EVT_CMD_RESULT), 3'd0, 9'd0, 4'(result), 11'(block)};
  endfunction

  function bit same_event(bit [31:0] seen, bit [31:0] expected);
    return (seen & ~EVENT_HOST_BITS) == expected;
  endfunction

  // Four commands wait behind the running one, and a fifth is refused
  task test_regs_cmd_queue();
    bit [31:0] word;
    bit [31:0] words[$];
    bit [31:0] expected[$];
    int blocks[$];
    longint started;
    dcm_cmd_t command;
    int result;
    slv_model_txn txn;
    required = '{"register values checked", "command results checked", "directed checks"};
    min_transactions = 2;
    wait_init();
    set_range(0, 0, 1'b1, hpa_block(0, 0), hpa_block(0, 0) + 7, 40, result);

    // A first ADD sanitizes its block and keeps the manager busy
    for (int index = 0; index < 6; index++) blocks.push_back(40 + index);
    for (int index = 0; index < 5; index++) begin
      command = '{opcode: CMD_ADD, block: BLOCK_IDX_W'(blocks[index]), owners: 8'b1,
                  coherent: 1'b0, ways: WAYS_1, granule: '0};
      expected.push_back(result_event(int'(model.cmd_issue(command)), blocks[index]));
      reg_write(REG_CMD, cmd_word(3'(CMD_ADD), 11'(blocks[index]), 8'b1, 1'b0, 2'(WAYS_1), 3'd0));
    end
    expect_read(REG_CMD_COUNT, 32'd4, "CMD_COUNT with four commands behind a running one");
    reg_read(REG_STATUS, word);
    model.bump("directed checks");
    if (!word[STATUS_DCM_BUSY]) model.error("STATUS.DCM_BUSY clear while a command runs");

    // The sixth is refused with its own result event and takes no place
    reg_write(REG_CMD, cmd_word(3'(CMD_ADD), 11'(blocks[5]), 8'b1, 1'b0, 2'(WAYS_1), 3'd0));
    expect_read(REG_CMD_COUNT, 32'd4, "CMD_COUNT after a write to the full queue");
    pop_events(words);
    model.bump("directed checks");
    if (words.size() != 1 || !same_event(words[0], result_event(CMD_RESULT_QUEUE_FULL, blocks[5])))
      model.error($sformatf("after a write to the full queue the log holds %0d events, first 0x%08h, expected one QUEUE_FULL event 0x%08h",
                            words.size(), words.size() > 0 ? words[0] : 0,
                            result_event(CMD_RESULT_QUEUE_FULL, blocks[5])));

    // The five run in order, each ending with one result
    started = cycle;
    while (expected.size() > 0) begin
      repeat (16) @(posedge vif.clk);
      pop_events(words);
      foreach (words[i]) begin
        model.bump("directed checks");
        if (expected.size() == 0) begin
          model.error($sformatf("event 0x%08h after every command had its result", words[i]));
          continue;
        end
        if (!same_event(words[i], expected[0]))
          model.error($sformatf("result event 0x%08h, expected 0x%08h", words[i], expected[0]));
        model.cmd_result(cmd_result_e'((words[i] >> 11) & 'hF), int'(words[i] & 'h7FF));
        void'(expected.pop_front());
      end
      if (cycle - started > 2_000_000) begin
        model.error($sformatf("%0d commands without a result", expected.size()));
        break;
      end
    end
    expect_read(REG_CMD_COUNT, 32'd0, "CMD_COUNT after every command ran");
    reg_read(REG_STATUS, word);
    model.bump("directed checks");
    if (word[STATUS_DCM_BUSY]) model.error("STATUS.DCM_BUSY set with no command left");

    // The refused block was not added, the others were
    do_request(0, 1'b0, REQ_RDNC, line_addr(hpa_block(0, 0) + 4, 3), '0, txn);
    expect_data(txn, '0, "read of a block added from the queue");
    do_request(0, 1'b0, REQ_RDNC, line_addr(hpa_block(0, 0) + 5, 3), '0, txn);
    expect_status(txn, STATUS_ACCESS_ERR, "read of the block whose ADD was refused");
    check_logs();
  endtask

  // The event log of 16 fills, counts what it drops, and keeps the oldest
  task test_regs_event_overflow();
    bit [31:0] word;
    bit [31:0] words[$];
    bit [31:0] expected[$];
    int result;
    int total;
    required = '{"register values checked", "directed checks"};
    min_transactions = 0;
    wait_init();
    add_block(first_block, 8'b1);
    drain_events();
    expect_read(REG_EVENT_COUNT, 32'd0, "EVENT_COUNT after draining");

    // Refused commands end at once and change nothing. Each is written once the manager is
    // idle, so that the queue plays no part here.
    total = 24;
    for (int index = 0; index < total; index++) begin
      longint started;
      int block;
      bit [2:0] opcode;
      block = first_block + (index % 3);
      opcode = (index % 3 == 0) ? 3'(CMD_ADD) : 3'd6;
      started = cycle;
      do begin
        reg_read(REG_STATUS, word);
        if (cycle - started > 20_000) fail_now("capacity manager stayed busy");
      end while (word[STATUS_DCM_BUSY]);
      expect_read(REG_CMD_COUNT, 32'd0, "CMD_COUNT with the manager idle");
      reg_write(REG_CMD, cmd_word(opcode, 11'(block), 8'b1, 1'b0, 2'(WAYS_1), 3'd0));
      expected.push_back(result_event((index % 3 == 0) ? int'(CMD_ERR_NOT_FREE)
                                                      : int'(CMD_ERR_BAD_OPCODE), block));
    end
    repeat (200) @(posedge vif.clk);
    expect_read(REG_CMD_COUNT, 32'd0, "CMD_COUNT after the refused commands");
    expect_read(REG_EVENT_COUNT, 32'd16, "EVENT_COUNT with a full log");
    expect_read(REG_EVENT_OVERFLOW, 32'(total - 16), "EVENT_OVERFLOW");
    reg_read(REG_IRQ_STATUS, word);
    model.bump("directed checks");
    if (!word[IRQ_EVENT]) model.error("IRQ_STATUS.EVENT clear with a full event log");

    // The oldest 16 remain, in order
    pop_events(words);
    model.bump("directed checks");
    if (words.size() != 16) model.error($sformatf("%0d events popped from a full log, expected 16", words.size()));
    foreach (words[i]) begin
      if (i < expected.size() && !same_event(words[i], expected[i]))
        model.error($sformatf("event %0d reads 0x%08h, expected 0x%08h", i, words[i], expected[i]));
    end
    expect_read(REG_EVENT, 32'h0, "EVENT of an empty log");
    expect_read(REG_EVENT_COUNT, 32'd0, "EVENT_COUNT after popping");
    expect_read(REG_EVENT_OVERFLOW, 32'(total - 16), "EVENT_OVERFLOW after popping");

    // The log takes events again
    fm_command(CMD_ADD, first_block, 8'b1, 1'b0, WAYS_1, 0, result);
    model.bump("directed checks");
    if (result != CMD_ERR_NOT_FREE) model.error($sformatf("ADD of an assigned block gave %0d", result));

    // The run dropped events on purpose, so the event count check of check_logs does not apply
    drain_events();
    drain_records();
    expect_read(REG_ERROR_COUNT, 32'd0, "ERROR_COUNT");
  endtask

  // irq follows the enabled status bits one cycle later
  task check_irq(input string what);
    bit [31:0] status;
    bit [31:0] enable;
    reg_read(REG_IRQ_STATUS, status);
    reg_read(REG_IRQ_ENABLE, enable);
    repeat (2) @(posedge vif.clk);
    model.bump("directed checks");
    if (vif.irq !== |(status[4:0] & enable[4:0]))
      model.error($sformatf("%0s: irq is %0b with IRQ_STATUS 0x%0h and IRQ_ENABLE 0x%0h", what,
                            vif.irq, status, enable));
  endtask

  task expect_status_bits(input bit [4:0] expected, input string what);
    bit [31:0] word;
    reg_read(REG_IRQ_STATUS, word);
    model.bump("directed checks");
    if (word[4:0] != expected)
      model.error($sformatf("%0s: IRQ_STATUS reads 0x%0h, expected 0x%0h", what, word[4:0], expected));
  endtask

  // Each interrupt source, its enable and its clear
  task test_regs_irq();
    bit [31:0] word;
    int result;
    int port;
    longint channel_addr;
    slv_model_txn txn;
    required = '{"directed checks", "poisoned reads checked"};
    min_transactions = 1;
    wait_init();
    expect_status_bits(5'h0, "after reset");
    check_irq("after reset");
    set_range(0, 0, 1'b1, hpa_block(0, 0), hpa_block(0, 0), first_block, result);

    // CMD_DONE and EVENT from a command, masked
    add_block(first_block, 8'b1);
    reg_read(REG_IRQ_STATUS, word);
    model.bump("directed checks");
    if (!word[IRQ_CMD_DONE]) model.error("IRQ_STATUS.CMD_DONE clear after a command");
    check_irq("CMD_DONE set, nothing enabled");
    model.bump("directed checks");
    if (vif.irq !== 1'b0) model.error("irq high with IRQ_ENABLE zero");

    // Enabled, then cleared
    reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_CMD_DONE));
    check_irq("CMD_DONE enabled");
    model.bump("directed checks");
    if (vif.irq !== 1'b1) model.error("irq low with CMD_DONE set and enabled");
    reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_CMD_DONE));
    reg_read(REG_IRQ_STATUS, word);
    model.bump("directed checks");
    if (word[IRQ_CMD_DONE]) model.error("IRQ_STATUS.CMD_DONE still set after writing one to it");
    check_irq("CMD_DONE cleared");

    // EVENT sets again while the log holds an entry, and clears once it is empty
    fm_command(CMD_ADD, first_block, 8'b1, 1'b0, WAYS_1, 0, result);
    reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_EVENT));
    reg_write(REG_CMD, cmd_word(3'(CMD_ADD), 11'(first_block), 8'b1, 1'b0, 2'(WAYS_1), 3'd0));
    void'(model.cmd_issue('{opcode: CMD_ADD, block: BLOCK_IDX_W'(first_block), owners: 8'b1,
                             coherent: 1'b0, ways: WAYS_1, granule: '0}));
    do reg_read(REG_EVENT_COUNT, word); while (word[4:0] == 0);
    reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_EVENT));
    reg_read(REG_IRQ_STATUS, word);
    model.bump("directed checks");
    if (!word[IRQ_EVENT]) model.error("IRQ_STATUS.EVENT cleared while the event log holds an entry");
    check_irq("EVENT with an entry in the log");
    drain_events();
    reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_EVENT) | 32'(1 << IRQ_CMD_DONE));
    reg_read(REG_IRQ_STATUS, word);
    model.bump("directed checks");
    if (word[IRQ_EVENT]) model.error("IRQ_STATUS.EVENT set after the log was emptied and cleared");
    check_irq("EVENT cleared");
    model.bump("directed checks");
    if (vif.irq !== 1'b0) model.error("irq high after the enabled status bit was cleared");

    // ERROR from a poisoned read
    reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_ERROR));
    channel_of(0, line_addr(hpa_block(0, 0), 11), port, channel_addr);
    model.inject_read_error(port, channel_addr);
    do_request(0, 1'b0, REQ_RDNC, line_addr(hpa_block(0, 0), 11), '0, txn);
    repeat (10) @(posedge vif.clk);
    reg_read(REG_IRQ_STATUS, word);
    model.bump("directed checks");
    if (!word[IRQ_ERROR]) model.error("IRQ_STATUS.ERROR clear with an error record queued");
    check_irq("ERROR enabled");
    model.bump("directed checks");
    if (vif.irq !== 1'b1) model.error("irq low with ERROR set and enabled");
    drain_records();
    reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_ERROR));
    expect_status_bits(5'h0, "after the error records were read and ERROR cleared");
    check_irq("ERROR cleared");

    // RANGE_REFUSED from a refused commit, with every enable set
    reg_write(REG_IRQ_ENABLE, 32'hF);
    set_range(0, 1, 1'b1, hpa_block(0, 0), hpa_block(0, 0), first_block + 1, result);
    reg_read(REG_IRQ_STATUS, word);
    model.bump("directed checks");
    if (!word[IRQ_RANGE_REFUSED]) model.error("IRQ_STATUS.RANGE_REFUSED clear after a refused commit");
    check_irq("RANGE_REFUSED with every enable");
    drain_events();
    reg_write(REG_IRQ_STATUS, 32'hF);
    expect_status_bits(5'h0, "after every bit was cleared");
    check_irq("everything cleared");
    reg_write(REG_IRQ_ENABLE, 32'h0);
    check_logs();
  endtask

  // Register port resets in mid-traffic, each followed by a request in the first cycle allowed
  task test_port_reset_register_traffic();
    slv_model_txn txn;
    slv_model_txn first;
    slv_line_t data;
    longint started;
    longint offset;
    bit [31:0] word;
    required = '{"read data checked", "write completions checked", "requests abandoned",
                 "directed checks"};
    min_transactions = 500 * num_hosts;
    setup_private(1, 1'b0, (num_mports >= 4) ? WAYS_4 : WAYS_2, 0, 1'b0, 64);
    for (int host = 0; host < num_hosts; host++) saturate(host);
    for (int round = 0; round < 4; round++) begin
      // A line the generator never touches
      do offset = longint'(rng.below(1 << lines_shift));
      while (line_in(gens[0].good_lines, line_addr(hpa_block(0, 0), offset)));
      data = rng.line();
      do_request(0, 1'b1, RWD_WRNC, line_addr(hpa_block(0, 0), offset), data, txn);
      expect_status(txn, STATUS_OK, "write before the port reset");
      repeat (int'(rng.range(200, 800))) @(posedge vif.clk);

      // Reset through the register with traffic in flight
      $display("cycle %0d: PORT_RESET of host 0 with %0d requests outstanding", cycle,
               host_ctl[0].outstanding.size());
      model.bump("directed checks");
      if (host_ctl[0].outstanding.size() == 0) model.error("host 0 had nothing outstanding at its port reset");
      host_ctl[0].gen = null;
      reg_write(REG_PORT_RESET, 32'h1);
      repeat (3) @(posedge vif.clk);
      reg_read(REG_PORT_RESET_ACTIVE, word);
      model.bump("directed checks");
      if (!word[0]) model.error("PORT_RESET_ACTIVE bit 0 clear while PORT_RESET is set");
      first = host_ctl[0].send(round[0], round[0] ? RWD_WRNC : REQ_RDNC,
                               HPA_LINE_W'(line_addr(hpa_block(0, 0), offset)), data);
      repeat (int'(rng.range(1, 50))) @(posedge vif.clk);
      reg_write(REG_PORT_RESET, 32'h0);
      wait_txn(first, 50_000);
      $display("port reset %0d: ended at %0d, first credit at %0d, all REQ credits at %0d, first request at %0d",
               round, host_ctl[0].reset_end_cycle, host_ctl[0].first_credit_cycle,
               host_ctl[0].full_credit_cycle, first.issue_cycle);
      model.bump("directed checks");
      if (host_ctl[0].first_credit_cycle > host_ctl[0].reset_end_cycle + 1)
        model.error($sformatf("first credit %0d cycles after the port reset ended",
                              host_ctl[0].first_credit_cycle - host_ctl[0].reset_end_cycle));
      if (host_ctl[0].full_credit_cycle - host_ctl[0].first_credit_cycle != REQ_CREDITS - 1)
        model.error($sformatf("REQ credits took %0d cycles, not one a cycle",
                              host_ctl[0].full_credit_cycle - host_ctl[0].first_credit_cycle + 1));
      if (!round[0]) begin
        if (first.issue_cycle != host_ctl[0].first_credit_cycle + 1)
          model.error($sformatf("first request transferred at cycle %0d, first credit at %0d",
                                first.issue_cycle, host_ctl[0].first_credit_cycle));
        expect_data(first, data, "first read after the port reset");
      end else begin
        if (first.issue_cycle > host_ctl[0].reset_end_cycle + 3)
          model.error($sformatf("first write transferred at cycle %0d, the reset ended at %0d",
                                first.issue_cycle, host_ctl[0].reset_end_cycle));
        expect_status(first, STATUS_OK, "first write after the port reset");
      end
      host_ctl[0].gen = gens[0];
    end
    stop_generators();
    wait_idle(100_000);
    model.bump("directed checks");
    if (host_ctl[0].req_credits != REQ_CREDITS || host_ctl[0].rwd_credits != RWD_CREDITS)
      model.error($sformatf("after the port resets host 0 holds %0d REQ and %0d RWD credits",
                            host_ctl[0].req_credits, host_ctl[0].rwd_credits));
    check_logs();
  endtask

  function bit line_in(longint lines[$], longint line);
    foreach (lines[i]) if (lines[i] == line) return 1'b1;
    return 1'b0;
  endfunction

endclass
