// One-port RAM test case

module tb_slv_ram_1p_case #(
    parameter int unsigned WORDS  = 16,
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned CYCLES = 3000,
    parameter int unsigned SEED   = 1
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1;

  logic ram_ce;
  logic ram_we;
  logic [ADDR_W-1:0] ram_addr;
  logic [WIDTH-1:0] ram_wdata;
  logic [WIDTH-1:0] ram_rdata;

  slv_ram_1p #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk(clk),
      .ram_ce(ram_ce),
      .ram_we(ram_we),
      .ram_addr(ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(ram_rdata)
  );

  // Reference memory
  logic [WIDTH-1:0] model_data[WORDS];
  bit model_written[WORDS];
  logic [WIDTH-1:0] expected_rdata;
  bit expected_known;
  int unsigned reads_checked;
  int unsigned holds_checked;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      logic [31:0] chunk;
      chunk = $urandom();
      for (int unsigned offset = 0; offset < 32; offset++) begin
        if (bit_index + offset < WIDTH) word[bit_index+offset] = chunk[offset];
      end
    end
    return word;
  endfunction

  initial begin
    bit last_read;
    logic [ADDR_W-1:0] last_addr;
    logic [ADDR_W-1:0] recent_addr;
    void'($urandom(SEED));
    done = 1'b0;
    errors = 0;
    reads_checked = 0;
    holds_checked = 0;
    expected_known = 1'b0;
    last_read = 1'b0;
    last_addr = '0;
    recent_addr = '0;
    for (int unsigned word = 0; word < WORDS; word++) model_written[word] = 1'b0;
    ram_ce = 1'b0;
    ram_we = 1'b0;
    ram_addr = '0;
    ram_wdata = '0;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Account for the access of the last cycle
      if (last_read) begin
        expected_known = model_written[last_addr];
        expected_rdata = model_data[last_addr];
      end else if (ram_ce && ram_we) begin
        model_data[ram_addr] = ram_wdata;
        model_written[ram_addr] = 1'b1;
      end

      // Compare read data, fresh or held
      if (expected_known) begin
        if (ram_rdata !== expected_rdata) begin
          errors++;
          if (errors <= 5) begin
            $display("FAIL: slv_ram_1p %0dx%0d cycle %0d address %0d read %h expected %h", WORDS,
                     WIDTH, cycle, last_addr, ram_rdata, expected_rdata);
          end
        end else if (last_read) begin
          reads_checked++;
        end else begin
          holds_checked++;
        end
      end

      // Drive the next access, often to a recent address
      ram_ce = ($urandom_range(3) != 0);
      ram_we = ($urandom_range(1) == 0);
      if ($urandom_range(3) == 0) begin
        ram_addr = recent_addr;
      end else begin
        ram_addr = ADDR_W'($urandom_range(WORDS - 1));
      end
      ram_wdata = random_word();
      if (ram_ce && ram_we) recent_addr = ram_addr;
      last_read = ram_ce && !ram_we;
      if (last_read) last_addr = ram_addr;
    end

    @(negedge clk);
    ram_ce = 1'b0;
    $display("slv_ram_1p %0dx%0d: %0d reads and %0d held cycles checked, %0d errors", WORDS, WIDTH,
             reads_checked, holds_checked, errors);
    if (reads_checked == 0) begin
      $display("FAIL: slv_ram_1p %0dx%0d checked no read", WORDS, WIDTH);
      errors++;
    end
    done = 1'b1;
  end

endmodule
