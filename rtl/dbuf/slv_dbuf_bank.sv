// Data buffer bank

module slv_dbuf_bank
  import slv_pkg::*;
#(
    parameter  int unsigned ROWS       = 64,
    parameter  int unsigned REQUESTERS = 12,
    localparam int unsigned ROW_W      = (ROWS > 1) ? $clog2(ROWS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Write port
    input  logic [REQUESTERS-1:0]             bank_wr_req,
    input  logic [REQUESTERS-1:0][ ROW_W-1:0] bank_wr_row,
    input  logic [REQUESTERS-1:0][BEAT_W-1:0] bank_wr_data,
    output logic [REQUESTERS-1:0]             bank_wr_grant,

    // Read port, data the cycle after the grant
    input  logic [REQUESTERS-1:0]            bank_rd_req,
    input  logic [REQUESTERS-1:0][ROW_W-1:0] bank_rd_row,
    output logic [REQUESTERS-1:0]            bank_rd_grant,
    output logic [    BEAT_W-1:0]            bank_rdata
);

  localparam int unsigned REQ_IDX_W = (REQUESTERS > 1) ? $clog2(REQUESTERS) : 1;

  logic                 wr_grant_valid_b0;
  logic                 rd_grant_valid_b0;
  /* verilator lint_off UNUSEDSIGNAL */  // The winners are selected one-hot.
  logic [REQ_IDX_W-1:0] wr_grant_idx_b0;
  logic [REQ_IDX_W-1:0] rd_grant_idx_b0;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [    ROW_W-1:0] ram_waddr_b0;
  logic [   BEAT_W-1:0] ram_wdata_b0;
  logic [    ROW_W-1:0] ram_raddr_b0;

  // Arbitrate writes
  slv_rr_arb #(
      .N(REQUESTERS)
  ) u_wr_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .arb_req        (bank_wr_req),
      .arb_advance    (1'b1),
      .arb_grant      (bank_wr_grant),
      .arb_grant_idx  (wr_grant_idx_b0),
      .arb_grant_valid(wr_grant_valid_b0)
  );

  // Arbitrate reads
  slv_rr_arb #(
      .N(REQUESTERS)
  ) u_rd_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .arb_req        (bank_rd_req),
      .arb_advance    (1'b1),
      .arb_grant      (bank_rd_grant),
      .arb_grant_idx  (rd_grant_idx_b0),
      .arb_grant_valid(rd_grant_valid_b0)
  );

  // Select the winners with one-hot and-or muxes
  always_comb begin
    ram_waddr_b0 = '0;
    ram_wdata_b0 = '0;
    ram_raddr_b0 = '0;
    for (int unsigned requester = 0; requester < REQUESTERS; requester++) begin
      ram_waddr_b0 |= bank_wr_row[requester] & {ROW_W{bank_wr_grant[requester]}};
      ram_wdata_b0 |= bank_wr_data[requester] & {BEAT_W{bank_wr_grant[requester]}};
      ram_raddr_b0 |= bank_rd_row[requester] & {ROW_W{bank_rd_grant[requester]}};
    end
  end

  // Store beats
  slv_ram_1r1w #(
      .WORDS(ROWS),
      .WIDTH(BEAT_W)
  ) u_ram (
      .clk      (clk),
      .ram_ren  (rd_grant_valid_b0),
      .ram_raddr(ram_raddr_b0),
      .ram_rdata(bank_rdata),
      .ram_wen  (wr_grant_valid_b0),
      .ram_waddr(ram_waddr_b0),
      .ram_wdata(ram_wdata_b0)
  );

endmodule
