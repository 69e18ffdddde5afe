// Capacity manager interleave group sanitize test

module slv_dcm_group_sanitize_tb;
  import slv_pkg::*;

  localparam int unsigned NUM_HOSTS = 4;
  localparam int unsigned NUM_PIPES = 2;
  localparam int unsigned NUM_MPORTS = 4;
  localparam int unsigned BT_BLOCKS = 64;
  localparam longint WATCHDOG_CYCLES = 100_000;
  localparam logic [MAX_HOSTS-1:0] HOST_MASK = MAX_HOSTS'((1 << NUM_HOSTS) - 1);

  `include "slv_dcm_dut.svh"

  // Expected outcome of one command
  typedef struct {
    cmd_result_e result;
    int          sanitizes;
    int          flushes;
    ways_e       ways;
    int          granule;
  } outcome_t;

  // Reference table
  block_entry_t model[BT_BLOCKS];

  int errors = 0;
  longint cycle = 0;
  int checks = 0;

  // Sanitize and flush observations
  int sanitize_count = 0;
  int flush_count = 0;
  logic [BLOCK_IDX_W-1:0] sanitize_block_seen;
  ways_e sanitize_ways_seen;
  logic [GRANULE_W-1:0] sanitize_granule_seen;
  int sanitize_delay = 0;
  bit sanitize_open = 1'b0;
  int flush_delay = 0;

  initial clk = 1'b0;
  always #5 clk = !clk;

  always_ff @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    $display("ERROR %0t: %s", $time, message);
  endtask

  function automatic block_entry_t entry(input block_state_e state, input logic coherent,
                                         input logic [MAX_HOSTS-1:0] owners, input ways_e ways,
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

  // No decode traffic, so revocations drain at once
  assign dec_dcm_bt_ren   = '0;
  assign dec_dcm_bt_addr  = '0;
  assign dec_dcm_gen_busy = '0;
  assign trk_dcm_gen_busy = '0;

  // Answer sanitize requests after random delays
  assign ras_dcm_sanitize_ready = !sanitize_open && (sanitize_delay == 0);

  always_ff @(posedge clk) begin
    ras_dcm_sanitize_done <= 1'b0;
    if (dcm_ras_sanitize_valid && ras_dcm_sanitize_ready) begin
      sanitize_open <= 1'b1;
      sanitize_delay <= $urandom_range(2, 12);
      sanitize_count <= sanitize_count + 1;
      sanitize_block_seen <= dcm_ras_sanitize_block;
      sanitize_ways_seen <= dcm_ras_sanitize_ways;
      sanitize_granule_seen <= dcm_ras_sanitize_granule;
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

  // Answer flush requests
  assign sf_dcm_flush_done = dcm_sf_flush_valid && (flush_delay == 1);

  always_ff @(posedge clk) begin
    if (sf_dcm_flush_done) begin
      flush_delay <= 0;
    end else if (dcm_sf_flush_valid) begin
      if (flush_delay == 0) begin
        flush_delay <= $urandom_range(2, 5);
        flush_count <= flush_count + 1;
      end else begin
        flush_delay <= flush_delay - 1;
      end
    end
  end

  // Apply one command to the reference table
  // SET_INTERLEAVE marks every block of the group unsanitized if one of them is marked, because
  // the new interleave places each block on channel lines that other blocks held before.
  function automatic outcome_t apply(input dcm_cmd_t cmd);
    outcome_t outcome;
    logic [MAX_HOSTS-1:0] owners;
    int block;
    int group_base;
    logic group_marked;
    owners = cmd.owners & HOST_MASK;
    block = int'(cmd.block);
    outcome.result = CMD_DONE;
    outcome.sanitizes = 0;
    outcome.flushes = 0;
    outcome.ways = WAYS_1;
    outcome.granule = 0;

    unique case (cmd.opcode)
      CMD_ADD: begin
        if (owners == '0) begin
          outcome.result = CMD_ERR_NO_OWNER;
        end else if (model[block].state != BLOCK_FREE) begin
          outcome.result = CMD_ERR_NOT_FREE;
        end else begin
          outcome.sanitizes = model[block].unsanitized ? 1 : 0;
          outcome.ways = model[block].ways;
          outcome.granule = int'(model[block].granule);
          model[block].state = BLOCK_ASSIGNED;
          model[block].coherent = cmd.coherent;
          model[block].owners = owners;
          model[block].unsanitized = 1'b0;
        end
      end
      CMD_RELEASE: begin
        if (model[block].state != BLOCK_ASSIGNED) begin
          outcome.result = CMD_ERR_NOT_ASSIGNED;
        end else begin
          outcome.sanitizes = 1;
          outcome.flushes = model[block].coherent ? 1 : 0;
          outcome.ways = model[block].ways;
          outcome.granule = int'(model[block].granule);
          model[block] = entry(BLOCK_FREE, 1'b0, '0, model[block].ways,
                               int'(model[block].granule), 1'b0);
        end
      end
      CMD_SET_INTERLEAVE: begin
        group_base = block - (block % NUM_MPORTS);
        group_marked = 1'b0;
        for (int member = 0; member < NUM_MPORTS; member++) begin
          if (model[group_base+member].state != BLOCK_FREE) outcome.result = CMD_ERR_GROUP_BUSY;
          group_marked |= model[group_base+member].unsanitized;
        end
        if (outcome.result == CMD_DONE) begin
          for (int member = 0; member < NUM_MPORTS; member++) begin
            model[group_base+member].ways = cmd.ways;
            model[group_base+member].granule = cmd.granule;
            model[group_base+member].unsanitized = group_marked;
          end
        end
      end
      default: begin
        errors++;
        $display("ERROR %0t: opcode %0d is not modelled by this test", $time, cmd.opcode);
      end
    endcase
    return outcome;
  endfunction

  // Issue a command, wait for its result and compare it with the model and the script
  task automatic run_command(input cmd_opcode_e opcode, input int block, input logic coherent,
                             input ways_e ways, input int granule, input cmd_result_e expected,
                             input int expected_sanitizes);
    dcm_cmd_t cmd;
    outcome_t outcome;
    int sanitize_before;
    int flush_before;
    int waited;
    cmd = '{
        opcode: opcode,
        block: BLOCK_IDX_W'(block),
        owners: (opcode == CMD_ADD) ? MAX_HOSTS'(1 << (block % NUM_HOSTS)) : '0,
        coherent: coherent,
        ways: ways,
        granule: GRANULE_W'(granule)
    };
    outcome = apply(cmd);

    // Check the script against the model
    if (outcome.result != expected || outcome.sanitizes != expected_sanitizes) begin
      fail($sformatf(
           "script expects result %0d and %0d sanitizes for opcode %0d block %0d, model %0d and %0d",
           expected,
           expected_sanitizes,
           opcode,
           block,
           outcome.result,
           outcome.sanitizes
           ));
    end

    // Issue the command
    sanitize_before = sanitize_count;
    flush_before = flush_count;
    @(negedge clk);
    csr_dcm_cmd = cmd;
    csr_dcm_cmd_valid = 1'b1;
    while (!dcm_csr_cmd_ready) @(negedge clk);
    @(negedge clk);
    csr_dcm_cmd_valid = 1'b0;

    // Wait for the result
    waited = 0;
    while (!dcm_csr_event_valid && (waited < 5000)) begin
      @(negedge clk);
      waited++;
    end
    if (!dcm_csr_event_valid) begin
      fail($sformatf("no result for opcode %0d block %0d", opcode, block));
      return;
    end
    if (dcm_csr_event.info[14:11] != 4'(outcome.result)) begin
      fail($sformatf(
           "opcode %0d block %0d: result %0d, expected %0d",
           opcode,
           block,
           dcm_csr_event.info[14:11],
           outcome.result
           ));
    end
    if (dcm_csr_event.info[10:0] != BLOCK_IDX_W'(block)) fail("result names the wrong block");
    @(negedge clk);

    // Compare the sanitize and flush requests
    if (sanitize_count - sanitize_before != outcome.sanitizes) begin
      fail($sformatf(
           "opcode %0d block %0d: %0d sanitizes, expected %0d",
           opcode,
           block,
           sanitize_count - sanitize_before,
           outcome.sanitizes
           ));
    end else if (outcome.sanitizes != 0) begin
      if (sanitize_block_seen != BLOCK_IDX_W'(block) || sanitize_ways_seen != outcome.ways ||
          int'(sanitize_granule_seen) != outcome.granule) begin
        fail($sformatf(
             "sanitize of block %0d ways %0d granule %0d, expected %0d, %0d, %0d",
             sanitize_block_seen,
             sanitize_ways_seen,
             sanitize_granule_seen,
             block,
             outcome.ways,
             outcome.granule
             ));
      end
    end
    if (flush_count - flush_before != outcome.flushes) begin
      fail($sformatf(
           "opcode %0d block %0d: %0d flushes, expected %0d",
           opcode,
           block,
           flush_count - flush_before,
           outcome.flushes
           ));
    end
    checks++;
    $display("%0t: opcode %0d block %0d result %0d, %0d sanitizes", $time, opcode, block,
             outcome.result, sanitize_count - sanitize_before);
  endtask

  // Read every entry of a group through the scrub lookup and compare it with the model
  task automatic check_group(input int block);
    int group_base;
    block_entry_t seen;
    group_base = block - (block % NUM_MPORTS);
    for (int member = 0; member < NUM_MPORTS; member++) begin
      @(negedge clk);
      ras_dcm_lookup_block = BLOCK_IDX_W'(group_base + member);
      ras_dcm_lookup_valid = 1'b1;
      @(negedge clk);
      ras_dcm_lookup_valid = 1'b0;
      while (!dcm_ras_lookup_valid) @(negedge clk);
      seen = dcm_ras_lookup_entry;
      if (seen !== model[group_base+member]) begin
        fail($sformatf(
             "lookup of block %0d gave %h, expected %h",
             group_base + member,
             seen,
             model[group_base+member]
             ));
      end
      checks++;
    end
  endtask

  initial begin
    rst_n = 1'b0;
    csr_dcm_cmd_valid = 1'b0;
    csr_dcm_cmd = '0;
    ras_dcm_lookup_valid = 1'b0;
    ras_dcm_lookup_block = '0;
    for (int block = 0; block < BT_BLOCKS; block++) begin
      model[block] = entry(BLOCK_FREE, 1'b0, '0, WAYS_1, 0, 1'b1);
    end
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    $display("Clearing the table");
    while (!dcm_init_done) @(posedge clk);

    // Sanitize one block of group 8 to 11, then interleave the group
    $display("Interleaving a group with one sanitized block");
    run_command(CMD_ADD, 9, 1'b0, WAYS_1, 0, CMD_DONE, 1);
    run_command(CMD_RELEASE, 9, 1'b0, WAYS_1, 0, CMD_DONE, 1);
    check_group(9);
    run_command(CMD_SET_INTERLEAVE, 8, 1'b0, WAYS_4, 1, CMD_DONE, 0);
    check_group(8);
    run_command(CMD_ADD, 9, 1'b0, WAYS_1, 0, CMD_DONE, 1);
    run_command(CMD_ADD, 10, 1'b0, WAYS_1, 0, CMD_DONE, 1);
    check_group(8);

    // Sanitize blocks 20 to 22 and every block of group 16 to 19
    $display("Sanitizing blocks 16 to 22");
    for (int block = 16; block < 23; block++) begin
      run_command(CMD_ADD, block, 1'b0, WAYS_1, 0, CMD_DONE, 1);
      run_command(CMD_RELEASE, block, 1'b0, WAYS_1, 0, CMD_DONE, 1);
    end
    check_group(16);
    check_group(20);

    // Interleave group 20 to 23, whose last block alone is marked
    $display("Interleaving a group whose last block alone is marked");
    run_command(CMD_SET_INTERLEAVE, 22, 1'b0, WAYS_2, 3, CMD_DONE, 0);
    check_group(20);

    // Interleave the sanitized group straight after the marked one
    $display("Interleaving a group whose blocks are all sanitized");
    run_command(CMD_SET_INTERLEAVE, 17, 1'b0, WAYS_2, 2, CMD_DONE, 0);
    check_group(16);
    run_command(CMD_SET_INTERLEAVE, 19, 1'b0, WAYS_4, 4, CMD_DONE, 0);
    check_group(16);

    // Add blocks of both groups
    run_command(CMD_ADD, 20, 1'b0, WAYS_1, 0, CMD_DONE, 1);
    for (int block = 16; block < 20; block++) begin
      run_command(CMD_ADD, block, 1'b0, WAYS_1, 0, CMD_DONE, 0);
    end
    check_group(16);
    check_group(20);

    // Check that a refused interleave marks nothing
    $display("Refusing an interleave of a group with a marked block");
    for (int block = 24; block < 27; block++) begin
      run_command(CMD_ADD, block, 1'b0, WAYS_1, 0, CMD_DONE, 1);
      run_command(CMD_RELEASE, block, 1'b0, WAYS_1, 0, CMD_DONE, 1);
    end
    run_command(CMD_ADD, 25, 1'b0, WAYS_1, 0, CMD_DONE, 0);
    run_command(CMD_SET_INTERLEAVE, 24, 1'b0, WAYS_2, 1, CMD_ERR_GROUP_BUSY, 0);
    check_group(24);
    run_command(CMD_ADD, 24, 1'b0, WAYS_1, 0, CMD_DONE, 0);
    run_command(CMD_ADD, 27, 1'b0, WAYS_1, 0, CMD_DONE, 1);

    $display("%0d checks, %0d sanitizes, %0d flushes", checks, sanitize_count, flush_count);
    if (errors == 0) $display("PASS slv_dcm_group_sanitize_tb");
    else $display("FAIL slv_dcm_group_sanitize_tb: %0d errors", errors);
    $finish;
  end

  // Stop a run that hangs
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL slv_dcm_group_sanitize_tb: no end after %0d cycles", WATCHDOG_CYCLES);
      $finish;
    end
  end

endmodule
