// Credit channel test case

module tb_slv_credit_case #(
    parameter int unsigned CREDITS = 8,
    parameter int unsigned FREE_W = 2,
    parameter int unsigned CYCLES = 4000,
    parameter int unsigned SEED = 1
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned COUNT_W = $clog2(CREDITS + 1);
  localparam int unsigned MAX_FREE = (1 << FREE_W) - 1;

  logic rst_n;
  logic crd_init;
  logic [FREE_W-1:0] crd_free_count;
  logic crd_return;
  logic crd_consume;
  logic crd_available;
  logic [COUNT_W-1:0] crd_count;

  // Receiver and sender of one channel
  slv_credit_rx #(
      .CREDITS(CREDITS),
      .FREE_W (FREE_W)
  ) u_rx (
      .clk(clk),
      .rst_n(rst_n),
      .crd_init(crd_init),
      .crd_free_count(crd_free_count),
      .crd_return(crd_return)
  );

  slv_credit_tx #(
      .MAX_CREDITS(CREDITS)
  ) u_tx (
      .clk(clk),
      .rst_n(rst_n),
      .crd_init(crd_init),
      .crd_return(crd_return),
      .crd_consume(crd_consume),
      .crd_available(crd_available),
      .crd_count(crd_count)
  );

  // Reference state of the channel
  int unsigned model_pending;
  int unsigned model_count;
  int unsigned buffers_used;
  int unsigned returns_seen;
  int unsigned sends;
  int unsigned inits;
  int unsigned resets;
  int unsigned full_grants;

  function automatic void report_error(int unsigned cycle, string message);
    errors++;
    if (errors <= 5) $display("FAIL: credit channel %0d cycle %0d: %s", CREDITS, cycle, message);
  endfunction

  // Compare outputs with the model before the coming edge
  function automatic void check_outputs(int unsigned cycle);
    bit expected_return;
    expected_return = (model_pending != 0) && !crd_init;
    if (crd_return !== expected_return) begin
      report_error(cycle, $sformatf("crd_return %b, expected %b", crd_return, expected_return));
    end
    if (32'(crd_count) != model_count) begin
      report_error(cycle, $sformatf("crd_count %0d, expected %0d", crd_count, model_count));
    end
    if (crd_available !== (model_count != 0)) begin
      report_error(cycle, $sformatf("crd_available %b with %0d credits", crd_available, model_count
                   ));
    end
    if (!crd_init && (model_count + buffers_used + model_pending != CREDITS)) begin
      report_error(cycle, $sformatf(
                   "%0d held, %0d used and %0d pending do not sum to %0d",
                   model_count,
                   buffers_used,
                   model_pending,
                   CREDITS
                   ));
    end
  endfunction

  // Apply the coming edge to the model
  function automatic void step_model();
    bit returned;
    returned = (model_pending != 0) && !crd_init;
    if (crd_init) begin
      model_pending = CREDITS;
      model_count   = 0;
    end else begin
      model_pending = model_pending + 32'(crd_free_count) - 32'(returned);
      model_count   = model_count + 32'(returned) - 32'(crd_consume);
      buffers_used  = buffers_used + 32'(crd_consume) - 32'(crd_free_count);
      returns_seen += 32'(returned);
      sends += 32'(crd_consume);
    end
  endfunction

  // Drive one cycle of traffic
  task automatic drive_traffic(int unsigned send_percent, int unsigned free_percent);
    int unsigned free_limit;
    crd_consume = crd_available && ($urandom_range(99) < send_percent);
    free_limit = (buffers_used < MAX_FREE) ? buffers_used : MAX_FREE;
    crd_free_count = '0;
    if ($urandom_range(99) < free_percent) crd_free_count = FREE_W'($urandom_range(free_limit));
  endtask

  // Hold crd_init while the receiver drains, then count the full grant after it
  task automatic port_reset(int unsigned cycle);
    int unsigned grant_cycles;
    int unsigned hold_cycles;
    inits++;
    crd_init = 1'b1;
    crd_consume = 1'b0;
    hold_cycles = 2 + $urandom_range(4);
    for (int unsigned hold = 0; hold < hold_cycles || buffers_used != 0; hold++) begin
      crd_free_count = FREE_W'((buffers_used < MAX_FREE) ? buffers_used : MAX_FREE);
      buffers_used -= 32'(crd_free_count);
      #1;
      check_outputs(cycle);
      step_model();
      @(negedge clk);
    end
    crd_init = 1'b0;
    crd_free_count = '0;
    grant_cycles = 0;
    while (model_count != CREDITS && grant_cycles <= CREDITS) begin
      #1;
      check_outputs(cycle);
      step_model();
      grant_cycles++;
      @(negedge clk);
    end
    if (grant_cycles == CREDITS) begin
      full_grants++;
    end else begin
      report_error(cycle, $sformatf("full grant took %0d cycles", grant_cycles));
    end
  endtask

  initial begin
    int unsigned send_percent;
    int unsigned free_percent;
    int unsigned reset_cycle;
    int unsigned init_cycle;
    void'($urandom(SEED));
    done = 1'b0;
    errors = 0;
    returns_seen = 0;
    sends = 0;
    inits = 0;
    resets = 0;
    full_grants = 0;
    send_percent = 50;
    free_percent = 50;
    reset_cycle = CYCLES / 2 + $urandom_range(CYCLES / 8);
    init_cycle = CYCLES / 4 + $urandom_range(CYCLES / 8);

    // Start in reset and count the first full grant
    rst_n = 1'b0;
    crd_init = 1'b0;
    crd_free_count = '0;
    crd_consume = 1'b0;
    model_pending = CREDITS;
    model_count = 0;
    buffers_used = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle != 0) @(negedge clk);

      // Reset the channel in mid-traffic and send in the first cycle after it
      if (cycle == reset_cycle) begin
        rst_n = 1'b0;
        resets++;
        model_pending = CREDITS;
        model_count = 0;
        buffers_used = 0;
        crd_consume = 1'b0;
        crd_free_count = '0;
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
      end

      // Reset the port through crd_init twice
      if ((cycle == init_cycle) || (cycle == CYCLES - 200)) port_reset(cycle);

      if ((cycle % 200) == 0) begin
        send_percent = 10 + 30 * $urandom_range(3);
        free_percent = 10 + 30 * $urandom_range(3);
      end

      drive_traffic(send_percent, free_percent);
      #1;
      check_outputs(cycle);
      step_model();
    end

    @(negedge clk);
    crd_consume = 1'b0;
    crd_free_count = '0;
    $display(
        "credit channel %0d: %0d returns, %0d sends, %0d inits (%0d full grants), %0d resets, %0d errors",
        CREDITS, returns_seen, sends, inits, full_grants, resets, errors);
    if ((sends == 0) || (full_grants != 2)) report_error(CYCLES, "channel never ran or reset");
    done = 1'b1;
  end

endmodule
