// FIFO testbench

module tb_slv_fifo;

  localparam int unsigned CASES = 7;

  logic clk;
  logic [CASES-1:0] case_done;
  int unsigned case_errors[CASES];

  initial clk = 1'b0;
  always #5 clk = !clk;

  tb_slv_fifo_case #(
      .WIDTH(8),
      .DEPTH(1),
      .SEED (31)
  ) u_depth1 (
      .clk(clk),
      .done(case_done[0]),
      .errors(case_errors[0])
  );

  tb_slv_fifo_case #(
      .WIDTH(16),
      .DEPTH(2),
      .SEED (32)
  ) u_depth2 (
      .clk(clk),
      .done(case_done[1]),
      .errors(case_errors[1])
  );

  tb_slv_fifo_case #(
      .WIDTH(5),
      .DEPTH(3),
      .SEED (33)
  ) u_depth3 (
      .clk(clk),
      .done(case_done[2]),
      .errors(case_errors[2])
  );

  tb_slv_fifo_case #(
      .WIDTH(32),
      .DEPTH(4),
      .SEED (34)
  ) u_depth4 (
      .clk(clk),
      .done(case_done[3]),
      .errors(case_errors[3])
  );

  tb_slv_fifo_case #(
      .WIDTH(1),
      .DEPTH(5),
      .SEED (35)
  ) u_depth5 (
      .clk(clk),
      .done(case_done[4]),
      .errors(case_errors[4])
  );

  tb_slv_fifo_case #(
      .WIDTH(12),
      .DEPTH(8),
      .SEED (36)
  ) u_depth8 (
      .clk(clk),
      .done(case_done[5]),
      .errors(case_errors[5])
  );

  tb_slv_fifo_case #(
      .WIDTH(8),
      .DEPTH(4),
      .HOLD_INPUT(1'b1),
      .SEED(37)
  ) u_held_offer (
      .clk(clk),
      .done(case_done[6]),
      .errors(case_errors[6])
  );

  // Wait for every case and report
  initial begin
    int unsigned total_errors;
    $display("tb_slv_fifo: %0d cases started", CASES);
    wait (&case_done);
    total_errors = 0;
    for (int unsigned index = 0; index < CASES; index++) total_errors += case_errors[index];
    if (total_errors == 0) begin
      $display("PASS: tb_slv_fifo, %0d cases", CASES);
      $finish;
    end else begin
      $display("FAIL: tb_slv_fifo, %0d errors", total_errors);
      $fatal(1, "tb_slv_fifo failed");
    end
  end

  initial begin
    #2_000_000;
    $display("FAIL: tb_slv_fifo timed out");
    $fatal(1, "tb_slv_fifo timed out");
  end

endmodule
