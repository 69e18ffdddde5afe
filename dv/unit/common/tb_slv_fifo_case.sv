// FIFO test case

module tb_slv_fifo_case #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 2,
    parameter bit HOLD_INPUT = 1'b0,
    parameter int unsigned CYCLES = 4000,
    parameter int unsigned SEED = 1
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic rst_n;
  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] fifo_count;

  slv_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_data(in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_data),
      .fifo_count(fifo_count)
  );

  // Check the held offer where this case's sender keeps it
  if (HOLD_INPUT) begin : g_hold_checker
    slv_fifo_chk #(
        .WIDTH  (WIDTH),
        .DEPTH  (DEPTH),
        .IN_HOLD(1'b1)
    ) u_hold_chk (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(in_valid),
        .in_ready(in_ready),
        .in_data(in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data(out_data),
        .fifo_count(fifo_count)
    );
  end

  // Reference queue
  logic [WIDTH-1:0] model_queue[$];
  int unsigned pushes;
  int unsigned pops;
  int unsigned full_cycles;
  int unsigned resets;

  function automatic void report_error(int unsigned cycle, string message);
    errors++;
    if (errors <= 5) $display("FAIL: slv_fifo %0dx%0d cycle %0d: %s", WIDTH, DEPTH, cycle, message);
  endfunction

  // Compare the outputs with the queue
  function automatic void check_outputs(int unsigned cycle);
    if (32'(fifo_count) != model_queue.size()) begin
      report_error(cycle, $sformatf("fifo_count %0d, expected %0d", fifo_count, model_queue.size()
                   ));
    end
    if (in_ready !== (model_queue.size() < DEPTH)) begin
      report_error(cycle, $sformatf("in_ready %b with %0d queued", in_ready, model_queue.size()));
    end
    if (out_valid !== (model_queue.size() != 0)) begin
      report_error(cycle, $sformatf("out_valid %b with %0d queued", out_valid, model_queue.size()));
    end
    if ((model_queue.size() != 0) && (out_data !== model_queue[0])) begin
      report_error(cycle, $sformatf("out_data %h, expected %h", out_data, model_queue[0]));
    end
  endfunction

  initial begin
    int unsigned in_percent;
    int unsigned out_percent;
    int unsigned reset_cycle;
    bit offer_taken;
    void'($urandom(SEED));
    done = 1'b0;
    errors = 0;
    pushes = 0;
    pops = 0;
    full_cycles = 0;
    resets = 0;
    in_percent = 50;
    out_percent = 50;
    reset_cycle = CYCLES / 2 + $urandom_range(CYCLES / 4);
    offer_taken = 1'b0;

    // Start in reset
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle != 0) @(negedge clk);

      // Reset in mid-traffic, then offer data in the first cycle after it
      if (cycle == reset_cycle) begin
        rst_n = 1'b0;
        resets++;
        model_queue.delete();
        in_valid = 1'b0;
        @(negedge clk);
        check_outputs(cycle);
        @(negedge clk);
        rst_n = 1'b1;
        in_valid = 1'b1;
        in_data = WIDTH'($urandom());
      end

      check_outputs(cycle);
      if (model_queue.size() == DEPTH) full_cycles++;

      // Change the traffic mix now and then
      if ((cycle % 256) == 0) begin
        in_percent  = 10 + 30 * $urandom_range(3);
        out_percent = 10 + 30 * $urandom_range(3);
      end

      // Offer data, withdrawing it unless this case holds its offer
      if (cycle != reset_cycle) begin
        if (!(HOLD_INPUT && in_valid && !offer_taken)) begin
          in_valid = ($urandom_range(99) < in_percent);
          in_data  = WIDTH'($urandom());
        end
      end
      out_ready = ($urandom_range(99) < out_percent);

      // Apply the handshakes of the coming edge to the queue
      if (out_valid && out_ready) begin
        void'(model_queue.pop_front());
        pops++;
      end
      offer_taken = in_valid && in_ready;
      if (offer_taken) begin
        model_queue.push_back(in_data);
        pushes++;
      end
    end

    @(negedge clk);
    in_valid  = 1'b0;
    out_ready = 1'b0;
    $display("slv_fifo %0dx%0d: %0d pushes, %0d pops, %0d full cycles, %0d resets, %0d errors",
             WIDTH, DEPTH, pushes, pops, full_cycles, resets, errors);
    if ((pops == 0) || (full_cycles == 0)) begin
      report_error(CYCLES, "traffic never filled or drained the FIFO");
    end
    done = 1'b1;
  end

endmodule
