// Tracker lookups at the snoop filter

module slv_trk_lookup
  import slv_pkg::*;
#(
    parameter  int unsigned PIPE          = 0,
    parameter  int unsigned ENTRIES       = 128,
    parameter  int unsigned EVICT_RESERVE = 2,
    localparam int unsigned LOCAL_W       = (ENTRIES > 1) ? $clog2(ENTRIES) : 1
) (
    input logic clk,
    input logic rst_n,

    // Entry table view
    input  logic [ENTRIES-1:0]             entry_wrback_candidate,
    input  logic [ENTRIES-1:0]             entry_read_candidate,
    input  logic [ENTRIES-1:0]             entry_evict,
    input  logic [ENTRIES-1:0][HOST_W-1:0] entry_host,
    input  logic [ENTRIES-1:0]             evict_held,
    output logic [ENTRIES-1:0]             lookup_set,
    output logic [ENTRIES-1:0]             lookup_drop,

    // Victim lines of eviction entries
    input logic [EVICT_RESERVE-1:0]                 record_valid,
    input logic [EVICT_RESERVE-1:0][   LOCAL_W-1:0] record_entry,
    input logic [EVICT_RESERVE-1:0][DPA_LINE_W-1:0] record_line,

    // Payload read
    output logic                  lookup_ram_want,
    input  logic                  lookup_ram_grant,
    output logic [   LOCAL_W-1:0] lookup_ram_raddr,
    input  logic [DPA_LINE_W-1:0] ram_dpa_line,
    input  logic [    HOST_W-1:0] ram_host,
    input  op_e                   ram_op,

    // Request from the allocate stage
    input  logic       fresh_valid,
    input  logic       fresh_wrback,
    input  sf_lookup_t fresh_lookup,
    output logic       fresh_take,

    output logic       trk_sf_lookup_valid,
    output sf_lookup_t trk_sf_lookup,
    input  logic       sf_trk_read_ready,
    input  logic       sf_trk_wrback_ready
);

  // Hold one WrBack or eviction and one read, each presented against its own ready
  logic wrback_valid_l;
  logic wrback_loading_r;
  logic wrback_from_ram_r;
  logic [LOCAL_W-1:0] wrback_index_r;
  sf_lookup_t wrback_lookup_l;
  logic read_valid_l;
  logic read_loading_r;
  logic [LOCAL_W-1:0] read_index_r;
  sf_lookup_t read_lookup_l;
  logic wrback_fire_l;
  logic read_send_l;
  logic read_held_l;
  logic read_fire_l;
  logic read_drop_l;
  logic wrback_open_l;
  logic read_open_l;

  // Present a WrBack first, and a read only when the filter can take it
  assign wrback_fire_l = wrback_valid_l && sf_trk_wrback_ready;
  assign read_send_l = read_valid_l && sf_trk_read_ready && !wrback_fire_l;

  // Drop a read held by an eviction, so that its entry waits and is picked again at retirement
  // Only the valid sees the hold, to keep it off the refill path from the ready to the payload
  // RAM. The WrBack's valid is lowered in a drop cycle, because the data select shows the read.
  assign read_held_l = evict_held[read_lookup_l.entry[LOCAL_W-1:0]];
  assign read_fire_l = read_send_l && !read_held_l;
  assign read_drop_l = read_send_l && read_held_l;
  assign trk_sf_lookup_valid = read_fire_l || (wrback_valid_l && !read_send_l);
  assign trk_sf_lookup = read_send_l ? read_lookup_l : wrback_lookup_l;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      lookup_drop[entry] = read_drop_l && (read_lookup_l.entry[LOCAL_W-1:0] == LOCAL_W'(entry));
    end
  end

  // Refill a register in the cycle its lookup transfers or is dropped
  assign wrback_open_l = !wrback_loading_r && (!wrback_valid_l || wrback_fire_l);
  assign read_open_l   = !read_loading_r && (!read_valid_l || read_send_l);

  // Pick a waiting WrBack or eviction
  logic [ENTRIES-1:0] wrback_request_p;
  logic [LOCAL_W-1:0] wrback_pick_p;
  logic wrback_pick_valid_p;
  logic wrback_wants_ram_p;
  logic wrback_go_p;

  assign wrback_request_p = entry_wrback_candidate;

  slv_rr_pick #(
      .N(ENTRIES)
  ) u_wrback_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .pick_req    (wrback_request_p),
      .pick_advance(wrback_go_p),
      .pick_idx    (wrback_pick_p),
      .pick_valid  (wrback_pick_valid_p)
  );

  // An eviction keeps its victim line in flops and needs no payload read
  assign wrback_wants_ram_p = wrback_pick_valid_p && wrback_open_l && !entry_evict[wrback_pick_p];
  assign wrback_go_p = wrback_pick_valid_p && wrback_open_l &&
      (entry_evict[wrback_pick_p] || lookup_ram_grant);

  // Pick a read at the head of its line
  logic [ENTRIES-1:0] read_request_p;
  logic [LOCAL_W-1:0] read_pick_p;
  logic read_pick_valid_p;
  logic read_go_p;

  assign read_request_p = entry_read_candidate;

  slv_rr_pick #(
      .N(ENTRIES)
  ) u_read_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .pick_req    (read_request_p),
      .pick_advance(read_go_p),
      .pick_idx    (read_pick_p),
      .pick_valid  (read_pick_valid_p)
  );

  assign read_go_p = read_pick_valid_p && read_open_l && lookup_ram_grant && !wrback_wants_ram_p;

  // Read the payload of one pick
  assign lookup_ram_want = wrback_wants_ram_p || (read_pick_valid_p && read_open_l);
  assign lookup_ram_raddr = wrback_wants_ram_p ? wrback_pick_p : read_pick_p;

  // Move the picks to their lookup state as they load, from registers
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      lookup_set[entry] = (wrback_loading_r && (wrback_index_r == LOCAL_W'(entry))) ||
          (read_loading_r && (read_index_r == LOCAL_W'(entry)));
    end
  end

  // Bypass the payload RAM when nothing of the class waits
  assign fresh_take = fresh_valid && (fresh_wrback ? (wrback_open_l && !wrback_pick_valid_p) :
      (read_open_l && !read_pick_valid_p));

  // Find the victim line of an eviction
  logic [DPA_LINE_W-1:0] victim_line_r;

  always_comb begin
    victim_line_r = '0;
    for (int unsigned record = 0; record < EVICT_RESERVE; record++) begin
      if (record_valid[record] && (record_entry[record] == wrback_index_r)) begin
        victim_line_r = victim_line_r | record_line[record];
      end
    end
  end

  // Load the registers
  logic wrback_load_r;
  logic read_load_r;

  assign wrback_load_r = wrback_loading_r || (fresh_take && fresh_wrback);
  assign read_load_r   = read_loading_r || (fresh_take && !fresh_wrback);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrback_loading_r <= 1'b0;
      read_loading_r   <= 1'b0;
      wrback_valid_l   <= 1'b0;
      read_valid_l     <= 1'b0;
    end else begin
      wrback_loading_r <= wrback_go_p;
      read_loading_r   <= read_go_p;
      if (wrback_load_r || wrback_fire_l) begin
        wrback_valid_l <= wrback_load_r;
      end
      if (read_load_r || read_send_l) begin
        read_valid_l <= read_load_r;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wrback_go_p) begin
      wrback_index_r    <= wrback_pick_p;
      wrback_from_ram_r <= !entry_evict[wrback_pick_p];
    end
    if (read_go_p) begin
      read_index_r <= read_pick_p;
    end
  end

  // Take the fields of a pick from its payload read, and an eviction's host from its entry
  always_ff @(posedge clk) begin
    if (wrback_loading_r) begin
      wrback_lookup_l.entry    <= global_entry(wrback_index_r);
      wrback_lookup_l.host     <= wrback_from_ram_r ? ram_host : entry_host[wrback_index_r];
      wrback_lookup_l.op       <= wrback_from_ram_r ? ram_op : OP_EVICT;
      wrback_lookup_l.dpa_line <= wrback_from_ram_r ? ram_dpa_line : victim_line_r;
    end else if (fresh_take && fresh_wrback) begin
      wrback_lookup_l <= fresh_lookup;
    end
    if (read_loading_r) begin
      read_lookup_l.entry    <= global_entry(read_index_r);
      read_lookup_l.host     <= ram_host;
      read_lookup_l.op       <= ram_op;
      read_lookup_l.dpa_line <= ram_dpa_line;
    end else if (fresh_take && !fresh_wrback) begin
      read_lookup_l <= fresh_lookup;
    end
  end

  function automatic logic [TRK_IDX_W-1:0] global_entry(input logic [LOCAL_W-1:0] local_index);
    logic [TRK_IDX_W-1:0] index;
    index = '0;
    index[LOCAL_W-1:0] = local_index;
    index[TRK_IDX_W-1] = PIPE[0];
    return index;
  endfunction

endmodule
