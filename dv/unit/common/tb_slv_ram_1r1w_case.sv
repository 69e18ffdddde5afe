// One-read one-write RAM test case

module tb_slv_ram_1r1w_case #(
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

  logic ram_ren;
  logic [ADDR_W-1:0] ram_raddr;
  logic [WIDTH-1:0] ram_rdata;
  logic ram_wen;
  logic [ADDR_W-1:0] ram_waddr;
  logic [WIDTH-1:0] ram_wdata;

  slv_ram_1r1w #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk(clk),
      .ram_ren(ram_ren),
      .ram_raddr(ram_raddr),
      .ram_rdata(ram_rdata),
      .ram_wen(ram_wen),
      .ram_waddr(ram_waddr),
      .ram_wdata(ram_wdata)
  );

  // Reference memory
  logic [WIDTH-1:0] model_data[WORDS];
  bit model_written[WORDS];
  logic [WIDTH-1:0] expected_rdata;
  bit expected_known;
  int unsigned reads_checked;
  int unsigned holds_checked;
  int unsigned read_after_write;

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
    bit last_write;
    logic [ADDR_W-1:0] last_raddr;
    logic [ADDR_W-1:0] last_waddr;
    void'($urandom(SEED));
    done = 1'b0;
    errors = 0;
    reads_checked = 0;
    holds_checked = 0;
    read_after_write = 0;
    expected_known = 1'b0;
    last_read = 1'b0;
    last_write = 1'b0;
    last_raddr = '0;
    last_waddr = '0;
    for (int unsigned word = 0; word < WORDS; word++) model_written[word] = 1'b0;
    ram_ren   = 1'b0;
    ram_raddr = '0;
    ram_wen   = 1'b0;
    ram_waddr = '0;
    ram_wdata = '0;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Account for the accesses of the last cycle, read first
      if (last_read) begin
        expected_known = model_written[last_raddr];
        expected_rdata = model_data[last_raddr];
      end
      if (last_write) begin
        model_data[last_waddr] = ram_wdata;
        model_written[last_waddr] = 1'b1;
      end

      // Compare read data, fresh or held
      if (expected_known) begin
        if (ram_rdata !== expected_rdata) begin
          errors++;
          if (errors <= 5) begin
            $display("FAIL: slv_ram_1r1w %0dx%0d cycle %0d address %0d read %h expected %h", WORDS,
                     WIDTH, cycle, last_raddr, ram_rdata, expected_rdata);
          end
        end else if (last_read) begin
          reads_checked++;
        end else begin
          holds_checked++;
        end
      end

      // Drive the next accesses, often reading the word written last cycle
      ram_wen   = ($urandom_range(2) != 0);
      ram_waddr = ADDR_W'($urandom_range(WORDS - 1));
      ram_wdata = random_word();
      ram_ren   = ($urandom_range(3) != 0);
      if (last_write && ($urandom_range(2) == 0)) begin
        ram_raddr = last_waddr;
        read_after_write++;
      end else begin
        ram_raddr = ADDR_W'($urandom_range(WORDS - 1));
      end

      // Keep the write off the word being read
      if (ram_ren && ram_wen && (ram_raddr == ram_waddr)) begin
        if (WORDS > 1) begin
          ram_waddr = (32'(ram_waddr) == WORDS - 1) ? '0 : ram_waddr + 1'b1;
        end else begin
          ram_wen = 1'b0;
        end
      end
      last_read  = ram_ren;
      last_write = ram_wen;
      last_raddr = ram_raddr;
      last_waddr = ram_waddr;
    end

    @(negedge clk);
    ram_ren = 1'b0;
    ram_wen = 1'b0;
    $display(
        "slv_ram_1r1w %0dx%0d: %0d reads (%0d just written) and %0d held cycles checked, %0d errors",
        WORDS, WIDTH, reads_checked, read_after_write, holds_checked, errors);
    if (reads_checked == 0) begin
      $display("FAIL: slv_ram_1r1w %0dx%0d checked no read", WORDS, WIDTH);
      errors++;
    end
    done = 1'b1;
  end

endmodule
