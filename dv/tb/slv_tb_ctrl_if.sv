// Testbench control signals

interface slv_tb_ctrl_if
  import slv_pkg::*;
(
    input logic clk
);
  logic                  rst_n;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic [MAX_HOSTS-1:0]  port_reset_req;
  logic [MAX_HOSTS-1:0]  port_reset_active;
  logic [MAX_HOSTS-1:0]  reset_in_rwd_line;
  logic                  irq;
endinterface
