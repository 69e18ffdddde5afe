// Register block unit testbench

module slv_csr_smoke_tb
  import slv_pkg::*;
#(
    parameter int unsigned NUM_HOSTS     = 8,
    parameter int unsigned NUM_MPORTS    = 4,
    parameter int unsigned NUM_PIPES     = 2,
    parameter int unsigned TRK_ENTRIES   = 256,
    parameter int unsigned DBUF_SLOTS    = 256,
    parameter int unsigned RWD_RESERVE   = 8,
    parameter int unsigned EVICT_RESERVE = 2
);

  localparam int unsigned BT_BLOCKS = 2048;
  localparam int unsigned BLOCK_SHIFT = 28;
  localparam bit FULL_SIZE = (NUM_HOSTS == 8) && (NUM_MPORTS == 4) && (TRK_ENTRIES == 256) &&
      (DBUF_SLOTS == 256);

  // Pool limits of the minimums, from the register reference and the build parameters
  localparam int MIN_ENTRIES_LIMIT = TRK_ENTRIES / NUM_PIPES - EVICT_RESERVE - RWD_RESERVE - 1;
  localparam int MIN_SLOTS_LIMIT = DBUF_SLOTS / NUM_PIPES - RWD_RESERVE - 1;
  localparam int COUNT_MAX = 255;
  localparam int KINDS = 6;
  localparam logic [3:0] EVT_QOS_REFUSED_CODE = 4'd6;
  localparam int IRQ_QOS_REFUSED_BIT = 4;

  // Offsets as published in the register header
  localparam int REG_ID = 'h000;
  localparam int REG_PARAM_PORTS = 'h004;
  localparam int REG_PARAM_POOLS = 'h008;
  localparam int REG_PARAM_BLOCKS = 'h00C;
  localparam int REG_IRQ_STATUS = 'h020;
  localparam int REG_IRQ_ENABLE = 'h024;
  localparam int REG_CMD = 'h040;
  localparam int REG_CMD_COUNT = 'h044;
  localparam int REG_EVENT = 'h048;
  localparam int REG_EVENT_COUNT = 'h04C;
  localparam int REG_EVENT_OVERFLOW = 'h050;
  localparam int REG_ERROR_LO = 'h054;
  localparam int REG_ERROR_HI = 'h058;
  localparam int REG_PORT_RESET = 'h080;
  localparam int REG_SCRUB_START_LO = 'h0A8;
  localparam int REG_SCRUB_START_HI = 'h0AC;
  localparam int REG_LOAD_THRESHOLD0 = 'h0C0;
  localparam int REG_RANGE_HPA_BASE_LO = 'h100;
  localparam int REG_RANGE_HPA_BASE_HI = 'h104;
  localparam int REG_RANGE_HPA_LIMIT_LO = 'h108;
  localparam int REG_RANGE_HPA_LIMIT_HI = 'h10C;
  localparam int REG_RANGE_DPA_BASE = 'h110;
  localparam int REG_RANGE_ENABLE = 'h114;
  localparam int REG_RANGE_SELECT = 'h118;
  localparam int REG_RANGE_COMMIT = 'h11C;

  function automatic int qos_reg(input int host, input int word);
    return 'h200 + 'h10 * host + 4 * word;
  endfunction

  function automatic int range_reg(input int host, input int index, input int word);
    return 'h400 + 'h80 * host + 'h20 * index + 4 * word;
  endfunction

  function automatic int port_error_reg(input int host, input int word);
    return 'h300 + 'h8 * host + 4 * word;
  endfunction

  logic                                                 clk;
  logic                                                 rst_n;
  logic                                                 apb_csr_psel;
  logic                                                 apb_csr_penable;
  logic                                                 apb_csr_pwrite;
  logic          [APB_ADDR_W-1:0]                       apb_csr_paddr;
  logic          [APB_DATA_W-1:0]                       apb_csr_pwdata;
  logic          [APB_DATA_W-1:0]                       csr_apb_prdata;
  logic                                                 csr_apb_pready;
  logic                                                 csr_apb_pslverr;
  range_t        [ NUM_HOSTS-1:0][ RANGES_PER_HOST-1:0] csr_dec_range;
  logic          [ NUM_HOSTS-1:0]                       dcm_csr_host_coherent;
  qos_host_cfg_t [ NUM_HOSTS-1:0]                       csr_qos_host_cfg;
  logic          [           2:0][         COUNT_W-1:0] csr_qos_load_threshold;
  logic                                                 csr_dcm_cmd_valid;
  dcm_cmd_t                                             csr_dcm_cmd;
  logic                                                 dcm_csr_cmd_ready;
  logic                                                 dcm_csr_event_valid;
  event_t                                               dcm_csr_event;
  logic                                                 dcm_csr_busy;
  logic                                                 init_done;
  logic          [ NUM_HOSTS-1:0]                       csr_hport_reset_req;
  logic          [ NUM_HOSTS-1:0]                       hport_reset_active;
  logic          [ NUM_HOSTS-1:0]                       hport_csr_event_valid;
  event_t        [ NUM_HOSTS-1:0]                       hport_csr_event;
  logic          [ NUM_HOSTS-1:0][PORT_ERROR_KINDS-1:0] hport_csr_error_pulse;
  logic                                                 csr_ras_scrub_enable;
  logic          [DPA_LINE_W-1:0]                       csr_ras_scrub_start;
  logic          [DPA_LINE_W-1:0]                       csr_ras_scrub_end;
  logic          [          15:0]                       csr_ras_scrub_interval;
  logic          [DPA_LINE_W-1:0]                       ras_csr_scrub_position;
  logic                                                 ras_csr_error_valid;
  error_record_t                                        ras_csr_error;
  logic                                                 csr_ras_error_pop;
  logic          [   COUNT_W-1:0]                       ras_csr_error_count;
  logic          [          15:0]                       ras_csr_error_overflow;
  logic                                                 csr_irq;

  slv_csr #(
      .NUM_HOSTS    (NUM_HOSTS),
      .NUM_MPORTS   (NUM_MPORTS),
      .NUM_PIPES    (NUM_PIPES),
      .TRK_ENTRIES  (TRK_ENTRIES),
      .DBUF_SLOTS   (DBUF_SLOTS),
      .RWD_RESERVE  (RWD_RESERVE),
      .EVICT_RESERVE(EVICT_RESERVE),
      .BT_BLOCKS    (BT_BLOCKS),
      .BLOCK_SHIFT  (BLOCK_SHIFT)
  ) u_dut (
      .*
  );

  int errors = 0;
  bit last_error;

  initial clk = 1'b0;
  always #5 clk = !clk;

  task automatic fail(input string message);
    errors++;
    $display("ERROR %0t: %s", $time, message);
  endtask

  // APB transfers
  task automatic apb_write(input int address, input logic [31:0] data);
    @(negedge clk);
    apb_csr_psel = 1'b1;
    apb_csr_penable = 1'b0;
    apb_csr_pwrite = 1'b1;
    apb_csr_paddr = APB_ADDR_W'(address);
    apb_csr_pwdata = data;
    @(negedge clk);
    apb_csr_penable = 1'b1;
    @(posedge clk);
    last_error = csr_apb_pslverr;
    if (!csr_apb_pready) fail("pready low");
    @(negedge clk);
    apb_csr_psel = 1'b0;
    apb_csr_penable = 1'b0;
  endtask

  task automatic apb_read(input int address, output logic [31:0] data);
    @(negedge clk);
    apb_csr_psel = 1'b1;
    apb_csr_penable = 1'b0;
    apb_csr_pwrite = 1'b0;
    apb_csr_paddr = APB_ADDR_W'(address);
    @(negedge clk);
    apb_csr_penable = 1'b1;
    @(posedge clk);
    data = csr_apb_prdata;
    last_error = csr_apb_pslverr;
    @(negedge clk);
    apb_csr_psel = 1'b0;
    apb_csr_penable = 1'b0;
  endtask

  task automatic expect_read(input int address, input logic [31:0] expected, input string name);
    logic [31:0] data;
    apb_read(address, data);
    if (last_error) fail($sformatf("%s: pslverr", name));
    if (data !== expected) fail($sformatf("%s read %h, expected %h", name, data, expected));
  endtask

  task automatic expect_unmapped(input int address);
    logic [31:0] data;
    apb_read(address, data);
    if (!last_error) fail($sformatf("address %h should be unmapped", address));
  endtask

  // Stage and commit one range
  task automatic commit_range(input int host, input int index, input longint base,
                              input longint limit, input int dpa, input bit enable,
                              input int expected_result);
    logic [31:0] result;
    apb_write(REG_RANGE_HPA_BASE_LO, base[31:0]);
    apb_write(REG_RANGE_HPA_BASE_HI, 32'(base >> 32));
    apb_write(REG_RANGE_HPA_LIMIT_LO, limit[31:0]);
    apb_write(REG_RANGE_HPA_LIMIT_HI, 32'(limit >> 32));
    apb_write(REG_RANGE_DPA_BASE, 32'(dpa));
    apb_write(REG_RANGE_ENABLE, 32'(enable));
    apb_write(REG_RANGE_SELECT, 32'((host << 8) | index));
    apb_write(REG_RANGE_COMMIT, 32'd1);
    apb_read(REG_RANGE_COMMIT, result);
    if (result != 32'(expected_result)) begin
      fail(
          $sformatf(
          "commit host %0d range %0d result %0d, expected %0d", host, index, result, expected_result
          ));
    end
  endtask

  task automatic expect_range(input int host, input int index, input longint base,
                              input longint limit, input int dpa, input bit enable);
    expect_read(range_reg(host, index, 0), base[31:0], "range base low");
    expect_read(range_reg(host, index, 1), 32'(base >> 32), "range base high");
    expect_read(range_reg(host, index, 2), limit[31:0], "range limit low");
    expect_read(range_reg(host, index, 3), 32'(limit >> 32), "range limit high");
    expect_read(range_reg(host, index, 4), 32'(dpa), "range DPA base");
    expect_read(range_reg(host, index, 5), 32'(enable), "range enable");
    if (csr_dec_range[host][index].enable != enable ||
        csr_dec_range[host][index].hpa_base != HPA_BLOCK_W'(base) ||
        csr_dec_range[host][index].hpa_limit != HPA_BLOCK_W'(limit) ||
        csr_dec_range[host][index].dpa_base != BLOCK_IDX_W'(dpa)) begin
      fail($sformatf("decoder range %0d of host %0d wrong", index, host));
    end
  endtask

  task automatic expect_event(input event_code_e code, input int host, input int info);
    expect_read(REG_EVENT, {1'b1, code, 3'(host), 24'(info)}, "event");
  endtask

  // Reference counts of the protocol error counters
  int model_count[NUM_HOSTS][KINDS];
  int pulse_percent[NUM_HOSTS][KINDS];
  bit random_pulses;

  function automatic bit bus_clears(input int host, input int kind);
    int byte_index;
    if (!(apb_csr_psel && apb_csr_penable && apb_csr_pwrite)) return 1'b0;
    if (int'(apb_csr_paddr) != port_error_reg(host, kind / 4)) return 1'b0;
    byte_index = kind % 4;
    return (apb_csr_pwdata[8*byte_index+:8] != 8'd0);
  endfunction

  // Count every pulse and clear the way the register reference describes
  always @(posedge clk) begin
    if (rst_n) begin
      for (int host = 0; host < NUM_HOSTS; host++) begin
        for (int kind = 0; kind < KINDS; kind++) begin
          if (bus_clears(host, kind)) begin
            model_count[host][kind] = int'(hport_csr_error_pulse[host][kind]);
          end else if (hport_csr_error_pulse[host][kind] && (model_count[host][kind] < COUNT_MAX))
          begin
            model_count[host][kind]++;
          end
        end
      end
    end
  end

  // Drive random pulses while enabled
  always @(negedge clk) begin
    for (int host = 0; host < NUM_HOSTS; host++) begin
      for (int kind = 0; kind < KINDS; kind++) begin
        if (random_pulses) begin
          hport_csr_error_pulse[host][kind] = ($urandom_range(99) < pulse_percent[host][kind]);
        end
      end
    end
  end

  function automatic logic [31:0] expected_port_word(input int host, input int word);
    logic [31:0] value;
    value = '0;
    for (int kind = 4 * word; kind < KINDS && kind < 4 * word + 4; kind++) begin
      value[8*(kind%4)+:8] = 8'(model_count[host][kind]);
    end
    return value;
  endfunction

  task automatic expect_port_counts(input string when);
    for (int host = 0; host < NUM_HOSTS; host++) begin
      for (int word = 0; word < 2; word++) begin
        expect_read(port_error_reg(host, word), expected_port_word(host, word), $sformatf(
                    "%s: host %0d PORT_ERR_COUNT%0d", when, host, word));
      end
    end
  endtask

  // Pulse one counter in the given cycles after the next negedge
  task automatic pulse_pattern(input int host, input int kind, input bit [31:0] pattern,
                               input int cycles);
    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      hport_csr_error_pulse[host][kind] = pattern[cycle];
    end
    @(negedge clk);
    hport_csr_error_pulse[host][kind] = 1'b0;
  endtask

  // Write a counter register with an event of the given kind in the access cycle
  task automatic clear_with_pulse(input int host, input int word, input logic [31:0] data,
                                  input int kind);
    fork
      apb_write(port_error_reg(host, word), data);
      begin
        do @(posedge clk); while (!(apb_csr_psel && !apb_csr_penable));
        @(negedge clk);
        hport_csr_error_pulse[host][kind] = 1'b1;
        @(negedge clk);
        hport_csr_error_pulse[host][kind] = 1'b0;
      end
    join
    if (last_error) fail("counter clear returned pslverr");
  endtask

  task automatic run_port_errors();
    logic [31:0] data;
    int host;
    int last;

    $display("Checking the error counters after reset");
    expect_port_counts("reset");
    for (int absent = NUM_HOSTS; absent < MAX_HOSTS; absent++) begin
      expect_unmapped(port_error_reg(absent, 0));
      expect_unmapped(port_error_reg(absent, 1));
    end
    expect_unmapped('h0340);
    expect_unmapped('h0302);

    $display("Counting pulses in consecutive cycles");
    last = NUM_HOSTS - 1;
    fork
      pulse_pattern(0, PORT_ERR_REQ_DUP, 32'h0000_001F, 5);
      pulse_pattern(0, PORT_ERR_RWD_OVERRUN, 32'h0000_0155, 9);
      pulse_pattern(last, PORT_ERR_BIRSP_BAD, 32'hFFFF_FFFF, 32);
      pulse_pattern(last, PORT_ERR_BIRSP_OVERRUN, 32'h0000_0007, 3);
      pulse_pattern(last, PORT_ERR_RWD_DUP, 32'h0000_0003, 2);
    join
    repeat (2) @(negedge clk);
    if (model_count[0][PORT_ERR_REQ_DUP] != 5 || model_count[last][PORT_ERR_BIRSP_BAD] != 32)
      fail("reference count of the consecutive pulses");
    expect_port_counts("consecutive pulses");

    $display("Saturating one counter");
    for (int round = 0; round < 8; round++) pulse_pattern(last, PORT_ERR_BIRSP_BAD, '1, 32);
    pulse_pattern(last, PORT_ERR_REQ_OVERRUN, '1, 32);
    if (model_count[last][PORT_ERR_BIRSP_BAD] != COUNT_MAX)
      fail("reference count did not saturate");
    expect_port_counts("saturation");
    expect_read(port_error_reg(last, 1), {16'd0, 8'd255, 8'd3}, "saturated BIRSP count");

    $display("Clearing single counters");
    apb_write(port_error_reg(last, 1), 32'h0000_0000);
    expect_port_counts("write of zero bytes");
    apb_write(port_error_reg(last, 1), 32'hFFFF_0100);
    expect_read(port_error_reg(last, 1), {16'd0, 8'd0, 8'd3}, "BIRSP_BAD cleared");
    apb_write(port_error_reg(0, 0), 32'h8000_0000);
    expect_port_counts("clear of one byte");

    $display("Clearing in the cycle of an event");
    clear_with_pulse(last, 1, 32'h0000_0001, PORT_ERR_BIRSP_OVERRUN);
    expect_read(port_error_reg(last, 1), {16'd0, 8'd0, 8'd1}, "clear with an event");
    clear_with_pulse(0, 0, 32'h0000_0080, PORT_ERR_RWD_DUP);
    expect_port_counts("clear of one counter with an event on another");
    if (model_count[0][PORT_ERR_REQ_DUP] != 0 || model_count[0][PORT_ERR_RWD_DUP] != 1)
      fail("reference count of the clear with an event");

    $display("Counting random pulses among random clears");
    for (host = 0; host < NUM_HOSTS; host++) begin
      for (int kind = 0; kind < KINDS; kind++) begin
        pulse_percent[host][kind] = (host == 1) ? 95 : $urandom_range(40);
      end
    end
    random_pulses = 1'b1;
    for (int write = 0; write < 60; write++) begin
      repeat ($urandom_range(40)) @(negedge clk);
      data = $urandom();
      for (int index = 0; index < 4; index++) begin
        if ($urandom_range(1)) data[8*index+:8] = 8'd0;
      end
      apb_write(port_error_reg($urandom_range(NUM_HOSTS - 1), $urandom_range(1)), data);
      if (last_error) fail("counter write returned pslverr");
    end
    repeat (300) @(negedge clk);
    random_pulses = 1'b0;
    hport_csr_error_pulse = '0;
    repeat (2) @(negedge clk);
    expect_port_counts("random pulses");

    $display("Keeping the counts through a port reset");
    apb_write(REG_PORT_RESET, 32'(((1 << NUM_HOSTS) - 1)));
    hport_reset_active = '1;
    repeat (20) @(negedge clk);
    hport_reset_active = '0;
    apb_write(REG_PORT_RESET, 32'd0);
    expect_port_counts("port reset");
  endtask

  // Accepted minimums, as the register reference defines them
  int min_entries[NUM_HOSTS];
  int min_slots  [NUM_HOSTS];

  function automatic int others_sum(input int host, input bit slots);
    int sum;
    sum = 0;
    for (int other = 0; other < NUM_HOSTS; other++) begin
      if (other != host) sum += slots ? min_slots[other] : min_entries[other];
    end
    return sum;
  endfunction

  // Check the outcome of one QOS_MIN write against the reference
  task automatic check_min_write(input int host, input int entries, input int slots);
    bit entries_over;
    bit slots_over;
    logic [31:0] status;
    entries_over = (others_sum(host, 1'b0) + entries > MIN_ENTRIES_LIMIT);
    slots_over   = (others_sum(host, 1'b1) + slots > MIN_SLOTS_LIMIT);
    if (entries_over || slots_over) begin
      expect_event_raw(
          EVT_QOS_REFUSED_CODE, host,
          (int'(slots_over) << 17) | (int'(entries_over) << 16) | (slots << 8) | entries);
      apb_read(REG_IRQ_STATUS, status);
      if (!status[IRQ_QOS_REFUSED_BIT]) fail("IRQ_STATUS.QOS_REFUSED not set by a refusal");
      apb_write(REG_IRQ_STATUS, 32'h1F);
    end else begin
      min_entries[host] = entries;
      min_slots[host]   = slots;
      expect_read(REG_EVENT, 32'd0, "no event for an accepted minimum");
      apb_read(REG_IRQ_STATUS, status);
      if (status[IRQ_QOS_REFUSED_BIT]) fail("IRQ_STATUS.QOS_REFUSED set by an accepted write");
    end
    for (int other = 0; other < NUM_HOSTS; other++) begin
      expect_read(qos_reg(other, 3), 32'((min_slots[other] << 8) | min_entries[other]), $sformatf(
                  "QOS_MIN of host %0d", other));
      if (csr_qos_host_cfg[other].min_entries != 8'(min_entries[other]) ||
          csr_qos_host_cfg[other].min_slots != 8'(min_slots[other]))
        fail($sformatf("minimums of host %0d at the grant stage", other));
    end
  endtask

  task automatic write_min(input int host, input int entries, input int slots);
    apb_write(qos_reg(host, 3), 32'((slots << 8) | entries));
    if (last_error) fail("QOS_MIN write returned pslverr");
    check_min_write(host, entries, slots);
  endtask

  // Two writes with no idle cycle between them
  task automatic apb_write_pair(input int first_address, input logic [31:0] first_data,
                                input int second_address, input logic [31:0] second_data);
    @(negedge clk);
    apb_csr_psel = 1'b1;
    apb_csr_penable = 1'b0;
    apb_csr_pwrite = 1'b1;
    apb_csr_paddr = APB_ADDR_W'(first_address);
    apb_csr_pwdata = first_data;
    @(negedge clk);
    apb_csr_penable = 1'b1;
    @(negedge clk);
    apb_csr_penable = 1'b0;
    apb_csr_paddr   = APB_ADDR_W'(second_address);
    apb_csr_pwdata  = second_data;
    @(negedge clk);
    apb_csr_penable = 1'b1;
    @(negedge clk);
    apb_csr_psel = 1'b0;
    apb_csr_penable = 1'b0;
  endtask

  task automatic expect_event_raw(input logic [3:0] code, input int host, input int info);
    expect_read(REG_EVENT, {1'b1, code, 3'(host), 24'(info)}, "event");
  endtask

  task automatic run_qos_min();
    int entries;
    int slots;
    int last;
    int moved;

    $display("Minimum limits: %0d entries and %0d slots per pipeline", MIN_ENTRIES_LIMIT,
             MIN_SLOTS_LIMIT);
    for (int host = 0; host < NUM_HOSTS; host++) begin
      min_entries[host] = 0;
      min_slots[host]   = 0;
    end
    last = NUM_HOSTS - 1;
    apb_write(REG_IRQ_ENABLE, 32'h10);

    $display("Filling the pools with minimums up to the limits");
    for (int host = 0; host < NUM_HOSTS; host++) begin
      entries = MIN_ENTRIES_LIMIT / NUM_HOSTS;
      slots   = MIN_SLOTS_LIMIT / NUM_HOSTS;
      if (host == last) begin
        entries = MIN_ENTRIES_LIMIT - (NUM_HOSTS - 1) * entries;
        slots   = MIN_SLOTS_LIMIT - (NUM_HOSTS - 1) * slots;
      end
      write_min(host, entries, slots);
    end
    if (others_sum(-1, 1'b0) != MIN_ENTRIES_LIMIT || others_sum(-1, 1'b1) != MIN_SLOTS_LIMIT)
      fail("minimums were not accepted up to the limits");
    if (csr_irq) fail("interrupt raised without a refusal");

    $display("Refusing minimums past a limit");
    fork
      write_min(0, min_entries[0] + 1, min_slots[0]);
      begin
        while (!csr_irq) @(negedge clk);
      end
    join
    write_min(last, min_entries[last], min_slots[last] + 1);
    write_min(1, min_entries[1] + 1, min_slots[1] + 1);
    write_min(0, 255, 0);
    write_min(0, 0, 255);
    write_min(last, 255, 255);
    if (others_sum(-1, 1'b0) != MIN_ENTRIES_LIMIT) fail("a refused write changed the minimums");

    $display("Moving minimums between hosts");
    moved = min_entries[0];
    write_min(0, 0, min_slots[0]);
    write_min(last, min_entries[last] + moved, min_slots[last]);
    write_min(last, min_entries[last], min_slots[last]);

    $display("Writing other QoS registers next to full pools");
    apb_write(qos_reg(0, 0), 32'h0000_FFFF);
    apb_write(qos_reg(0, 2), 32'h0000_FFFF);
    expect_read(REG_EVENT, 32'd0, "no event for weight and burst writes");
    expect_read(qos_reg(0, 0), 32'h0000_00FF, "weight");
    expect_read(qos_reg(0, 2), 32'h0000_FFFF, "burst");

    // The second write of each pair must see the first one's minimum
    $display("Accepting a minimum that a write just before made room for");
    moved = min_entries[last];
    apb_write_pair(qos_reg(last, 3), 32'(min_slots[last] << 8), qos_reg(0, 3),
                   32'((min_slots[0] << 8) | (min_entries[0] + moved)));
    min_entries[last] = 0;
    check_min_write(0, min_entries[0] + moved, min_slots[0]);

    $display("Refusing a minimum that a write just before took the room of");
    write_min(0, min_entries[0] - 5, min_slots[0]);
    apb_write_pair(qos_reg(last, 3), 32'((min_slots[last] << 8) | (min_entries[last] + 5)), qos_reg(
                   0, 3), 32'((min_slots[0] << 8) | (min_entries[0] + 1)));
    min_entries[last] += 5;
    check_min_write(0, min_entries[0] + 1, min_slots[0]);

    $display("Clearing every minimum");
    for (int host = 0; host < NUM_HOSTS; host++) write_min(host, 0, 0);
    apb_write(REG_IRQ_ENABLE, 32'h0);
  endtask

  task automatic run_smoke();
    $display("Checking identification and reset values");
    expect_read(REG_ID, 32'h534C_5601, "ID");
    expect_read(REG_PARAM_PORTS, {8'd4, 8'd2, 8'd4, 8'd8}, "PARAM_PORTS");
    expect_read(REG_PARAM_POOLS, {16'd256, 16'd256}, "PARAM_POOLS");
    expect_read(REG_PARAM_BLOCKS, {8'd0, 8'd28, 16'd2048}, "PARAM_BLOCKS");
    expect_read(qos_reg(3, 0), 32'd1, "weight");
    expect_read(qos_reg(3, 1), 32'd0, "rate");
    expect_read(qos_reg(3, 2), 32'd16, "burst");
    expect_read(qos_reg(3, 3), 32'd0, "minimums");
    expect_read(REG_LOAD_THRESHOLD0, 32'd32, "threshold 0");
    expect_read(REG_LOAD_THRESHOLD0 + 4, 32'd64, "threshold 1");
    expect_read(REG_LOAD_THRESHOLD0 + 8, 32'd96, "threshold 2");
    expect_range(7, 3, 0, 0, 0, 1'b0);

    $display("Checking the range staging registers after reset");
    expect_read(REG_RANGE_HPA_BASE_LO, 32'd0, "staged HPA base low");
    expect_read(REG_RANGE_HPA_BASE_HI, 32'd0, "staged HPA base high");
    expect_read(REG_RANGE_HPA_LIMIT_LO, 32'd0, "staged HPA limit low");
    expect_read(REG_RANGE_HPA_LIMIT_HI, 32'd0, "staged HPA limit high");
    expect_read(REG_RANGE_DPA_BASE, 32'd0, "staged DPA base");
    expect_read(REG_RANGE_ENABLE, 32'd0, "staged enable");
    expect_read(REG_RANGE_SELECT, 32'd0, "range select");
    expect_read(REG_RANGE_COMMIT, 32'd0, "commit result");

    // Commit the untouched staging registers and expect range 0 of host 0 to stay disabled
    apb_write(REG_RANGE_COMMIT, 32'd1);
    expect_read(REG_RANGE_COMMIT, 32'd0, "commit result of the reset staging registers");
    expect_range(0, 0, 0, 0, 0, 1'b0);
    expect_unmapped('h0FFC);
    expect_unmapped('h0402);
    expect_unmapped(range_reg(2, 1, 6));
    expect_unmapped('h0280);
    apb_write('h0FFC, 32'd1);
    if (!last_error) fail("write to an unmapped address should fail");

    $display("Writing QoS, scrub and port reset registers");
    apb_write(qos_reg(5, 1), 32'h0000_0180);
    apb_write(qos_reg(5, 3), 32'h0000_0403);
    if (csr_qos_host_cfg[5].rate != 16'h0180 || csr_qos_host_cfg[5].min_entries != 8'd3 ||
        csr_qos_host_cfg[5].min_slots != 8'd4)
      fail("QoS settings of host 5");
    apb_write(REG_SCRUB_START_LO, 32'hFFFF_FFF0);
    apb_write(REG_SCRUB_START_HI, 32'h0000_0001);
    if (csr_ras_scrub_start != 33'h1_FFFF_FFF0) fail("scrub start");
    apb_write(REG_PORT_RESET, 32'h0000_0024);
    if (csr_hport_reset_req != 8'h24) fail("port reset request");
    apb_write(REG_PORT_RESET, 32'h0);

    $display("Committing decoder ranges");
    commit_range(1, 0, 'h10, 'h1F, 0, 1'b1, 0);
    expect_range(1, 0, 'h10, 'h1F, 0, 1'b1);
    commit_range(1, 1, 'h18, 'h20, 100, 1'b1, 1);
    expect_range(1, 1, 0, 0, 0, 1'b0);
    expect_event(EVT_RANGE_REFUSED, 1, (1 << 8) | 1);
    commit_range(1, 1, 'h100, 'h10F, 5, 1'b1, 2);
    expect_event(EVT_RANGE_REFUSED, 1, (1 << 8) | 2);
    commit_range(1, 1, 'h100, 'h10F, 16, 1'b1, 0);
    expect_range(1, 1, 'h100, 'h10F, 16, 1'b1);
    commit_range(2, 0, 'h1_0000_0010, 'h1_0000_001F, 0, 1'b1, 0);
    expect_range(2, 0, 'h1_0000_0010, 'h1_0000_001F, 0, 1'b1);
    commit_range(2, 1, 'h10, 'h1F, 32, 1'b1, 0);
    commit_range(2, 2, 'h20, 'h1F, 64, 1'b1, 5);
    commit_range(2, 2, 'h40, 'h4F, 2040, 1'b1, 5);
    commit_range(1, 0, 'h10, 'h1F, 0, 1'b0, 0);
    expect_range(1, 0, 'h10, 'h1F, 0, 1'b0);
    commit_range(1, 2, 'h10, 'h1F, 0, 1'b1, 0);
    expect_read(REG_EVENT_COUNT, 32'd2, "event count");
    expect_event(EVT_RANGE_REFUSED, 2, (2 << 8) | 5);
    expect_event(EVT_RANGE_REFUSED, 2, (2 << 8) | 5);
    expect_read(REG_EVENT, 32'd0, "empty event log");

    $display("Refusing range writes of a host that owns a coherent block");
    apb_write(REG_IRQ_ENABLE, 32'h8);
    dcm_csr_host_coherent = 8'h02;
    commit_range(1, 1, 'h100, 'h10F, 16, 1'b0, 3);
    expect_range(1, 1, 'h100, 'h10F, 16, 1'b1);
    repeat (2) @(posedge clk);
    if (!csr_irq) fail("range refusal interrupt not raised");
    expect_event(EVT_RANGE_REFUSED, 1, (1 << 8) | 3);
    dcm_csr_host_coherent = 8'h00;
    apb_write(REG_IRQ_STATUS, 32'h8);
    repeat (2) @(posedge clk);
    if (csr_irq) fail("interrupt should clear");
    apb_write(REG_IRQ_ENABLE, 32'h0);
    apb_write(REG_IRQ_STATUS, 32'hF);

    $display("Queueing commands");
    for (int index = 0; index < 5; index++) begin
      apb_write(REG_CMD,
                32'(index + 3) | (32'd2 << 12) | (32'h1 << 15) | (32'h81 << 16) |
                (32'd1 << 24) | (32'd3 << 28));
    end
    expect_read(REG_CMD_COUNT, 32'd4, "command count");
    expect_event(EVT_CMD_RESULT, 0, (15 << 11) | 7);
    if (!csr_dcm_cmd_valid || csr_dcm_cmd.opcode != CMD_MOVE || csr_dcm_cmd.block != 3 ||
        csr_dcm_cmd.owners != 8'h81 || !csr_dcm_cmd.coherent || csr_dcm_cmd.ways != WAYS_2 ||
        csr_dcm_cmd.granule != 3'd3)
      fail("command fields");
    @(negedge clk);
    dcm_csr_cmd_ready = 1'b1;
    repeat (4) @(negedge clk);
    dcm_csr_cmd_ready = 1'b0;
    expect_read(REG_CMD_COUNT, 32'd0, "command queue drained");

    $display("Logging events from several sources at once");
    @(negedge clk);
    dcm_csr_event_valid = 1'b1;
    dcm_csr_event = '{code: EVT_CMD_RESULT, host: 3'd0, info: 24'h000123};
    for (int host = 0; host < NUM_HOSTS; host++) begin
      hport_csr_event_valid[host] = 1'b1;
      hport_csr_event[host] = '{code: EVT_DUP_TAG, host: 3'(host), info: 24'(host + 40)};
    end
    @(negedge clk);
    dcm_csr_event_valid = 1'b0;
    for (int host = 0; host < NUM_HOSTS; host++) begin
      hport_csr_event[host] = '{code: EVT_CREDIT_OVERRUN, host: 3'(host), info: 24'(host)};
    end
    @(negedge clk);
    hport_csr_event_valid = '0;
    expect_read(REG_EVENT_COUNT, 32'd16, "event count after the burst");
    expect_read(REG_EVENT_OVERFLOW, 32'd1, "event overflow");
    expect_event(EVT_CMD_RESULT, 0, 'h123);
    for (int host = 0; host < NUM_HOSTS; host++) expect_event(EVT_DUP_TAG, host, host + 40);
    for (int host = 0; host < NUM_HOSTS - 1; host++) expect_event(EVT_CREDIT_OVERRUN, host, host);
    expect_read(REG_EVENT, 32'd0, "event log drained");

    $display("Reading the error queue");
    ras_csr_error_valid = 1'b1;
    ras_csr_error = '{
        code: ERR_SCRUB,
        host: 3'd0,
        tag: 7'd0,
        mport: 2'd2,
        mem_line: 34'h2_1234_5678
    };
    expect_read(REG_ERROR_LO, 32'h1234_5678, "error low word");
    if (csr_ras_error_pop) fail("low word read must not pop");
    fork
      expect_read(REG_ERROR_HI, 32'h9000_2002, "error high word");
      begin
        int pops;
        pops = 0;
        repeat (4) begin
          @(posedge clk);
          if (csr_ras_error_pop) pops++;
        end
        if (pops != 1) fail($sformatf("%0d pops for one high word read", pops));
      end
    join
    ras_csr_error_valid = 1'b0;

    $display("Raising the error interrupt only while the error queue holds a record");
    apb_write(REG_IRQ_ENABLE, 32'h2);
    apb_write(REG_IRQ_STATUS, 32'h2);
    expect_irq_error(1'b0, "error queue empty after a clear");
    @(negedge clk);
    ras_csr_error_valid = 1'b1;
    repeat (2) @(negedge clk);
    ras_csr_error_valid = 1'b0;
    expect_irq_error(1'b1, "error queue held a record");
    apb_write(REG_IRQ_STATUS, 32'h2);
    expect_irq_error(1'b0, "error queue emptied and cleared");
    apb_write(REG_IRQ_ENABLE, 32'h0);
  endtask

  // Compare IRQ_STATUS.ERROR and the irq output, which follows the status one cycle later
  task automatic expect_irq_error(input logic expected, input string when);
    logic [31:0] status;
    apb_read(REG_IRQ_STATUS, status);
    if (status[1] !== expected) fail($sformatf("%s: IRQ_STATUS.ERROR %0b", when, status[1]));
    repeat (2) @(posedge clk);
    if (csr_irq !== expected) fail($sformatf("%s: irq %0b", when, csr_irq));
  endtask

  initial begin
    string test;
    rst_n = 1'b0;
    apb_csr_psel = 1'b0;
    apb_csr_penable = 1'b0;
    apb_csr_pwrite = 1'b0;
    apb_csr_paddr = '0;
    apb_csr_pwdata = '0;
    dcm_csr_host_coherent = '0;
    dcm_csr_cmd_ready = 1'b0;
    dcm_csr_event_valid = 1'b0;
    dcm_csr_event = '0;
    dcm_csr_busy = 1'b0;
    init_done = 1'b1;
    hport_reset_active = '0;
    hport_csr_event_valid = '0;
    hport_csr_event = '0;
    hport_csr_error_pulse = '0;
    random_pulses = 1'b0;
    ras_csr_scrub_position = '0;
    ras_csr_error_valid = 1'b0;
    ras_csr_error = '0;
    ras_csr_error_count = '0;
    ras_csr_error_overflow = '0;
    for (int host = 0; host < NUM_HOSTS; host++) begin
      for (int kind = 0; kind < KINDS; kind++) model_count[host][kind] = 0;
    end
    if (!$value$plusargs("test=%s", test)) test = "smoke";
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    $display("Running %s with %0d hosts", test, NUM_HOSTS);
    case (test)
      "smoke": begin
        if (FULL_SIZE) run_smoke();
        else fail("the smoke test expects the full-size parameters");
      end
      "port_errors": run_port_errors();
      "qos_min": run_qos_min();
      default: fail({"unknown test ", test});
    endcase

    if (errors == 0) $display("PASS slv_csr_smoke_tb");
    else $display("FAIL slv_csr_smoke_tb: %0d errors", errors);
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL slv_csr_smoke_tb: timeout");
    $finish;
  end

endmodule
