// Credit channel and reset synchronizer testbench

module tb_slv_credit;

  localparam int unsigned CASES = 5;

  logic clk;
  logic [CASES-1:0] case_done;
  int unsigned case_errors[CASES];

  initial clk = 1'b0;
  always #5 clk = !clk;

  tb_slv_credit_case #(
      .CREDITS(1),
      .SEED   (51)
  ) u_one_credit (
      .clk(clk),
      .done(case_done[0]),
      .errors(case_errors[0])
  );

  tb_slv_credit_case #(
      .CREDITS(7),
      .FREE_W (1),
      .SEED   (52)
  ) u_seven_credits (
      .clk(clk),
      .done(case_done[1]),
      .errors(case_errors[1])
  );

  tb_slv_credit_case #(
      .CREDITS(16),
      .SEED   (53)
  ) u_sixteen_credits (
      .clk(clk),
      .done(case_done[2]),
      .errors(case_errors[2])
  );

  tb_slv_credit_case #(
      .CREDITS(64),
      .FREE_W (3),
      .SEED   (54)
  ) u_sixty_four_credits (
      .clk(clk),
      .done(case_done[3]),
      .errors(case_errors[3])
  );

  tb_slv_reset_sync_case #(
      .SEED(55)
  ) u_reset_sync (
      .clk(clk),
      .done(case_done[4]),
      .errors(case_errors[4])
  );

  // Wait for every case and report
  initial begin
    int unsigned total_errors;
    $display("tb_slv_credit: %0d cases started", CASES);
    wait (&case_done);
    total_errors = 0;
    for (int unsigned index = 0; index < CASES; index++) total_errors += case_errors[index];
    if (total_errors == 0) begin
      $display("PASS: tb_slv_credit, %0d cases", CASES);
      $finish;
    end else begin
      $display("FAIL: tb_slv_credit, %0d errors", total_errors);
      $fatal(1, "tb_slv_credit failed");
    end
  end

  initial begin
    #2_000_000;
    $display("FAIL: tb_slv_credit timed out");
    $fatal(1, "tb_slv_credit timed out");
  end

endmodule
