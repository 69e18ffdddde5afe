// Dynamic-capacity manager smoke test

module slv_dcm_smoke_tb;
  import slv_pkg::*;

  localparam int unsigned NUM_HOSTS = 8;
  localparam int unsigned NUM_PIPES = 2;
  localparam int unsigned NUM_MPORTS = 4;
  localparam int unsigned BT_BLOCKS = 64;
  localparam int unsigned FLIGHT = 64;

  `include "slv_dcm_dut.svh"

  // Reference table
  block_entry_t model[BT_BLOCKS];
  int errors = 0;
  longint cycle = 0;
  bit traffic_on = 1'b0;

  // In-flight requests of the pipeline model
  bit flight_valid[NUM_PIPES][FLIGHT];
  bit flight_gen[NUM_PIPES][FLIGHT];
  int flight_age[NUM_PIPES][FLIGHT];
  int flight_life[NUM_PIPES][FLIGHT];
  longint flight_start[NUM_PIPES][FLIGHT];
  logic hold_prev;
  logic [NUM_PIPES-1:0] directed_ren;
  logic [NUM_PIPES-1:0][BLOCK_IDX_W-1:0] directed_addr;
  logic [NUM_PIPES-1:0] random_ren;
  logic [NUM_PIPES-1:0][BLOCK_IDX_W-1:0] random_addr;

  // Sanitize and flush observations
  int sanitize_count = 0;
  int flush_count = 0;
  logic [BLOCK_IDX_W-1:0] sanitize_block_seen;
  ways_e sanitize_ways_seen;
  logic [GRANULE_W-1:0] sanitize_granule_seen;
  longint command_start = 0;
  int sanitize_delay = 0;
  bit sanitize_open = 1'b0;
  int flush_delay = 0;
  bit quiesce_expected = 1'b0;

  initial clk = 1'b0;
  always #5 clk = !clk;

  task automatic fail(input string message);
    errors++;
    $display("ERROR %0t: %s", $time, message);
  endtask

  // Model the decode reads and the generation stamps
  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    hold_prev <= dcm_qos_hold;
  end

  always_comb begin
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      dec_dcm_bt_ren[pipe]  = (directed_ren[pipe] || random_ren[pipe]) && !hold_prev && rst_n;
      dec_dcm_bt_addr[pipe] = directed_ren[pipe] ? directed_addr[pipe] : random_addr[pipe];
    end
  end

  always_ff @(posedge clk) begin
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      random_ren[pipe]  <= traffic_on && ($urandom_range(0, 3) != 0);
      random_addr[pipe] <= BLOCK_IDX_W'($urandom_range(0, BT_BLOCKS - 1));
      for (int slot = 0; slot < FLIGHT; slot++) begin
        if (flight_valid[pipe][slot]) begin
          flight_age[pipe][slot] <= flight_age[pipe][slot] + 1;
          if (flight_age[pipe][slot] >= flight_life[pipe][slot]) flight_valid[pipe][slot] <= 1'b0;
        end
      end
      if (dec_dcm_bt_ren[pipe]) begin
        for (int slot = 0; slot < FLIGHT; slot++) begin
          if (!flight_valid[pipe][slot]) begin
            flight_valid[pipe][slot] <= 1'b1;
            flight_gen[pipe][slot]   <= dcm_dec_generation;
            flight_age[pipe][slot]   <= 0;
            flight_life[pipe][slot]  <= $urandom_range(3, 40);
            flight_start[pipe][slot] <= cycle;
            break;
          end
        end
      end
    end
  end

  // Stages 0 to 2 count as decode, later ones as the tracker
  always_comb begin
    dec_dcm_gen_busy = '0;
    trk_dcm_gen_busy = '0;
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      for (int slot = 0; slot < FLIGHT; slot++) begin
        if (flight_valid[pipe][slot]) begin
          if (flight_age[pipe][slot] < 2) dec_dcm_gen_busy[pipe][flight_gen[pipe][slot]] = 1'b1;
          else trk_dcm_gen_busy[pipe][flight_gen[pipe][slot]] = 1'b1;
        end
      end
    end
  end

  // Answer sanitize and flush requests
  assign ras_dcm_sanitize_ready = !sanitize_open && (sanitize_delay == 0);

  always_ff @(posedge clk) begin
    ras_dcm_sanitize_done <= 1'b0;
    if (dcm_ras_sanitize_valid && ras_dcm_sanitize_ready) begin
      sanitize_open <= 1'b1;
      sanitize_delay <= $urandom_range(5, 30);
      sanitize_count <= sanitize_count + 1;
      sanitize_block_seen <= dcm_ras_sanitize_block;
      sanitize_ways_seen <= dcm_ras_sanitize_ways;
      sanitize_granule_seen <= dcm_ras_sanitize_granule;
      for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
        for (int slot = 0; slot < FLIGHT; slot++) begin
          if (quiesce_expected && flight_valid[pipe][slot] &&
              (flight_start[pipe][slot] < command_start)) begin
            fail("sanitize started while a request older than the command is in flight");
          end
          if (quiesce_expected && flight_valid[pipe][slot] &&
              (flight_gen[pipe][slot] != dcm_dec_generation)) begin
            fail("sanitize started while a request of the previous generation is in flight");
          end
        end
      end
    end else if (sanitize_open) begin
      if (sanitize_delay <= 1) begin
        sanitize_open <= 1'b0;
        sanitize_delay <= 0;
        ras_dcm_sanitize_done <= 1'b1;
      end else begin
        sanitize_delay <= sanitize_delay - 1;
      end
    end else if (sanitize_delay != 0) begin
      sanitize_delay <= sanitize_delay - 1;
    end
  end

  assign sf_dcm_flush_done = dcm_sf_flush_valid && (flush_delay == 1);

  always_ff @(posedge clk) begin
    if (dcm_sf_flush_valid) begin
      if (flush_delay == 0) begin
        flush_delay <= $urandom_range(2, 6);
        flush_count <= flush_count + 1;
      end else begin
        flush_delay <= flush_delay - 1;
      end
    end
  end

  // Issue a command and wait for its result
  task automatic run_command(input cmd_opcode_e opcode, input int block, input logic [7:0] owners,
                             input logic coherent, input ways_e ways, input int granule,
                             input cmd_result_e expected, input int sanitizes, input int flushes);
    int sanitize_before;
    int flush_before;
    int timeout;
    sanitize_before = sanitize_count;
    flush_before = flush_count;
    csr_dcm_cmd = '{
        opcode: opcode,
        block: BLOCK_IDX_W'(block),
        owners: owners,
        coherent: coherent,
        ways: ways,
        granule: GRANULE_W'(granule)
    };
    @(negedge clk);
    csr_dcm_cmd_valid = 1'b1;
    command_start = cycle;
    quiesce_expected = (opcode == CMD_RELEASE) || (opcode == CMD_MOVE);
    while (!dcm_csr_cmd_ready) @(negedge clk);
    @(negedge clk);
    csr_dcm_cmd_valid = 1'b0;
    timeout = 0;
    while (!dcm_csr_event_valid && (timeout < 5000)) begin
      @(negedge clk);
      timeout++;
    end
    if (!dcm_csr_event_valid) begin
      fail($sformatf("no result for opcode %0d block %0d", opcode, block));
      return;
    end
    if (dcm_csr_event.info[14:11] != expected) begin
      fail($sformatf(
           "opcode %0d block %0d: result %0d, expected %0d",
           opcode,
           block,
           dcm_csr_event.info[14:11],
           expected
           ));
    end
    if (dcm_csr_event.info[10:0] != BLOCK_IDX_W'(block)) fail("result names the wrong block");
    @(negedge clk);
    if (sanitize_count - sanitize_before != sanitizes) begin
      fail($sformatf(
           "opcode %0d block %0d: %0d sanitizes, expected %0d",
           opcode,
           block,
           sanitize_count - sanitize_before,
           sanitizes
           ));
    end
    if (flush_count - flush_before != flushes) begin
      fail($sformatf(
           "opcode %0d block %0d: %0d flushes, expected %0d",
           opcode,
           block,
           flush_count - flush_before,
           flushes
           ));
    end
    $display("%0t: opcode %0d block %0d result %0d", $time, opcode, block, expected);
  endtask

  // Read an entry through pipeline 1 as decode would and compare it with the model
  task automatic check_entry(input int block);
    @(negedge clk);
    directed_addr[1] = BLOCK_IDX_W'(block);
    directed_ren[1]  = 1'b1;
    #1;
    while (!dec_dcm_bt_ren[1]) @(negedge clk);
    @(negedge clk);
    directed_ren[1] = 1'b0;
    if (dcm_dec_bt_entry[1] !== model[block]) begin
      fail($sformatf("block %0d entry %h, expected %h", block, dcm_dec_bt_entry[1], model[block]));
    end
  endtask

  // Read a block during its sanitize and apply the WrBack rule of decode
  // The read is made while the sanitize is still open, because a read after done would see the
  // final state and prove nothing.
  task automatic check_sanitizing(input int block, input logic [7:0] owners);
    int waited;
    block_entry_t seen;
    logic wrback_accepted;
    waited = 0;
    while (!sanitize_open && (waited < 5000)) begin
      @(negedge clk);
      waited++;
    end
    if (!sanitize_open) begin
      fail($sformatf("block %0d: no sanitize to probe", block));
      return;
    end
    directed_addr[1] = BLOCK_IDX_W'(block);
    directed_ren[1]  = 1'b1;
    #1;
    while (!dec_dcm_bt_ren[1]) @(negedge clk);
    @(negedge clk);
    directed_ren[1] = 1'b0;
    seen = dcm_dec_bt_entry[1];
    if (!sanitize_open) begin
      fail($sformatf("block %0d: sanitize ended before the probe read returned", block));
      return;
    end
    wrback_accepted = ((seen.state == BLOCK_ASSIGNED) || (seen.state == BLOCK_REVOKING)) &&
        ((seen.owners & owners) != '0);
    if (seen.state != BLOCK_SANITIZING) begin
      fail($sformatf("block %0d reads state %0d during its sanitize, expected SANITIZING", block,
                     seen.state));
    end
    if (wrback_accepted) begin
      fail($sformatf("block %0d would accept a WrBack from an owner during its sanitize", block));
    end
    $display("%0t: block %0d reads state %0d during its sanitize", $time, block, seen.state);
  endtask

  task automatic check_lookup(input int block);
    @(negedge clk);
    ras_dcm_lookup_block = BLOCK_IDX_W'(block);
    ras_dcm_lookup_valid = 1'b1;
    @(negedge clk);
    ras_dcm_lookup_valid = 1'b0;
    while (!dcm_ras_lookup_valid) @(negedge clk);
    if (dcm_ras_lookup_entry !== model[block]) begin
      fail($sformatf(
           "lookup of block %0d gave %h, expected %h", block, dcm_ras_lookup_entry, model[block]));
    end
  endtask

  // Compare the blocks of a group through the scrub lookup
  task automatic check_group(input int block);
    for (int member = block - block % NUM_MPORTS; member < block - block % NUM_MPORTS + NUM_MPORTS;
         member++) begin
      check_lookup(member);
    end
  endtask

  // Compare the last sanitize request with the block and its interleave in the model
  task automatic check_sanitize(input int block);
    if (sanitize_block_seen != BLOCK_IDX_W'(block) || sanitize_ways_seen != model[block].ways ||
        sanitize_granule_seen != model[block].granule) begin
      fail($sformatf("sanitize of block %0d ways %0d granule %0d, expected %0d, %0d, %0d",
                     sanitize_block_seen, sanitize_ways_seen, sanitize_granule_seen, block,
                     model[block].ways, model[block].granule));
    end
  endtask

  // Add a block that was never sanitized and release it, which leaves it FREE and sanitized
  task automatic add_release(input int block);
    run_command(CMD_ADD, block, 8'h01, 1'b0, WAYS_1, 0, CMD_DONE, 1, 0);
    check_sanitize(block);
    run_command(CMD_RELEASE, block, 8'h00, 1'b0, WAYS_1, 0, CMD_DONE, 1, 0);
    model[block].unsanitized = 1'b0;
  endtask

  // Set the interleave of a group in the model, with the unsanitized mark it should carry
  function automatic void interleave_group(input int block, input ways_e ways, input int granule,
                                           input logic marked);
    for (int member = block - block % NUM_MPORTS; member < block - block % NUM_MPORTS + NUM_MPORTS;
         member++) begin
      model[member] = entry(BLOCK_FREE, 1'b0, 8'h00, ways, granule, marked);
    end
  endfunction

  // Add a free block and record it in the model
  task automatic add_block(input int block, input int sanitizes);
    run_command(CMD_ADD, block, 8'h01, 1'b0, WAYS_1, 0, CMD_DONE, sanitizes, 0);
    if (sanitizes != 0) check_sanitize(block);
    model[block].state = BLOCK_ASSIGNED;
    model[block].owners = 8'h01;
    model[block].unsanitized = 1'b0;
  endtask

  function automatic block_entry_t entry(input block_state_e state, input logic coherent,
                                         input logic [7:0] owners, input ways_e ways,
                                         input int granule, input logic unsanitized);
    return
    '{
        state: state,
        coherent: coherent,
        owners: owners,
        ways: ways,
        granule: GRANULE_W'(granule),
        unsanitized: unsanitized
    }
    ;
  endfunction

  initial begin
    int init_cycles;
    rst_n = 1'b0;
    csr_dcm_cmd_valid = 1'b0;
    csr_dcm_cmd = '0;
    ras_dcm_lookup_valid = 1'b0;
    ras_dcm_lookup_block = '0;
    directed_ren = '0;
    directed_addr = '0;
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      for (int slot = 0; slot < FLIGHT; slot++) flight_valid[pipe][slot] = 1'b0;
    end
    for (int block = 0; block < BT_BLOCKS; block++) begin
      model[block] = entry(BLOCK_FREE, 1'b0, 8'h00, WAYS_1, 0, 1'b1);
    end
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    $display("Clearing the table");
    init_cycles = 0;
    while (!dcm_init_done) begin
      @(posedge clk);
      init_cycles++;
    end
    if (init_cycles < BT_BLOCKS) fail("init finished before every entry was written");
    for (int block = 0; block < BT_BLOCKS; block += 7) check_entry(block);

    $display("Running commands under traffic");
    traffic_on = 1'b1;

    run_command(CMD_ADD, 5, 8'h03, 1'b1, WAYS_1, 0, CMD_DONE, 1, 0);
    if (sanitize_block_seen != 5 || sanitize_ways_seen != WAYS_1) fail("sanitize of block 5 wrong");
    model[5] = entry(BLOCK_ASSIGNED, 1'b1, 8'h03, WAYS_1, 0, 1'b0);
    check_entry(5);
    if (dcm_csr_host_coherent != 8'h03) fail("hosts 0 and 1 should own a coherent block");

    run_command(CMD_ADD, 5, 8'h04, 1'b0, WAYS_1, 0, CMD_ERR_NOT_FREE, 0, 0);
    run_command(CMD_SET_INTERLEAVE, 6, 8'h00, 1'b0, WAYS_2, 1, CMD_ERR_GROUP_BUSY, 0, 0);
    run_command(CMD_SET_INTERLEAVE, 9, 8'h00, 1'b0, ways_e'(2'd3), 1, CMD_ERR_BAD_WAYS, 0, 0);
    run_command(CMD_SET_INTERLEAVE, 9, 8'h00, 1'b0, WAYS_2, 5, CMD_ERR_BAD_GRANULE, 0, 0);

    run_command(CMD_SET_INTERLEAVE, 9, 8'h00, 1'b0, WAYS_4, 2, CMD_DONE, 0, 0);
    for (int block = 8; block < 12; block++) begin
      model[block] = entry(BLOCK_FREE, 1'b0, 8'h00, WAYS_4, 2, 1'b1);
      check_entry(block);
    end
    check_entry(12);

    run_command(CMD_ADD, 10, 8'h10, 1'b0, WAYS_1, 0, CMD_DONE, 1, 0);
    if (sanitize_ways_seen != WAYS_4 || sanitize_granule_seen != 2) fail("sanitize interleave");
    model[10] = entry(BLOCK_ASSIGNED, 1'b0, 8'h10, WAYS_4, 2, 1'b0);
    check_entry(10);
    check_lookup(10);

    run_command(CMD_SET_INTERLEAVE, 8, 8'h00, 1'b0, WAYS_2, 0, CMD_ERR_GROUP_BUSY, 0, 0);

    fork
      run_command(CMD_RELEASE, 5, 8'h00, 1'b0, WAYS_1, 0, CMD_DONE, 1, 1);
      check_sanitizing(5, 8'h03);
    join
    model[5] = entry(BLOCK_FREE, 1'b0, 8'h00, WAYS_1, 0, 1'b0);
    check_entry(5);
    check_lookup(5);
    if (dcm_csr_host_coherent != 8'h00) fail("no host should own a coherent block");

    run_command(CMD_ADD, 5, 8'h04, 1'b0, WAYS_1, 0, CMD_DONE, 0, 0);
    model[5] = entry(BLOCK_ASSIGNED, 1'b0, 8'h04, WAYS_1, 0, 1'b0);
    check_entry(5);

    fork
      run_command(CMD_MOVE, 10, 8'h20, 1'b1, WAYS_1, 0, CMD_DONE, 1, 0);
      check_sanitizing(10, 8'h10);
    join
    model[10] = entry(BLOCK_ASSIGNED, 1'b1, 8'h20, WAYS_4, 2, 1'b0);
    check_entry(10);
    if (dcm_csr_host_coherent != 8'h20) fail("host 5 should own a coherent block");

    fork
      run_command(CMD_MOVE, 10, 8'h01, 1'b0, WAYS_1, 0, CMD_DONE, 1, 1);
      check_sanitizing(10, 8'h20);
    join
    model[10] = entry(BLOCK_ASSIGNED, 1'b0, 8'h01, WAYS_4, 2, 1'b0);
    check_entry(10);
    if (dcm_csr_host_coherent != 8'h00) fail("move should drop the coherent owner");

    run_command(CMD_RELEASE, 7, 8'h00, 1'b0, WAYS_1, 0, CMD_ERR_NOT_ASSIGNED, 0, 0);
    run_command(CMD_MOVE, 5, 8'h00, 1'b0, WAYS_1, 0, CMD_ERR_NO_OWNER, 0, 0);
    run_command(CMD_ADD, 6, 8'h00, 1'b0, WAYS_1, 0, CMD_ERR_NO_OWNER, 0, 0);
    run_command(cmd_opcode_e'(3'd5), 6, 8'h01, 1'b0, WAYS_1, 0, CMD_ERR_BAD_OPCODE, 0, 0);
    run_command(CMD_ADD, 100, 8'h01, 1'b0, WAYS_1, 0, CMD_ERR_BAD_BLOCK, 0, 0);
    check_lookup(6);
    check_lookup(11);

    // A group with one sanitized block becomes unsanitized as a whole
    $display("Interleaving a group with one sanitized block");
    add_release(33);
    check_group(33);
    run_command(CMD_SET_INTERLEAVE, 32, 8'h00, 1'b0, WAYS_4, 1, CMD_DONE, 0, 0);
    interleave_group(32, WAYS_4, 1, 1'b1);
    check_group(32);
    add_block(33, 1);
    add_block(34, 1);
    check_group(32);

    // A group whose last block alone is marked, and a group sanitized throughout
    $display("Interleaving a group whose last block alone is marked");
    for (int block = 36; block < 43; block++) add_release(block);
    check_group(36);
    check_group(40);
    run_command(CMD_SET_INTERLEAVE, 42, 8'h00, 1'b0, WAYS_2, 3, CMD_DONE, 0, 0);
    interleave_group(40, WAYS_2, 3, 1'b1);
    check_group(40);

    $display("Interleaving a group whose blocks are all sanitized");
    run_command(CMD_SET_INTERLEAVE, 37, 8'h00, 1'b0, WAYS_2, 2, CMD_DONE, 0, 0);
    interleave_group(36, WAYS_2, 2, 1'b0);
    check_group(36);
    run_command(CMD_SET_INTERLEAVE, 39, 8'h00, 1'b0, WAYS_4, 4, CMD_DONE, 0, 0);
    interleave_group(36, WAYS_4, 4, 1'b0);
    check_group(36);
    add_block(40, 1);
    for (int block = 36; block < 40; block++) add_block(block, 0);
    check_group(36);
    check_group(40);

    // A refused interleave marks nothing
    $display("Refusing an interleave of a group with a marked block");
    for (int block = 44; block < 47; block++) add_release(block);
    add_block(45, 0);
    run_command(CMD_SET_INTERLEAVE, 44, 8'h00, 1'b0, WAYS_2, 1, CMD_ERR_GROUP_BUSY, 0, 0);
    check_group(44);
    add_block(44, 0);
    add_block(47, 1);
    check_group(44);

    traffic_on = 1'b0;
    repeat (50) @(posedge clk);
    for (int block = 0; block < 16; block++) check_entry(block);

    if (errors == 0) $display("PASS slv_dcm_smoke_tb");
    else $display("FAIL slv_dcm_smoke_tb: %0d errors", errors);
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL slv_dcm_smoke_tb: timeout");
    $finish;
  end

endmodule
