// Tracker responses and write error records

module slv_trk_resp
  import slv_pkg::*;
#(
    parameter  int unsigned ENTRIES   = 128,
    parameter  int unsigned NUM_HOSTS = 8,
    localparam int unsigned LOCAL_W   = (ENTRIES > 1) ? $clog2(ENTRIES) : 1
) (
    input logic clk,
    input logic rst_n,

    // Entry table view
    input logic    [ENTRIES-1:0]              entry_ndr_ready,
    input logic    [ENTRIES-1:0]              entry_error_pending,
    input logic    [ENTRIES-1:0][ HOST_W-1:0] entry_host,
    input logic    [ENTRIES-1:0][  TAG_W-1:0] entry_tag,
    input status_e [ENTRIES-1:0]              entry_status,
    input logic    [ENTRIES-1:0][MPORT_W-1:0] entry_mport,

    // Payload read for the error record
    output logic                  error_ram_want,
    input  logic                  error_ram_grant,
    output logic [   LOCAL_W-1:0] error_ram_raddr,
    input  logic [MEM_LINE_W-1:0] ram_mem_line,
    output logic [   ENTRIES-1:0] error_clear,

    // Frees on take
    output logic [  ENTRIES-1:0] take_free,
    output logic [NUM_HOSTS-1:0] take_valid,

    output logic       [NUM_HOSTS-1:0] trk_hport_ndr_valid,
    output ndr_ready_t [NUM_HOSTS-1:0] trk_hport_ndr,
    input  logic       [NUM_HOSTS-1:0] hport_trk_ndr_take,

    output logic          trk_ras_error_valid,
    output error_record_t trk_ras_error
);

  // Accept takes of offered entries
  logic [NUM_HOSTS-1:0] offer_valid_o;
  logic [NUM_HOSTS-1:0][LOCAL_W-1:0] offer_index_o;

  assign take_valid = hport_trk_ndr_take & offer_valid_o;

  always_comb begin
    take_free = '0;
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (take_valid[host] && (offer_index_o[host] == LOCAL_W'(entry))) begin
          take_free[entry] = 1'b1;
        end
      end
    end
  end

  // Offer one pending response per host
  for (genvar host = 0; host < NUM_HOSTS; host++) begin : g_host
    localparam logic [HOST_W-1:0] HOST_ID = HOST_W'(host);

    logic [ENTRIES-1:0] offer_request_p;
    /* verilator lint_off UNUSEDSIGNAL */
    // The index output is used instead of the grant vector.
    logic [ENTRIES-1:0] offer_grant_p;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [LOCAL_W-1:0] offer_grant_index_p;
    logic offer_grant_valid_p;
    logic offer_load_p;

    // Skip the entry being taken, which frees at the end of this cycle
    always_comb begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        offer_request_p[entry] = entry_ndr_ready[entry] && !take_free[entry] &&
            (entry_host[entry] == HOST_ID);
      end
    end

    assign offer_load_p = !offer_valid_o[host] || take_valid[host];

    slv_rr_arb #(
        .N(ENTRIES)
    ) u_offer_arb (
        .clk            (clk),
        .rst_n          (rst_n),
        .arb_req        (offer_request_p),
        .arb_advance    (offer_load_p),
        .arb_grant      (offer_grant_p),
        .arb_grant_idx  (offer_grant_index_p),
        .arb_grant_valid(offer_grant_valid_p)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        offer_valid_o[host] <= 1'b0;
      end else if (offer_load_p) begin
        offer_valid_o[host] <= offer_grant_valid_p;
      end
    end

    always_ff @(posedge clk) begin
      if (offer_load_p && offer_grant_valid_p) begin
        offer_index_o[host] <= offer_grant_index_p;
      end
    end

    assign trk_hport_ndr_valid[host] = offer_valid_o[host];
    assign trk_hport_ndr[host].tag = entry_tag[offer_index_o[host]];
    assign trk_hport_ndr[host].status = entry_status[offer_index_o[host]];
  end

  // Read the line of one failed write at a time
  logic error_busy_r;
  logic [LOCAL_W-1:0] error_index_r;
  logic error_found_p;
  logic [LOCAL_W-1:0] error_pick_p;
  /* verilator lint_off UNUSEDSIGNAL */
  // The index output is used instead of the one-hot vector.
  logic [ENTRIES-1:0] error_pick_onehot_p;
  /* verilator lint_on UNUSEDSIGNAL */

  slv_ffs #(
      .N(ENTRIES)
  ) u_error_ffs (
      .ffs_in    (entry_error_pending),
      .ffs_valid (error_found_p),
      .ffs_idx   (error_pick_p),
      .ffs_onehot(error_pick_onehot_p)
  );

  logic error_ram_ren_p;

  assign error_ram_want  = error_found_p && !error_busy_r;
  assign error_ram_ren_p = error_ram_want && error_ram_grant;
  assign error_ram_raddr = error_pick_p;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_busy_r <= 1'b0;
    end else begin
      error_busy_r <= error_ram_ren_p;
    end
  end

  always_ff @(posedge clk) begin
    if (error_ram_ren_p) begin
      error_index_r <= error_pick_p;
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      error_clear[entry] = error_busy_r && (error_index_r == LOCAL_W'(entry));
    end
  end

  // Send the record as the payload arrives
  logic record_valid_o;
  error_record_t record_o;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_valid_o <= 1'b0;
    end else begin
      record_valid_o <= error_busy_r;
    end
  end

  always_ff @(posedge clk) begin
    if (error_busy_r) begin
      record_o.code <= ERR_WRITE;
      record_o.host <= entry_host[error_index_r];
      record_o.tag <= entry_tag[error_index_r];
      record_o.mport <= entry_mport[error_index_r];
      record_o.mem_line <= ram_mem_line;
    end
  end

  assign trk_ras_error_valid = record_valid_o;
  assign trk_ras_error = record_o;

endmodule
