// ASAP7 macro simulation models

// One-port RAM core
//
// The read port keeps its last read word through write and idle cycles, because the RAM
// wrappers register the row of a read and mux the output later. An unknown enable or
// address corrupts what it could have written and makes the read word unknown.
module asap7_gate_ram_1p #(
    parameter WORDS  = 256,
    parameter WIDTH  = 32,
    parameter ADDR_W = 8
) (
    input                   clk,
    input                   ce_in,
    input                   we_in,
    input      [ADDR_W-1:0] addr_in,
    input      [ WIDTH-1:0] wd_in,
    output reg [ WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] memory[0:WORDS-1];
  integer word;

  always @(posedge clk) begin
    // Write a word
    if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
      memory[addr_in] <= wd_in;
    end else if (ce_in !== 1'b0 && we_in !== 1'b0 && ^addr_in !== 1'bx) begin
      memory[addr_in] <= {WIDTH{1'bx}};
    end else if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      for (word = 0; word < WORDS; word = word + 1) memory[word] <= {WIDTH{1'bx}};
    end

    // Read a word
    if (ce_in === 1'b1 && we_in === 1'b0 && ^addr_in !== 1'bx) begin
      rd_out <= memory[addr_in];
    end else if (ce_in !== 1'b0 && we_in !== 1'b1) begin
      rd_out <= {WIDTH{1'bx}};
    end
  end

endmodule

// One-read one-write register file core
//
// A read of the word written in the same cycle returns X, as in the RAM wrapper's array
// model, because the macro does not define it.
module asap7_gate_regfile #(
    parameter WORDS  = 64,
    parameter WIDTH  = 64,
    parameter ADDR_W = 6
) (
    input                   rclk,
    input                   ren_in,
    input      [ADDR_W-1:0] raddr_in,
    output reg [ WIDTH-1:0] rdata_out,
    input                   wclk,
    input                   wen_in,
    input      [ADDR_W-1:0] waddr_in,
    input      [ WIDTH-1:0] wdata_in,
    input      [ WIDTH-1:0] wmask_in
);

  reg [WIDTH-1:0] memory[0:WORDS-1];
  integer word;

  // Write the masked bits
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      memory[waddr_in] <= (wdata_in & wmask_in) | (memory[waddr_in] & ~wmask_in);
    end else if (wen_in !== 1'b0 && ^waddr_in !== 1'bx) begin
      memory[waddr_in] <= {WIDTH{1'bx}};
    end else if (wen_in !== 1'b0) begin
      for (word = 0; word < WORDS; word = word + 1) memory[word] <= {WIDTH{1'bx}};
    end
  end

  // Read a word
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx) begin
      if (wen_in !== 1'b0 && (raddr_in === waddr_in || ^waddr_in === 1'bx)) begin
        rdata_out <= {WIDTH{1'bx}};
      end else begin
        rdata_out <= memory[raddr_in];
      end
    end else if (ren_in !== 1'b0) begin
      rdata_out <= {WIDTH{1'bx}};
    end
  end

endmodule

// Macros by name

module fakeram7_2048x39 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [10:0] addr_in,
    input  [38:0] wd_in,
    output [38:0] rd_out
);
  asap7_gate_ram_1p #(
      .WORDS (2048),
      .WIDTH (39),
      .ADDR_W(11)
  ) u_core (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_256x256 (
    input          clk,
    input          ce_in,
    input          we_in,
    input  [  7:0] addr_in,
    input  [255:0] wd_in,
    output [255:0] rd_out
);
  asap7_gate_ram_1p #(
      .WORDS (256),
      .WIDTH (256),
      .ADDR_W(8)
  ) u_core (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_64x256 (
    input          clk,
    input          ce_in,
    input          we_in,
    input  [  5:0] addr_in,
    input  [255:0] wd_in,
    output [255:0] rd_out
);
  asap7_gate_ram_1p #(
      .WORDS (64),
      .WIDTH (256),
      .ADDR_W(6)
  ) u_core (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_128x64 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [ 6:0] addr_in,
    input  [63:0] wd_in,
    output [63:0] rd_out
);
  asap7_gate_ram_1p #(
      .WORDS (128),
      .WIDTH (64),
      .ADDR_W(7)
  ) u_core (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_256x32 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [ 7:0] addr_in,
    input  [31:0] wd_in,
    output [31:0] rd_out
);
  asap7_gate_ram_1p #(
      .WORDS (256),
      .WIDTH (32),
      .ADDR_W(8)
  ) u_core (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeregfile_64x64 (
    input         rclk,
    input         ren_in,
    input  [ 5:0] raddr_in,
    output [63:0] rdata_out,
    input         wclk,
    input         wen_in,
    input  [ 5:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in
);
  asap7_gate_regfile #(
      .WORDS (64),
      .WIDTH (64),
      .ADDR_W(6)
  ) u_core (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );
endmodule

module fakeregfile_128x64 (
    input         rclk,
    input         ren_in,
    input  [ 6:0] raddr_in,
    output [63:0] rdata_out,
    input         wclk,
    input         wen_in,
    input  [ 6:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in
);
  asap7_gate_regfile #(
      .WORDS (128),
      .WIDTH (64),
      .ADDR_W(7)
  ) u_core (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );
endmodule
