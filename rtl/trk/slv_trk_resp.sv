// Tracker responses, slot releases and write error records

module slv_trk_resp
  import slv_pkg::*;
#(
    parameter  int unsigned ENTRIES   = 128,
    parameter  int unsigned NUM_HOSTS = 8,
    localparam int unsigned LOCAL_W   = (ENTRIES > 1) ? $clog2(ENTRIES) : 1
) (
    input logic clk,
    input logic rst_n,

    // Field write at allocation
    input logic                  alloc_fire,
    input logic [   LOCAL_W-1:0] alloc_index,
    input logic [    HOST_W-1:0] alloc_host,
    input logic [     TAG_W-1:0] alloc_tag,
    input logic [   MPORT_W-1:0] alloc_mport,
    input logic [SLOT_IDX_W-1:0] alloc_slot,

    // Entry table view
    input logic    [ENTRIES-1:0]             entry_ndr_ready,
    input logic    [ENTRIES-1:0]             entry_error_pending,
    input logic    [ENTRIES-1:0]             entry_release_pending,
    input logic    [ENTRIES-1:0][HOST_W-1:0] entry_host,
    input status_e [ENTRIES-1:0]             entry_status,

    // Payload read for the error record
    output logic                  error_ram_want,
    input  logic                  error_ram_grant,
    output logic [   LOCAL_W-1:0] error_ram_raddr,
    input  logic [MEM_LINE_W-1:0] ram_mem_line,
    output logic [   ENTRIES-1:0] error_clear,

    // Slot release of a refused request
    input  logic               alloc_release_valid,
    output logic               alloc_release_taken,
    output logic [ENTRIES-1:0] release_clear,

    // Frees on take
    output logic [  ENTRIES-1:0] take_free,
    output logic [NUM_HOSTS-1:0] take_valid,

    output logic       [NUM_HOSTS-1:0] trk_hport_ndr_valid,
    output ndr_ready_t [NUM_HOSTS-1:0] trk_hport_ndr,
    input  logic       [NUM_HOSTS-1:0] hport_trk_ndr_take,

    output logic                  trk_dbuf_release_valid,
    output logic [SLOT_IDX_W-1:0] trk_dbuf_release_slot,

    output logic          trk_ras_error_valid,
    output error_record_t trk_ras_error
);

  localparam int unsigned HOST_IDS = 1 << HOST_W;
  localparam int unsigned QUEUE_DEPTH = 2;

  typedef struct packed {
    logic [LOCAL_W-1:0] index;
    ndr_ready_t         ndr;
  } offer_t;

  typedef struct packed {
    logic [HOST_W-1:0] host;
    logic [TAG_W-1:0] tag;
    logic [MPORT_W-1:0] mport;
    logic [SLOT_IDX_W-1:0] slot;
  } field_t;

  // Pick the lowest pending failed write
  logic error_busy_r;
  logic [LOCAL_W-1:0] error_index_r;
  logic error_found_p;
  logic [LOCAL_W-1:0] error_pick_p;
  logic error_ram_ren_p;

  slv_ffs_index #(
      .N(ENTRIES)
  ) u_error_ffs (
      .ffs_in   (entry_error_pending),
      .ffs_valid(error_found_p),
      .ffs_idx  (error_pick_p)
  );

  assign error_ram_want  = error_found_p && !error_busy_r;
  assign error_ram_ren_p = error_ram_want && error_ram_grant;
  assign error_ram_raddr = error_pick_p;

  // Release a waiting slot, or a new one at once when none waits
  // A release follows its allocation by at least a cycle, so that the data buffer never sees an
  // allocation and a release of one slot together.
  logic release_found_p;
  logic [LOCAL_W-1:0] release_pick_p;
  logic [ENTRIES-1:0] release_onehot_p;
  logic release_fire_p;
  logic release_valid_o;
  logic release_read_r;
  logic [SLOT_IDX_W-1:0] release_slot_r;

  slv_ffs #(
      .N(ENTRIES)
  ) u_release_ffs (
      .ffs_in    (entry_release_pending),
      .ffs_valid (release_found_p),
      .ffs_idx   (release_pick_p),
      .ffs_onehot(release_onehot_p)
  );

  assign release_fire_p = release_found_p && !error_ram_ren_p;
  assign release_clear = release_fire_p ? release_onehot_p : '0;
  assign alloc_release_taken = alloc_release_valid && !release_found_p;

  // Pick one answer a cycle for a host with room in its queue
  // The error record and the release read the fields first, and the pick waits for them.
  logic [HOST_IDS-1:0] host_room_p;
  logic [ENTRIES-1:0] offered_q;
  logic [ENTRIES-1:0] pick_request_p;
  logic [ENTRIES-1:0] pick_grant_p;
  logic [LOCAL_W-1:0] pick_index_p;
  logic pick_found_p;
  logic pick_fire_p;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      pick_request_p[entry] = entry_ndr_ready[entry] && !offered_q[entry] &&
          host_room_p[entry_host[entry]];
    end
  end

  slv_rr_pick #(
      .N(ENTRIES)
  ) u_pick_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .pick_req    (pick_request_p),
      .pick_advance(pick_fire_p),
      .pick_idx    (pick_index_p),
      .pick_valid  (pick_found_p)
  );

  assign pick_fire_p = pick_found_p && !error_ram_ren_p && !release_fire_p;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      pick_grant_p[entry] = (pick_index_p == LOCAL_W'(entry));
    end
  end

  // Mark picked entries until their take frees them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered_q <= '0;
    end else if (pick_fire_p || (take_valid != '0)) begin
      offered_q <= (offered_q & ~take_free) | (pick_fire_p ? pick_grant_p : '0);
    end
  end

  // Read the picked entry's fields, or those of the failed write
  logic field_ren_p;
  logic [LOCAL_W-1:0] field_index_p;
  field_t field_wdata_a;
  field_t read_field_r;
  logic read_valid_r;
  logic [LOCAL_W-1:0] read_index_r;
  status_e read_status_r;

  assign field_ren_p = pick_fire_p || release_fire_p || error_ram_ren_p;

  always_comb begin
    if (error_ram_ren_p) begin
      field_index_p = error_pick_p;
    end else if (release_fire_p) begin
      field_index_p = release_pick_p;
    end else begin
      field_index_p = pick_index_p;
    end
  end

  assign field_wdata_a.host  = alloc_host;
  assign field_wdata_a.tag   = alloc_tag;
  assign field_wdata_a.mport = alloc_mport;
  assign field_wdata_a.slot  = alloc_slot;

  slv_ram_1r1w #(
      .WORDS(ENTRIES),
      .WIDTH($bits(field_t))
  ) u_field_ram (
      .clk      (clk),
      .ram_ren  (field_ren_p),
      .ram_raddr(field_index_p),
      .ram_rdata(read_field_r),
      .ram_wen  (alloc_fire),
      .ram_waddr(alloc_index),
      .ram_wdata(field_wdata_a)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_r <= 1'b0;
    end else begin
      read_valid_r <= pick_fire_p;
    end
  end

  // Load the index and status at every found pick, whether or not it fires, because only the
  // cycle after a fired pick reads them. The late error and release grants then stay off the
  // status mux.
  always_ff @(posedge clk) begin
    if (pick_found_p) begin
      read_index_r  <= pick_index_p;
      read_status_r <= entry_status[pick_index_p];
    end
  end

  offer_t read_offer_r;

  assign read_offer_r.index = read_index_r;
  assign read_offer_r.ndr.tag = read_field_r.tag;
  assign read_offer_r.ndr.status = read_status_r;

  // Queue up to two answers per host, offering the read answer at once when the queue is empty
  logic [NUM_HOSTS-1:0][LOCAL_W-1:0] offer_index_o;

  for (genvar host = 0; host < NUM_HOSTS; host++) begin : g_host
    localparam logic [HOST_W-1:0] HOST_ID = HOST_W'(host);

    logic read_here_r;
    logic [1:0] count_q;
    offer_t [QUEUE_DEPTH-1:0] queue_q;
    logic queue_empty;
    logic queue_full;
    logic push;
    logic pop;
    offer_t offer_o;

    assign read_here_r = read_valid_r && (read_field_r.host == HOST_ID);
    assign queue_empty = (count_q == 2'd0);
    assign queue_full = (count_q == 2'(QUEUE_DEPTH));

    // Count the answer being read against the room, so that the pick does not wait for the take
    assign host_room_p[host] = !queue_full && !((count_q == 2'(QUEUE_DEPTH - 1)) && read_here_r);

    assign offer_o = queue_empty ? read_offer_r : queue_q[0];
    assign trk_hport_ndr_valid[host] = !queue_empty || read_here_r;
    assign trk_hport_ndr[host] = offer_o.ndr;
    assign offer_index_o[host] = offer_o.index;
    assign take_valid[host] = hport_trk_ndr_take[host] && trk_hport_ndr_valid[host];

    assign pop = take_valid[host] && !queue_empty;
    assign push = read_here_r && !(queue_empty && hport_trk_ndr_take[host]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
      end else if (push != pop) begin
        count_q <= push ? count_q + 2'd1 : count_q - 2'd1;
      end
    end

    // Shift the second answer up, or write the read answer behind the head
    always_ff @(posedge clk) begin
      if (pop && queue_full) begin
        queue_q[0] <= queue_q[1];
      end else if (push && (queue_empty || pop)) begin
        queue_q[0] <= read_offer_r;
      end
      if (push && !pop && !queue_empty) begin
        queue_q[1] <= read_offer_r;
      end
    end
  end

  for (genvar host = NUM_HOSTS; host < HOST_IDS; host++) begin : g_no_host
    assign host_room_p[host] = 1'b0;
  end

  // Accept takes of offered entries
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

  // Clear the failed write once its line is read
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
      record_o.host <= read_field_r.host;
      record_o.tag <= read_field_r.tag;
      record_o.mport <= read_field_r.mport;
      record_o.mem_line <= ram_mem_line;
    end
  end

  assign trk_ras_error_valid = record_valid_o;
  assign trk_ras_error = record_o;

  // Send the release from the field read or from the new request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_o <= 1'b0;
      release_read_r  <= 1'b0;
    end else begin
      release_valid_o <= release_fire_p || alloc_release_taken;
      release_read_r  <= release_fire_p;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_release_taken) begin
      release_slot_r <= alloc_slot;
    end
  end

  assign trk_dbuf_release_valid = release_valid_o;
  assign trk_dbuf_release_slot  = release_read_r ? read_field_r.slot : release_slot_r;

endmodule
