// RAM wrapper testbench

module tb_slv_ram;

  localparam int unsigned CASES = 8;

  logic clk;
  logic [CASES-1:0] case_done;
  int unsigned case_errors[CASES];

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Flop arrays
  tb_slv_ram_1p_case #(
      .WORDS(24),
      .WIDTH(12),
      .SEED (11)
  ) u_1p_flop (
      .clk(clk),
      .done(case_done[0]),
      .errors(case_errors[0])
  );

  tb_slv_ram_1p_case #(
      .WORDS(1),
      .WIDTH(8),
      .SEED (12)
  ) u_1p_single (
      .clk(clk),
      .done(case_done[1]),
      .errors(case_errors[1])
  );

  tb_slv_ram_1r1w_case #(
      .WORDS(32),
      .WIDTH(64),
      .SEED (13)
  ) u_1r1w_flop (
      .clk(clk),
      .done(case_done[2]),
      .errors(case_errors[2])
  );

  tb_slv_ram_1r1w_case #(
      .WORDS(5),
      .WIDTH(3),
      .SEED (14)
  ) u_1r1w_odd (
      .clk(clk),
      .done(case_done[3]),
      .errors(case_errors[3])
  );

  // Behavioral arrays above the flop limit
  tb_slv_ram_1p_case #(
      .WORDS (2048),
      .WIDTH (39),
      .CYCLES(8000),
      .SEED  (15)
  ) u_1p_block_table (
      .clk(clk),
      .done(case_done[4]),
      .errors(case_errors[4])
  );

  tb_slv_ram_1p_case #(
      .WORDS(64),
      .WIDTH(256),
      .SEED (16)
  ) u_1p_filter_reduced (
      .clk(clk),
      .done(case_done[5]),
      .errors(case_errors[5])
  );

  tb_slv_ram_1r1w_case #(
      .WORDS(64),
      .WIDTH(256),
      .SEED (17)
  ) u_1r1w_data_bank (
      .clk(clk),
      .done(case_done[6]),
      .errors(case_errors[6])
  );

  tb_slv_ram_1r1w_case #(
      .WORDS(128),
      .WIDTH(64),
      .SEED (18)
  ) u_1r1w_tracker (
      .clk(clk),
      .done(case_done[7]),
      .errors(case_errors[7])
  );

  // Wait for every case and report
  initial begin
    int unsigned total_errors;
    $display("tb_slv_ram: %0d cases started", CASES);
    wait (&case_done);
    total_errors = 0;
    for (int unsigned index = 0; index < CASES; index++) total_errors += case_errors[index];
    if (total_errors == 0) begin
      $display("PASS: tb_slv_ram, %0d cases", CASES);
      $finish;
    end else begin
      $display("FAIL: tb_slv_ram, %0d errors", total_errors);
      $fatal(1, "tb_slv_ram failed");
    end
  end

  initial begin
    #2_000_000;
    $display("FAIL: tb_slv_ram timed out");
    $fatal(1, "tb_slv_ram timed out");
  end

endmodule
