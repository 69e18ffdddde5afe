// One-port RAM checker

module slv_ram_1p_chk #(
    parameter  int unsigned WORDS  = 64,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input logic              clk,
    input logic              ram_ce,
    input logic              ram_we,
    input logic [ADDR_W-1:0] ram_addr,
    input logic [ WIDTH-1:0] ram_rdata
);

  default clocking @(posedge clk);
  endclocking

  // Check the access
  access_known :
  assert property (ram_ce |-> !$isunknown({ram_we, ram_addr}))
  else $error("ram_we or ram_addr unknown with ram_ce");

  address_in_range :
  assert property (ram_ce |-> 32'(ram_addr) < WORDS)
  else $error("ram_addr %0d beyond WORDS %0d", ram_addr, WORDS);

  // Check that read data holds between reads
  rdata_held :
  assert property (!(ram_ce && !ram_we) |=> $stable(ram_rdata))
  else $error("ram_rdata changed without a read");

endmodule
