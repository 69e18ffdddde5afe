// Tracker payload RAM

module slv_trk_payload
  import slv_pkg::*;
#(
    parameter  int unsigned ENTRIES = 128,
    localparam int unsigned LOCAL_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1
) (
    input logic clk,
    input logic rst_n,

    // Write in the allocate stage
    input logic                  ram_wen_a,
    input logic [   LOCAL_W-1:0] ram_waddr_a,
    input logic [DPA_LINE_W-1:0] ram_dpa_line_a,
    input logic [MEM_LINE_W-1:0] ram_mem_line_a,
    input logic [SLOT_IDX_W-1:0] ram_slot_a,
    input logic [   MPORT_W-1:0] ram_mport_a,
    input logic [    HOST_W-1:0] ram_host_a,
    input op_e                   ram_op_a,

    // Reads of the error records, the issue stage and the lookups
    input  logic               error_ram_want_p,
    output logic               error_ram_grant_p,
    input  logic [LOCAL_W-1:0] error_ram_raddr_p,
    input  logic               issue_ram_want_p,
    output logic               issue_ram_grant_p,
    input  logic [LOCAL_W-1:0] issue_ram_raddr_p,
    input  logic               lookup_ram_want_p,
    output logic               lookup_ram_grant_p,
    input  logic [LOCAL_W-1:0] lookup_ram_raddr_p,

    // Data the cycle after the grant
    output logic [DPA_LINE_W-1:0] ram_dpa_line_r,
    output logic [MEM_LINE_W-1:0] ram_mem_line_r,
    output logic [SLOT_IDX_W-1:0] ram_slot_r,
    output logic [   MPORT_W-1:0] ram_mport_r,
    output logic [    HOST_W-1:0] ram_host_r,
    output op_e                   ram_op_r
);

  localparam int unsigned RAM_ERROR = 0;
  localparam int unsigned RAM_ISSUE = 1;
  localparam int unsigned RAM_LOOKUP = 2;

  typedef struct packed {
    logic [DPA_LINE_W-1:0] dpa_line;
    logic [MEM_LINE_W-1:0] mem_line;
    logic [SLOT_IDX_W-1:0] slot;
    logic [MPORT_W-1:0]    mport;
    logic [HOST_W-1:0]     host;
    op_e                   op;
  } payload_t;

  logic [2:0] ram_want_p;
  logic [2:0] ram_grant_p;
  /* verilator lint_off UNUSEDSIGNAL */
  // The grant vector selects the user instead.
  logic [1:0] ram_grant_index_p;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ram_ren_p;
  logic [LOCAL_W-1:0] ram_raddr_p;
  payload_t ram_wdata_a;
  payload_t ram_rdata_r;

  // Serve lookup reads first, then share the port in turn
  // Lookup picks follow the filter, which takes one lookup every two cycles, so the issue and
  // error record reads still get the port in every other cycle on average.
  assign ram_want_p[RAM_ERROR]  = error_ram_want_p && !lookup_ram_want_p;
  assign ram_want_p[RAM_ISSUE]  = issue_ram_want_p && !lookup_ram_want_p;
  assign ram_want_p[RAM_LOOKUP] = lookup_ram_want_p;

  slv_rr_arb #(
      .N(3)
  ) u_ram_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .arb_req        (ram_want_p),
      .arb_advance    (1'b1),
      .arb_grant      (ram_grant_p),
      .arb_grant_idx  (ram_grant_index_p),
      .arb_grant_valid(ram_ren_p)
  );

  assign error_ram_grant_p  = ram_grant_p[RAM_ERROR];
  assign issue_ram_grant_p  = ram_grant_p[RAM_ISSUE];
  assign lookup_ram_grant_p = ram_grant_p[RAM_LOOKUP];

  always_comb begin
    if (ram_grant_p[RAM_ERROR]) begin
      ram_raddr_p = error_ram_raddr_p;
    end else if (ram_grant_p[RAM_ISSUE]) begin
      ram_raddr_p = issue_ram_raddr_p;
    end else begin
      ram_raddr_p = lookup_ram_raddr_p;
    end
  end

  // Keep the lines and the picked fields of each entry
  assign ram_wdata_a.dpa_line = ram_dpa_line_a;
  assign ram_wdata_a.mem_line = ram_mem_line_a;
  assign ram_wdata_a.slot     = ram_slot_a;
  assign ram_wdata_a.mport    = ram_mport_a;
  assign ram_wdata_a.host     = ram_host_a;
  assign ram_wdata_a.op       = ram_op_a;

  slv_ram_1r1w #(
      .WORDS(ENTRIES),
      .WIDTH($bits(payload_t))
  ) u_payload_ram (
      .clk      (clk),
      .ram_ren  (ram_ren_p),
      .ram_raddr(ram_raddr_p),
      .ram_rdata(ram_rdata_r),
      .ram_wen  (ram_wen_a),
      .ram_waddr(ram_waddr_a),
      .ram_wdata(ram_wdata_a)
  );

  assign ram_dpa_line_r = ram_rdata_r.dpa_line;
  assign ram_mem_line_r = ram_rdata_r.mem_line;
  assign ram_slot_r     = ram_rdata_r.slot;
  assign ram_mport_r    = ram_rdata_r.mport;
  assign ram_host_r     = ram_rdata_r.host;
  assign ram_op_r       = ram_rdata_r.op;

endmodule
