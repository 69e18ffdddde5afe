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
    input  logic [REQUESTERS-1:0]             bank_wr_poison,
    output logic [REQUESTERS-1:0]             bank_wr_grant,

    // Read port, data the cycle after the grant
    input  logic [REQUESTERS-1:0]            bank_rd_req,
    input  logic [REQUESTERS-1:0][ROW_W-1:0] bank_rd_row,
    input  logic [REQUESTERS-1:0]            bank_rd_release,
    output logic [REQUESTERS-1:0]            bank_rd_grant,
    output logic [    BEAT_W-1:0]            bank_rdata,

    // Granted write and read, the bank's slot event lanes
    output logic             bank_wr_event_valid,
    output logic [ROW_W-1:0] bank_wr_event_row,
    output logic             bank_wr_event_poison,
    output logic             bank_rd_event_valid,
    output logic [ROW_W-1:0] bank_rd_event_row,
    output logic             bank_rd_event_release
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
  logic                 wr_poison_b0;
  logic                 rd_release_b0;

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
    ram_waddr_b0  = '0;
    ram_wdata_b0  = '0;
    ram_raddr_b0  = '0;
    wr_poison_b0  = 1'b0;
    rd_release_b0 = 1'b0;
    for (int unsigned requester = 0; requester < REQUESTERS; requester++) begin
      ram_waddr_b0 |= bank_wr_row[requester] & {ROW_W{bank_wr_grant[requester]}};
      ram_wdata_b0 |= bank_wr_data[requester] & {BEAT_W{bank_wr_grant[requester]}};
      ram_raddr_b0 |= bank_rd_row[requester] & {ROW_W{bank_rd_grant[requester]}};
      wr_poison_b0 |= bank_wr_poison[requester] && bank_wr_grant[requester];
      rd_release_b0 |= bank_rd_release[requester] && bank_rd_grant[requester];
    end
  end

  assign bank_wr_event_valid   = wr_grant_valid_b0;
  assign bank_wr_event_row     = ram_waddr_b0;
  assign bank_wr_event_poison  = wr_poison_b0;
  assign bank_rd_event_valid   = rd_grant_valid_b0;
  assign bank_rd_event_row     = ram_raddr_b0;
  assign bank_rd_event_release = rd_release_b0;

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
