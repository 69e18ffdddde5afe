// Capacity manager back-to-back command test

module slv_dcm_queue_tb;
  import slv_pkg::*;

  localparam int unsigned NUM_HOSTS = 4;
  localparam int unsigned NUM_PIPES = 2;
  localparam int unsigned NUM_MPORTS = 4;
  localparam int unsigned BT_BLOCKS = 64;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned FLIGHT = 32;
  localparam int unsigned RANDOM_COMMANDS = 400;
  localparam longint WATCHDOG_CYCLES = 400_000;
  localparam logic [MAX_HOSTS-1:0] HOST_MASK = MAX_HOSTS'((1 << NUM_HOSTS) - 1);

  `include "slv_dcm_dut.svh"

  // Expected outcome of one accepted command
  typedef struct {
    dcm_cmd_t     cmd;
    cmd_result_e  result;
    int           sanitizes;
    int           flushes;
    ways_e        ways;
    int           granule;
    block_entry_t entry;
  } outcome_t;

  // Reference tables: queued holds every accepted command, done only those with a result
  block_entry_t model_queued[BT_BLOCKS];
  block_entry_t model_done[BT_BLOCKS];
  outcome_t expected[$];
  dcm_cmd_t script[$];
  cmd_result_e script_result[$];

  int errors = 0;
  longint cycle = 0;
  bit traffic_on = 1'b0;
  bit paced = 1'b0;
  int accepted = 0;
  int results = 0;
  int back_to_back = 0;
  int sanitize_seen = 0;
  int flush_seen = 0;
  int result_count[16];

  // Command queue in front of the manager
  dcm_cmd_t queue_cmd[QUEUE_DEPTH];
  int queue_head = 0;
  int queue_count = 0;

  // Pipeline model
  bit flight_valid[NUM_PIPES][FLIGHT];
  bit flight_gen[NUM_PIPES][FLIGHT];
  int flight_age[NUM_PIPES][FLIGHT];
  int flight_life[NUM_PIPES][FLIGHT];
  logic hold_prev;
  logic [NUM_PIPES-1:0] random_ren;
  logic [NUM_PIPES-1:0][BLOCK_IDX_W-1:0] random_addr;
  logic [NUM_PIPES-1:0] directed_ren;
  logic [NUM_PIPES-1:0][BLOCK_IDX_W-1:0] directed_addr;

  // Sanitize and flush responders
  int sanitize_delay = 0;
  bit sanitize_open = 1'b0;
  int flush_delay = 0;

  initial clk = 1'b0;
  always #5 clk = !clk;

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

  function automatic dcm_cmd_t command(input int opcode, input int block,
                                       input logic [MAX_HOSTS-1:0] owners, input logic coherent,
                                       input int ways, input int granule);
    return
    '{
        opcode: cmd_opcode_e'(opcode),
        block: BLOCK_IDX_W'(block),
        owners: owners,
        coherent: coherent,
        ways: ways_e'(ways),
        granule: GRANULE_W'(granule)
    }
    ;
  endfunction

  // Apply one command to the queued-order table in the order of the Register reference checks
  function automatic outcome_t apply(input dcm_cmd_t cmd);
    outcome_t outcome;
    logic [MAX_HOSTS-1:0] owners;
    int block;
    int group_base;
    logic group_marked;
    owners = cmd.owners & HOST_MASK;
    block = int'(cmd.block);
    outcome.cmd = cmd;
    outcome.result = CMD_DONE;
    outcome.sanitizes = 0;
    outcome.flushes = 0;
    outcome.ways = WAYS_1;
    outcome.granule = 0;
    outcome.entry = '0;

    if (int'(cmd.opcode) > 3) begin
      outcome.result = CMD_ERR_BAD_OPCODE;
    end else if (block >= BT_BLOCKS) begin
      outcome.result = CMD_ERR_BAD_BLOCK;
    end else if ((cmd.opcode == CMD_ADD || cmd.opcode == CMD_MOVE) && owners == '0) begin
      outcome.result = CMD_ERR_NO_OWNER;
    end else if (cmd.opcode == CMD_SET_INTERLEAVE) begin
      group_base = block - (block % NUM_MPORTS);
      if (int'(cmd.ways) == 3 || (1 << int'(cmd.ways)) > NUM_MPORTS) begin
        outcome.result = CMD_ERR_BAD_WAYS;
      end else if (int'(cmd.granule) > 4) begin
        outcome.result = CMD_ERR_BAD_GRANULE;
      end else begin
        group_marked = 1'b0;
        for (int member = 0; member < NUM_MPORTS; member++) begin
          if (model_queued[group_base+member].state != BLOCK_FREE) begin
            outcome.result = CMD_ERR_GROUP_BUSY;
          end
          group_marked |= model_queued[group_base+member].unsanitized;
        end

        // Mark the whole group unsanitized when one block of it is
        if (outcome.result == CMD_DONE) begin
          outcome.entry.unsanitized = group_marked;
          for (int member = 0; member < NUM_MPORTS; member++) begin
            model_queued[group_base+member].ways = cmd.ways;
            model_queued[group_base+member].granule = cmd.granule;
            model_queued[group_base+member].unsanitized = group_marked;
          end
        end
      end
    end else if (cmd.opcode == CMD_ADD) begin
      if (model_queued[block].state != BLOCK_FREE) begin
        outcome.result = CMD_ERR_NOT_FREE;
      end else begin
        outcome.sanitizes = model_queued[block].unsanitized ? 1 : 0;
        outcome.ways = model_queued[block].ways;
        outcome.granule = int'(model_queued[block].granule);
        model_queued[block].state = BLOCK_ASSIGNED;
        model_queued[block].coherent = cmd.coherent;
        model_queued[block].owners = owners;
        model_queued[block].unsanitized = 1'b0;
      end
    end else begin
      if (model_queued[block].state != BLOCK_ASSIGNED) begin
        outcome.result = CMD_ERR_NOT_ASSIGNED;
      end else begin
        outcome.sanitizes = 1;
        outcome.flushes = model_queued[block].coherent ? 1 : 0;
        outcome.ways = model_queued[block].ways;
        outcome.granule = int'(model_queued[block].granule);
        if (cmd.opcode == CMD_RELEASE) begin
          model_queued[block].state = BLOCK_FREE;
          model_queued[block].coherent = 1'b0;
          model_queued[block].owners = '0;
        end else begin
          model_queued[block].coherent = cmd.coherent;
          model_queued[block].owners   = owners;
        end
        model_queued[block].unsanitized = 1'b0;
      end
    end
    return outcome;
  endfunction

  // Feed the manager from the queue and fill the queue from the script
  assign csr_dcm_cmd_valid = (queue_count != 0);
  assign csr_dcm_cmd = queue_cmd[queue_head];

  always @(posedge clk) begin
    bit take;
    bit push;
    take = csr_dcm_cmd_valid && dcm_csr_cmd_ready;
    push = (script.size() != 0) && (queue_count < QUEUE_DEPTH) &&
        (!paced || ((queue_count == 0) && (expected.size() == 0) && ($urandom_range(0, 3) == 0)));
    if (push) begin
      queue_cmd[(queue_head+queue_count)%QUEUE_DEPTH] <= script.pop_front();
    end
    if (take) queue_head <= (queue_head + 1) % QUEUE_DEPTH;
    queue_count <= queue_count + (push ? 1 : 0) - (take ? 1 : 0);
  end

  // Record each accepted command and check each result against the oldest one
  always @(posedge clk) begin
    outcome_t outcome;
    logic [NUM_HOSTS-1:0] coherent_hosts;
    int block;
    cycle <= cycle + 1;

    if (rst_n && dcm_csr_event_valid) begin
      results++;
      if (dcm_csr_cmd_ready && csr_dcm_cmd_valid) back_to_back++;
      if (dcm_csr_event.code != EVT_CMD_RESULT) fail("event code is not a command result");
      if (expected.size() == 0) begin
        fail("command result without an accepted command");
      end else begin
        outcome = expected.pop_front();
        result_count[outcome.result]++;
        if (dcm_csr_event.info[14:11] != 4'(outcome.result) ||
            dcm_csr_event.info[10:0] != outcome.cmd.block) begin
          fail($sformatf(
               "result %0d for block %0d, expected result %0d for block %0d (opcode %0d)",
               dcm_csr_event.info[14:11],
               dcm_csr_event.info[10:0],
               outcome.result,
               outcome.cmd.block,
               outcome.cmd.opcode
               ));
        end
        if (sanitize_seen != outcome.sanitizes || flush_seen != outcome.flushes) begin
          fail($sformatf(
               "block %0d opcode %0d: %0d sanitizes and %0d flushes, expected %0d and %0d",
               outcome.cmd.block,
               outcome.cmd.opcode,
               sanitize_seen,
               flush_seen,
               outcome.sanitizes,
               outcome.flushes
               ));
        end
        if (outcome.result == CMD_DONE) begin
          block = int'(outcome.cmd.block);
          if (outcome.cmd.opcode == CMD_SET_INTERLEAVE) begin
            for (int member = 0; member < NUM_MPORTS; member++) begin
              model_done[block-(block%NUM_MPORTS)+member].ways = outcome.cmd.ways;
              model_done[block-(block%NUM_MPORTS)+member].granule = outcome.cmd.granule;
              model_done[block-(block%NUM_MPORTS)+member].unsanitized = outcome.entry.unsanitized;
            end
          end else begin
            model_done[block] = outcome.entry;
          end
        end
        coherent_hosts = '0;
        for (int index = 0; index < BT_BLOCKS; index++) begin
          if (model_done[index].state == BLOCK_ASSIGNED && model_done[index].coherent) begin
            coherent_hosts |= model_done[index].owners[NUM_HOSTS-1:0];
          end
        end
        if (dcm_csr_host_coherent != coherent_hosts) begin
          fail($sformatf(
               "coherent hosts %b after block %0d, expected %b",
               dcm_csr_host_coherent,
               outcome.cmd.block,
               coherent_hosts
               ));
        end
      end
      sanitize_seen = 0;
      flush_seen = 0;
    end

    if (rst_n && csr_dcm_cmd_valid && dcm_csr_cmd_ready) begin
      accepted++;
      outcome = apply(csr_dcm_cmd);
      if (outcome.result == CMD_DONE && outcome.cmd.opcode != CMD_SET_INTERLEAVE) begin
        outcome.entry = model_queued[int'(csr_dcm_cmd.block)];
      end
      expected.push_back(outcome);
      if (expected.size() > 1) begin
        fail($sformatf(
             "block %0d taken while %0d commands await a result",
             csr_dcm_cmd.block,
             expected.size() - 1
             ));
      end
    end

    if (dcm_ras_sanitize_valid && ras_dcm_sanitize_ready) begin
      sanitize_seen++;
      if (expected.size() == 0) begin
        fail("sanitize without a command");
      end else if (dcm_ras_sanitize_block != expected[0].cmd.block ||
                   dcm_ras_sanitize_ways != expected[0].ways ||
                   int'(dcm_ras_sanitize_granule) != expected[0].granule) begin
        fail($sformatf(
             "sanitize of block %0d ways %0d granule %0d, expected %0d, %0d, %0d",
             dcm_ras_sanitize_block,
             dcm_ras_sanitize_ways,
             dcm_ras_sanitize_granule,
             expected[0].cmd.block,
             expected[0].ways,
             expected[0].granule
             ));
      end
    end

    if (sf_dcm_flush_done) begin
      flush_seen++;
      if (expected.size() == 0 || dcm_sf_flush_block != expected[0].cmd.block) begin
        fail($sformatf("flush of block %0d outside its command", dcm_sf_flush_block));
      end
    end
  end

  // Model decode reads and their generation stamps
  always_ff @(posedge clk) hold_prev <= dcm_qos_hold;

  always_comb begin
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      dec_dcm_bt_ren[pipe]  = (directed_ren[pipe] || random_ren[pipe]) && !hold_prev && rst_n;
      dec_dcm_bt_addr[pipe] = directed_ren[pipe] ? directed_addr[pipe] : random_addr[pipe];
    end
  end

  always @(posedge clk) begin
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      random_ren[pipe]  <= traffic_on && ($urandom_range(0, 2) != 0);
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
            flight_life[pipe][slot]  <= $urandom_range(2, 24);
            break;
          end
        end
      end
    end
  end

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

  // Answer sanitize and flush requests after random delays
  assign ras_dcm_sanitize_ready = !sanitize_open && (sanitize_delay == 0);

  always @(posedge clk) begin
    ras_dcm_sanitize_done <= 1'b0;
    if (dcm_ras_sanitize_valid && ras_dcm_sanitize_ready) begin
      sanitize_open  <= 1'b1;
      sanitize_delay <= $urandom_range(1, 12);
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

  always @(posedge clk) begin
    if (sf_dcm_flush_done) begin
      flush_delay <= 0;
    end else if (dcm_sf_flush_valid) begin
      if (flush_delay == 0) flush_delay <= $urandom_range(2, 5);
      else flush_delay <= flush_delay - 1;
    end
  end

  // Push a command with the result a reader of the Register reference expects
  task automatic push(input dcm_cmd_t cmd, input cmd_result_e result);
    script.push_back(cmd);
    script_result.push_back(result);
  endtask

  // Wait until every scripted command has its result
  task automatic drain(input string phase);
    while (script.size() != 0 || queue_count != 0 || expected.size() != 0) @(posedge clk);
    $display("%0t: %s done, %0d commands taken, %0d results, %0d taken with a result", $time,
             phase, accepted, results, back_to_back);
  endtask

  // Compare every entry through both decode ports and the scrub lookup
  task automatic check_table();
    block_entry_t seen;
    for (int block = 0; block < BT_BLOCKS; block++) begin
      for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
        @(negedge clk);
        directed_addr[pipe] = BLOCK_IDX_W'(block);
        directed_ren[pipe]  = 1'b1;
        #1;
        while (!dec_dcm_bt_ren[pipe]) @(negedge clk);
        @(negedge clk);
        directed_ren[pipe] = 1'b0;
        if (dcm_dec_bt_entry[pipe] !== model_done[block]) begin
          fail($sformatf(
               "pipe %0d block %0d entry %h, expected %h",
               pipe,
               block,
               dcm_dec_bt_entry[pipe],
               model_done[block]
               ));
        end
      end
      @(negedge clk);
      ras_dcm_lookup_block = BLOCK_IDX_W'(block);
      ras_dcm_lookup_valid = 1'b1;
      @(negedge clk);
      ras_dcm_lookup_valid = 1'b0;
      while (!dcm_ras_lookup_valid) @(negedge clk);
      seen = dcm_ras_lookup_entry;
      if (seen !== model_done[block]) begin
        fail($sformatf("lookup of block %0d gave %h, expected %h", block, seen, model_done[block]));
      end
    end
  endtask

  // Check the hand-written results against the reference model
  task automatic check_script_results(input int first, input int count);
    outcome_t outcome;
    for (int index = 0; index < count; index++) begin
      outcome = apply(script[first+index]);
      if (outcome.result != script_result[first+index]) begin
        fail($sformatf(
             "model gives result %0d for scripted command %0d, expected %0d",
             outcome.result,
             index,
             script_result[first+index]
             ));
      end
    end
  endtask

  initial begin
    int opcode;
    int block;
    rst_n = 1'b0;
    ras_dcm_lookup_valid = 1'b0;
    ras_dcm_lookup_block = '0;
    directed_ren = '0;
    directed_addr = '0;
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      for (int slot = 0; slot < FLIGHT; slot++) flight_valid[pipe][slot] = 1'b0;
    end
    for (int index = 0; index < BT_BLOCKS; index++) begin
      model_queued[index] = entry(BLOCK_FREE, 1'b0, '0, WAYS_1, 0, 1'b1);
      model_done[index]   = model_queued[index];
    end
    foreach (result_count[index]) result_count[index] = 0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    $display("Clearing the table");
    while (!dcm_init_done) @(posedge clk);
    traffic_on = 1'b1;

    // Queue a burst whose results depend on the commands ahead of them
    $display("Running a directed burst");
    push(command(0, 3, 8'h01, 1'b1, 0, 0), CMD_DONE);
    push(command(0, 3, 8'h02, 1'b0, 0, 0), CMD_ERR_NOT_FREE);
    push(command(3, 1, 8'h00, 1'b0, 1, 1), CMD_ERR_GROUP_BUSY);
    push(command(6, 1, 8'h01, 1'b0, 0, 0), CMD_ERR_BAD_OPCODE);
    push(command(3, 5, 8'h00, 1'b0, 2, 3), CMD_DONE);
    push(command(0, 6, 8'hf0, 1'b0, 0, 0), CMD_ERR_NO_OWNER);
    push(command(0, 6, 8'hf4, 1'b1, 0, 0), CMD_DONE);
    push(command(2, 3, 8'h08, 1'b0, 0, 0), CMD_DONE);
    push(command(1, 3, 8'h00, 1'b0, 0, 0), CMD_DONE);
    push(command(0, 3, 8'h01, 1'b0, 0, 0), CMD_DONE);
    push(command(0, 200, 8'h01, 1'b0, 0, 0), CMD_ERR_BAD_BLOCK);
    push(command(3, 9, 8'h00, 1'b0, 3, 0), CMD_ERR_BAD_WAYS);
    push(command(3, 9, 8'h00, 1'b0, 2, 5), CMD_ERR_BAD_GRANULE);
    push(command(1, 9, 8'h00, 1'b0, 0, 0), CMD_ERR_NOT_ASSIGNED);
    push(command(1, 6, 8'h00, 1'b0, 0, 0), CMD_DONE);
    push(command(3, 4, 8'h00, 1'b0, 1, 4), CMD_DONE);
    push(command(0, 7, 8'h03, 1'b1, 0, 0), CMD_DONE);
    push(command(2, 7, 8'h0c, 1'b1, 0, 0), CMD_DONE);
    push(command(1, 7, 8'h00, 1'b0, 0, 0), CMD_DONE);
    check_script_results(0, script.size());
    for (int index = 0; index < BT_BLOCKS; index++) begin
      model_queued[index] = model_done[index];
    end
    drain("directed burst");

    // Queue random commands as fast as the queue takes them
    $display("Running %0d random commands back to back", RANDOM_COMMANDS);
    for (int index = 0; index < RANDOM_COMMANDS; index++) begin
      opcode = ($urandom_range(0, 40) == 0) ? $urandom_range(4, 7) : $urandom_range(0, 3);
      block = ($urandom_range(0, 30) == 0) ? $urandom_range(BT_BLOCKS, 2047) :
          $urandom_range(0, 15);
      script.push_back(command(
                       opcode,
                       block,
                       MAX_HOSTS'($urandom_range(
                           0, 255
                       )),
                       1'($urandom_range(
                           0, 1
                       )),
                       $urandom_range(
                           0, 3
                       ),
                       $urandom_range(
                           0, 5)
                       ));
    end
    drain("random burst");

    // Queue random commands one at a time with idle gaps
    $display("Running %0d random commands with gaps", RANDOM_COMMANDS / 4);
    paced = 1'b1;
    for (int index = 0; index < RANDOM_COMMANDS / 4; index++) begin
      script.push_back(command(
                       $urandom_range(
                           0, 3
                       ),
                       $urandom_range(
                           0, 15
                       ),
                       MAX_HOSTS'($urandom_range(
                           0, 255
                       )),
                       1'($urandom_range(
                           0, 1
                       )),
                       $urandom_range(
                           0, 2
                       ),
                       $urandom_range(
                           0, 4)
                       ));
    end
    drain("paced commands");

    traffic_on = 1'b0;
    repeat (40) @(posedge clk);
    $display("Comparing the table");
    check_table();

    $display("Results: %0d done, %0d not free, %0d not assigned, %0d group busy, %0d bad ways",
             result_count[CMD_DONE], result_count[CMD_ERR_NOT_FREE],
             result_count[CMD_ERR_NOT_ASSIGNED], result_count[CMD_ERR_GROUP_BUSY],
             result_count[CMD_ERR_BAD_WAYS]);
    $display("Results: %0d bad granule, %0d no owner, %0d bad opcode, %0d bad block",
             result_count[CMD_ERR_BAD_GRANULE], result_count[CMD_ERR_NO_OWNER],
             result_count[CMD_ERR_BAD_OPCODE], result_count[CMD_ERR_BAD_BLOCK]);

    // Fail a run that never took a command in the cycle of a result, because it tested nothing
    if (back_to_back == 0) fail("no command was taken in the cycle of the previous result");
    for (int index = 0; index < 9; index++) begin
      if (result_count[index] == 0) fail($sformatf("result %0d never seen", index));
    end
    if (accepted != results) fail($sformatf("%0d commands, %0d results", accepted, results));

    if (errors == 0) $display("PASS slv_dcm_queue_tb");
    else $display("FAIL slv_dcm_queue_tb: %0d errors", errors);
    $finish;
  end

  // Stop a run that hangs
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL slv_dcm_queue_tb: no end after %0d cycles", WATCHDOG_CYCLES);
      $finish;
    end
  end

endmodule
