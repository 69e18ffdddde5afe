// Arbiter and find-first-set testbench

module tb_slv_arb;

  localparam int unsigned CASES = 10;

  logic clk;
  logic [CASES-1:0] case_done;
  int unsigned case_errors[CASES];

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Find first set
  tb_slv_ffs_case #(
      .N   (1),
      .SEED(41)
  ) u_ffs1 (
      .clk(clk),
      .done(case_done[0]),
      .errors(case_errors[0])
  );

  tb_slv_ffs_case #(
      .N   (2),
      .SEED(42)
  ) u_ffs2 (
      .clk(clk),
      .done(case_done[1]),
      .errors(case_errors[1])
  );

  tb_slv_ffs_case #(
      .N   (5),
      .SEED(43)
  ) u_ffs5 (
      .clk(clk),
      .done(case_done[2]),
      .errors(case_errors[2])
  );

  tb_slv_ffs_case #(
      .N   (64),
      .SEED(44)
  ) u_ffs64 (
      .clk(clk),
      .done(case_done[3]),
      .errors(case_errors[3])
  );

  tb_slv_ffs_case #(
      .N   (128),
      .SEED(45)
  ) u_ffs128 (
      .clk(clk),
      .done(case_done[4]),
      .errors(case_errors[4])
  );

  // Round-robin arbiter
  tb_slv_rr_arb_case #(
      .N   (1),
      .SEED(46)
  ) u_arb1 (
      .clk(clk),
      .done(case_done[5]),
      .errors(case_errors[5])
  );

  tb_slv_rr_arb_case #(
      .N   (2),
      .SEED(47)
  ) u_arb2 (
      .clk(clk),
      .done(case_done[6]),
      .errors(case_errors[6])
  );

  tb_slv_rr_arb_case #(
      .N   (3),
      .SEED(48)
  ) u_arb3 (
      .clk(clk),
      .done(case_done[7]),
      .errors(case_errors[7])
  );

  tb_slv_rr_arb_case #(
      .N   (8),
      .SEED(49)
  ) u_arb8 (
      .clk(clk),
      .done(case_done[8]),
      .errors(case_errors[8])
  );

  tb_slv_rr_arb_case #(
      .N   (13),
      .SEED(50)
  ) u_arb13 (
      .clk(clk),
      .done(case_done[9]),
      .errors(case_errors[9])
  );

  // Wait for every case and report
  initial begin
    int unsigned total_errors;
    $display("tb_slv_arb: %0d cases started", CASES);
    wait (&case_done);
    total_errors = 0;
    for (int unsigned index = 0; index < CASES; index++) total_errors += case_errors[index];
    if (total_errors == 0) begin
      $display("PASS: tb_slv_arb, %0d cases", CASES);
      $finish;
    end else begin
      $display("FAIL: tb_slv_arb, %0d errors", total_errors);
      $fatal(1, "tb_slv_arb failed");
    end
  end

  initial begin
    #2_000_000;
    $display("FAIL: tb_slv_arb timed out");
    $fatal(1, "tb_slv_arb timed out");
  end

endmodule
