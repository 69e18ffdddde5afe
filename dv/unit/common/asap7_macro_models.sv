// ASAP7 macro simulation models

/* verilator lint_off DECLFILENAME */  // One file holds every macro model.

// Count placed tiles by macro name
package tb_asap7_tiles_pkg;
  int unsigned tile_count[string];
endpackage

// One-port macro
// The output holds between reads, because the wrapper relies on it for its read data hold.
module tb_asap7_ram_model #(
    parameter int unsigned WORDS = 256,
    parameter int unsigned BITS = 32,
    parameter string NAME = "fakeram",
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [  BITS-1:0] wd_in,
    output logic [  BITS-1:0] rd_out
);

  logic [BITS-1:0] memory[WORDS];

  initial tb_asap7_tiles_pkg::tile_count[NAME]++;

  always_ff @(posedge clk) begin
    if (ce_in && we_in) memory[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out <= memory[addr_in];
  end

endmodule

// One-read one-write macro
// A read of the word being written returns X, because the macro leaves it undefined.
module tb_asap7_regfile_model #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned BITS = 64,
    parameter string NAME = "fakeregfile",
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [  BITS-1:0] rdata_out,
    input  logic              wclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [  BITS-1:0] wdata_in,
    input  logic [  BITS-1:0] wmask_in
);

  logic [BITS-1:0] memory[WORDS];

  initial tb_asap7_tiles_pkg::tile_count[NAME]++;

  always_ff @(posedge wclk) begin
    if (wen_in) memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= (wen_in && (waddr_in == raddr_in)) ? 'x : memory[raddr_in];
  end

endmodule

module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);
  tb_asap7_ram_model #(
      .WORDS(2048),
      .BITS (39),
      .NAME ("fakeram7_2048x39")
  ) u_model (
      .*
  );
endmodule

module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);
  tb_asap7_ram_model #(
      .WORDS(256),
      .BITS (256),
      .NAME ("fakeram7_256x256")
  ) u_model (
      .*
  );
endmodule

module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);
  tb_asap7_ram_model #(
      .WORDS(64),
      .BITS (256),
      .NAME ("fakeram7_64x256")
  ) u_model (
      .*
  );
endmodule

module fakeram7_128x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);
  tb_asap7_ram_model #(
      .WORDS(128),
      .BITS (64),
      .NAME ("fakeram7_128x64")
  ) u_model (
      .*
  );
endmodule

module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);
  tb_asap7_ram_model #(
      .WORDS(256),
      .BITS (32),
      .NAME ("fakeram7_256x32")
  ) u_model (
      .*
  );
endmodule

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);
  tb_asap7_regfile_model #(
      .WORDS(128),
      .BITS (64),
      .NAME ("fakeregfile_128x64")
  ) u_model (
      .*
  );
endmodule

module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);
  tb_asap7_regfile_model #(
      .WORDS(64),
      .BITS (64),
      .NAME ("fakeregfile_64x64")
  ) u_model (
      .*
  );
endmodule
