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
  logic [NUM_HOSTS-1:0] offer_valid_q;
  logic [NUM_HOSTS-1:0][LOCAL_W-1:0] offer_index_q;

  assign take_valid = hport_trk_ndr_take & offer_valid_q;

  always_comb begin
    take_free = '0;
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (take_valid[host] && (offer_index_q[host] == LOCAL_W'(entry))) begin
          take_free[entry] = 1'b1;
        end
      end
    end
  end

  // Offer one pending response per host
  for (genvar host = 0; host < NUM_HOSTS; host++) begin : g_host
    localparam logic [HOST_W-1:0] HOST_ID = HOST_W'(host);

    logic [ENTRIES-1:0] offer_request;
    /* verilator lint_off UNUSEDSIGNAL */
    // The index output is used instead of the grant vector.
    logic [ENTRIES-1:0] offer_grant;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [LOCAL_W-1:0] offer_grant_index;
    logic offer_grant_valid;
    logic offer_load;

    // Skip the entry being taken, which frees at the end of this cycle
    always_comb begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        offer_request[entry] = entry_ndr_ready[entry] && !take_free[entry] &&
            (entry_host[entry] == HOST_ID);
      end
    end

    assign offer_load = !offer_valid_q[host] || take_valid[host];

    slv_rr_arb #(
        .N(ENTRIES)
    ) u_offer_arb (
        .clk            (clk),
        .rst_n          (rst_n),
        .arb_req        (offer_request),
        .arb_advance    (offer_load),
        .arb_grant      (offer_grant),
        .arb_grant_idx  (offer_grant_index),
        .arb_grant_valid(offer_grant_valid)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        offer_valid_q[host] <= 1'b0;
      end else if (offer_load) begin
        offer_valid_q[host] <= offer_grant_valid;
      end
    end

    always_ff @(posedge clk) begin
      if (offer_load && offer_grant_valid) begin
        offer_index_q[host] <= offer_grant_index;
      end
    end

    assign trk_hport_ndr_valid[host] = offer_valid_q[host];
    assign trk_hport_ndr[host].tag = entry_tag[offer_index_q[host]];
    assign trk_hport_ndr[host].status = entry_status[offer_index_q[host]];
  end

  // Read the line of one failed write at a time
  logic error_busy_q;
  logic [LOCAL_W-1:0] error_index_q;
  logic error_found;
  logic [LOCAL_W-1:0] error_pick;
  /* verilator lint_off UNUSEDSIGNAL */
  // The index output is used instead of the one-hot vector.
  logic [ENTRIES-1:0] error_pick_onehot;
  /* verilator lint_on UNUSEDSIGNAL */

  slv_ffs #(
      .N(ENTRIES)
  ) u_error_ffs (
      .ffs_in    (entry_error_pending),
      .ffs_valid (error_found),
      .ffs_idx   (error_pick),
      .ffs_onehot(error_pick_onehot)
  );

  logic error_ram_ren;

  assign error_ram_want  = error_found && !error_busy_q;
  assign error_ram_ren   = error_ram_want && error_ram_grant;
  assign error_ram_raddr = error_pick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_busy_q <= 1'b0;
    end else begin
      error_busy_q <= error_ram_ren;
    end
  end

  always_ff @(posedge clk) begin
    if (error_ram_ren) begin
      error_index_q <= error_pick;
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      error_clear[entry] = error_busy_q && (error_index_q == LOCAL_W'(entry));
    end
  end

  // Send the record as the payload arrives
  logic record_valid_q;
  error_record_t record_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_valid_q <= 1'b0;
    end else begin
      record_valid_q <= error_busy_q;
    end
  end

  always_ff @(posedge clk) begin
    if (error_busy_q) begin
      record_q.code <= ERR_WRITE;
      record_q.host <= entry_host[error_index_q];
      record_q.tag <= entry_tag[error_index_q];
      record_q.mport <= entry_mport[error_index_q];
      record_q.mem_line <= ram_mem_line;
    end
  end

  assign trk_ras_error_valid = record_valid_q;
  assign trk_ras_error = record_q;

endmodule
