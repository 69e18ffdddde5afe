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
    input  op_e  [ENTRIES-1:0]             entry_op,
    output logic [ENTRIES-1:0]             lookup_set,

    // Victim lines of eviction entries
    input logic [EVICT_RESERVE-1:0]                 record_valid,
    input logic [EVICT_RESERVE-1:0][   LOCAL_W-1:0] record_entry,
    input logic [EVICT_RESERVE-1:0][DPA_LINE_W-1:0] record_line,

    // Payload read
    output logic                  lookup_ram_want,
    input  logic                  lookup_ram_grant,
    output logic [   LOCAL_W-1:0] lookup_ram_raddr,
    input  logic [DPA_LINE_W-1:0] ram_dpa_line,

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
  logic wrback_valid_q;
  logic wrback_loading_q;
  logic wrback_from_ram_q;
  logic [LOCAL_W-1:0] wrback_index_q;
  sf_lookup_t wrback_lookup_q;
  logic read_valid_q;
  logic read_loading_q;
  logic [LOCAL_W-1:0] read_index_q;
  sf_lookup_t read_lookup_q;
  logic wrback_fire;
  logic read_fire;
  logic wrback_open;
  logic read_open;

  // Present a WrBack first, and a read only when the filter can take it
  assign wrback_fire = wrback_valid_q && sf_trk_wrback_ready;
  assign read_fire = read_valid_q && sf_trk_read_ready && !wrback_fire;
  assign trk_sf_lookup_valid = wrback_valid_q || read_fire;
  assign trk_sf_lookup = read_fire ? read_lookup_q : wrback_lookup_q;

  assign wrback_open = !wrback_valid_q && !wrback_loading_q;
  assign read_open = !read_valid_q && !read_loading_q;

  // Pick a waiting WrBack or eviction
  logic [ENTRIES-1:0] wrback_request;
  /* verilator lint_off UNUSEDSIGNAL */
  // The index output is used instead of the grant vector.
  logic [ENTRIES-1:0] wrback_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LOCAL_W-1:0] wrback_pick;
  logic wrback_pick_valid;
  logic wrback_wants_ram;
  logic wrback_go;

  assign wrback_request = entry_wrback_candidate & {ENTRIES{wrback_open}};

  slv_rr_arb #(
      .N(ENTRIES)
  ) u_wrback_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .arb_req        (wrback_request),
      .arb_advance    (wrback_go),
      .arb_grant      (wrback_grant),
      .arb_grant_idx  (wrback_pick),
      .arb_grant_valid(wrback_pick_valid)
  );

  // An eviction keeps its victim line in flops and needs no payload read
  assign wrback_wants_ram = wrback_pick_valid && !entry_evict[wrback_pick];
  assign wrback_go = wrback_pick_valid && (entry_evict[wrback_pick] || lookup_ram_grant);

  // Pick a read at the head of its line
  logic [ENTRIES-1:0] read_request;
  /* verilator lint_off UNUSEDSIGNAL */
  // The index output is used instead of the grant vector.
  logic [ENTRIES-1:0] read_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LOCAL_W-1:0] read_pick;
  logic read_pick_valid;
  logic read_go;

  assign read_request = entry_read_candidate & {ENTRIES{read_open}};

  slv_rr_arb #(
      .N(ENTRIES)
  ) u_read_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .arb_req        (read_request),
      .arb_advance    (read_go),
      .arb_grant      (read_grant),
      .arb_grant_idx  (read_pick),
      .arb_grant_valid(read_pick_valid)
  );

  assign read_go = read_pick_valid && lookup_ram_grant && !wrback_wants_ram;

  // Read the payload of one pick
  assign lookup_ram_want = wrback_wants_ram || read_pick_valid;
  assign lookup_ram_raddr = wrback_wants_ram ? wrback_pick : read_pick;


  // Move the picks to their lookup state as they load, from registers
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      lookup_set[entry] = (wrback_loading_q && (wrback_index_q == LOCAL_W'(entry))) ||
          (read_loading_q && (read_index_q == LOCAL_W'(entry)));
    end
  end

  // Bypass the payload RAM when nothing of the class waits
  assign fresh_take = fresh_valid &&
      (fresh_wrback ? (wrback_open && !wrback_pick_valid) : (read_open && !read_pick_valid));

  // Find the victim line of an eviction
  logic [DPA_LINE_W-1:0] victim_line;

  always_comb begin
    victim_line = '0;
    for (int unsigned record = 0; record < EVICT_RESERVE; record++) begin
      if (record_valid[record] && (record_entry[record] == wrback_index_q)) begin
        victim_line = victim_line | record_line[record];
      end
    end
  end

  // Load the registers
  logic wrback_load;
  logic read_load;

  assign wrback_load = wrback_loading_q || (fresh_take && fresh_wrback);
  assign read_load   = read_loading_q || (fresh_take && !fresh_wrback);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrback_loading_q <= 1'b0;
      read_loading_q   <= 1'b0;
      wrback_valid_q   <= 1'b0;
      read_valid_q     <= 1'b0;
    end else begin
      wrback_loading_q <= wrback_go;
      read_loading_q   <= read_go;
      if (wrback_load || wrback_fire) begin
        wrback_valid_q <= wrback_load;
      end
      if (read_load || read_fire) begin
        read_valid_q <= read_load;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wrback_go) begin
      wrback_index_q    <= wrback_pick;
      wrback_from_ram_q <= !entry_evict[wrback_pick];
    end
    if (read_go) begin
      read_index_q <= read_pick;
    end
  end

  always_ff @(posedge clk) begin
    if (wrback_loading_q) begin
      wrback_lookup_q.entry    <= global_entry(wrback_index_q);
      wrback_lookup_q.host     <= entry_host[wrback_index_q];
      wrback_lookup_q.op       <= entry_op[wrback_index_q];
      wrback_lookup_q.dpa_line <= wrback_from_ram_q ? ram_dpa_line : victim_line;
    end else if (fresh_take && fresh_wrback) begin
      wrback_lookup_q <= fresh_lookup;
    end
    if (read_loading_q) begin
      read_lookup_q.entry    <= global_entry(read_index_q);
      read_lookup_q.host     <= entry_host[read_index_q];
      read_lookup_q.op       <= entry_op[read_index_q];
      read_lookup_q.dpa_line <= ram_dpa_line;
    end else if (fresh_take && !fresh_wrback) begin
      read_lookup_q <= fresh_lookup;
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
