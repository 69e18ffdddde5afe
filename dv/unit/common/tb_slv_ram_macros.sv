// RAM wrapper macro tiling testbench

module tb_slv_ram_macros;

  localparam int unsigned CASES = 12;

  logic clk;
  logic [CASES-1:0] case_done;
  int unsigned case_errors[CASES];

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Project arrays
  tb_slv_ram_1p_case #(
      .WORDS (2048),
      .WIDTH (39),
      .CYCLES(8000),
      .SEED  (21)
  ) u_block_table (
      .clk(clk),
      .done(case_done[0]),
      .errors(case_errors[0])
  );

  tb_slv_ram_1p_case #(
      .WORDS (1024),
      .WIDTH (256),
      .CYCLES(6000),
      .SEED  (22)
  ) u_filter_half (
      .clk(clk),
      .done(case_done[1]),
      .errors(case_errors[1])
  );

  tb_slv_ram_1p_case #(
      .WORDS(64),
      .WIDTH(256),
      .SEED (23)
  ) u_filter_half_reduced (
      .clk(clk),
      .done(case_done[2]),
      .errors(case_errors[2])
  );

  tb_slv_ram_1r1w_case #(
      .WORDS(64),
      .WIDTH(256),
      .SEED (24)
  ) u_data_bank (
      .clk(clk),
      .done(case_done[3]),
      .errors(case_errors[3])
  );

  tb_slv_ram_1r1w_case #(
      .WORDS(128),
      .WIDTH(64),
      .SEED (25)
  ) u_tracker_payload (
      .clk(clk),
      .done(case_done[4]),
      .errors(case_errors[4])
  );

  // Shapes with padded columns and partial rows
  tb_slv_ram_1p_case #(
      .WORDS(512),
      .WIDTH(200),
      .SEED (26)
  ) u_padded_1p (
      .clk(clk),
      .done(case_done[5]),
      .errors(case_errors[5])
  );

  tb_slv_ram_1p_case #(
      .WORDS(640),
      .WIDTH(40),
      .SEED (27)
  ) u_five_rows_1p (
      .clk(clk),
      .done(case_done[6]),
      .errors(case_errors[6])
  );

  tb_slv_ram_1r1w_case #(
      .WORDS(200),
      .WIDTH(100),
      .SEED (28)
  ) u_padded_1r1w (
      .clk(clk),
      .done(case_done[7]),
      .errors(case_errors[7])
  );

  // Small arrays: regfile tiles holding 512 bits or more each, or flops
  tb_slv_ram_1r1w_case #(
      .WORDS(32),
      .WIDTH(67),
      .SEED (29)
  ) u_tracker_payload_reduced (
      .clk(clk),
      .done(case_done[8]),
      .errors(case_errors[8])
  );

  tb_slv_ram_1r1w_case #(
      .WORDS(16),
      .WIDTH(60),
      .SEED (30)
  ) u_flop_1r1w (
      .clk(clk),
      .done(case_done[9]),
      .errors(case_errors[9])
  );

  tb_slv_ram_1r1w_case #(
      .WORDS(8),
      .WIDTH(256),
      .SEED (31)
  ) u_rwd_buffer (
      .clk(clk),
      .done(case_done[10]),
      .errors(case_errors[10])
  );

  tb_slv_ram_1r1w_case #(
      .WORDS(4),
      .WIDTH(512),
      .SEED (32)
  ) u_sparse_tiles_1r1w (
      .clk(clk),
      .done(case_done[11]),
      .errors(case_errors[11])
  );

  // Compare placed tiles with the expected tiling
  function automatic int unsigned check_tiles(string name, int unsigned expected);
    int unsigned placed;
    placed = tb_asap7_tiles_pkg::tile_count.exists(name) ? tb_asap7_tiles_pkg::tile_count[name] : 0;
    $display("tb_slv_ram_macros: %0d %s tiles placed, %0d expected", placed, name, expected);
    return (placed == expected) ? 0 : 1;
  endfunction

  initial begin
    int unsigned total_errors;
    $display("tb_slv_ram_macros: %0d cases started", CASES);
    #1;
    total_errors = 0;
    total_errors += check_tiles("fakeram7_2048x39", 1);
    total_errors += check_tiles("fakeram7_256x256", 6);
    total_errors += check_tiles("fakeram7_64x256", 1);
    total_errors += check_tiles("fakeram7_128x64", 5);
    total_errors += check_tiles("fakeram7_256x32", 0);
    total_errors += check_tiles("fakeregfile_64x64", 10);
    total_errors += check_tiles("fakeregfile_128x64", 5);

    wait (&case_done);
    for (int unsigned index = 0; index < CASES; index++) total_errors += case_errors[index];
    if (total_errors == 0) begin
      $display("PASS: tb_slv_ram_macros, %0d cases", CASES);
      $finish;
    end else begin
      $display("FAIL: tb_slv_ram_macros, %0d errors", total_errors);
      $fatal(1, "tb_slv_ram_macros failed");
    end
  end

  initial begin
    #2_000_000;
    $display("FAIL: tb_slv_ram_macros timed out");
    $fatal(1, "tb_slv_ram_macros timed out");
  end

endmodule
