// One-read one-write RAM checker

module slv_ram_1r1w_chk #(
    parameter  int unsigned WORDS  = 64,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input logic              clk,
    input logic              ram_ren,
    input logic [ADDR_W-1:0] ram_raddr,
    input logic [ WIDTH-1:0] ram_rdata,
    input logic              ram_wen,
    input logic [ADDR_W-1:0] ram_waddr
);

  default clocking @(posedge clk);
  endclocking

  // Check the read port
  read_address_known :
  assert property (ram_ren |-> !$isunknown(ram_raddr))
  else $error("ram_raddr unknown with ram_ren");

  read_address_in_range :
  assert property (ram_ren |-> 32'(ram_raddr) < WORDS)
  else $error("ram_raddr %0d beyond WORDS %0d", ram_raddr, WORDS);

  // Check the write port
  write_address_known :
  assert property (ram_wen |-> !$isunknown(ram_waddr))
  else $error("ram_waddr unknown with ram_wen");

  write_address_in_range :
  assert property (ram_wen |-> 32'(ram_waddr) < WORDS)
  else $error("ram_waddr %0d beyond WORDS %0d", ram_waddr, WORDS);

  // Refuse a read of the address being written, because the macro leaves it undefined
  no_same_address :
  assert property (ram_ren && ram_wen |-> ram_raddr != ram_waddr)
  else $error("read and write of address %0d in one cycle", ram_raddr);

  // Check that read data holds between reads
  rdata_held :
  assert property (!ram_ren |=> $stable(ram_rdata))
  else $error("ram_rdata changed without a read");

endmodule
