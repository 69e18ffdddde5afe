// Tracker allocate stage

module slv_trk_alloc
  import slv_pkg::*;
#(
    parameter  int unsigned PIPE    = 0,
    parameter  int unsigned ENTRIES = 128,
    localparam int unsigned LOCAL_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1,
    localparam int unsigned KEY_W   = LINE_HASH_W + 1
) (
    // Request from decode, with the slot taken at grant
    input logic     dec_trk_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The block index is not needed after decode, and the rest of the request goes to the table.
    input trk_req_t dec_trk_req,
    /* verilator lint_on UNUSEDSIGNAL */

    // Entry table view
    input logic [ENTRIES-1:0] entry_valid,

    // Entry taken by the request
    output logic               alloc_fire_a,
    output logic               alloc_found_a,
    output logic [LOCAL_W-1:0] alloc_index_a,
    output logic [ENTRIES-1:0] alloc_set_a,

    // Class of the request
    output logic [KEY_W-1:0] request_key_a,
    output logic             request_ok_a,
    output logic             request_wrback_a,
    input  logic             request_blocked_a,

    // Bypass requests to memory and to the filter
    output logic       fresh_valid_a,
    output mem_req_t   fresh_req_a,
    output logic       lookup_fresh_valid_a,
    output sf_lookup_t lookup_fresh_a,

    // Slot release of a refused request
    output logic alloc_release_valid_a
);

  logic [ENTRIES-1:0] alloc_onehot_a;
  logic request_write_a;
  logic request_coherent_read_a;
  logic request_filtered_a;

  // Pick the lowest free entry
  slv_ffs #(
      .N(ENTRIES)
  ) u_free_ffs (
      .ffs_in    (~entry_valid),
      .ffs_valid (alloc_found_a),
      .ffs_idx   (alloc_index_a),
      .ffs_onehot(alloc_onehot_a)
  );

  assign alloc_fire_a = dec_trk_valid;
  assign alloc_set_a = alloc_onehot_a & {ENTRIES{alloc_fire_a}};

  // Classify the request
  assign request_key_a = {dec_trk_req.coherent, dec_trk_req.line_hash};
  assign request_ok_a = (dec_trk_req.status == STATUS_OK);
  // Only a coherent WrBack skips the line order; on a private block it is an ordinary write
  assign request_wrback_a = (dec_trk_req.op == OP_WRBACK) && dec_trk_req.coherent;
  assign request_write_a = (dec_trk_req.op == OP_WRNC) || (dec_trk_req.op == OP_WRBACK);
  assign request_coherent_read_a = dec_trk_req.coherent && ((dec_trk_req.op == OP_RDNC) ||
      (dec_trk_req.op == OP_RDS) || (dec_trk_req.op == OP_RDE));
  assign request_filtered_a = request_ok_a && (request_coherent_read_a || request_wrback_a);

  // Build the bypass requests, to memory for private requests and to the filter otherwise
  assign fresh_valid_a = alloc_fire_a && request_ok_a && !request_blocked_a && !request_filtered_a;
  assign fresh_req_a.write = request_write_a;
  assign fresh_req_a.entry = global_entry(alloc_index_a);
  assign fresh_req_a.slot = dec_trk_req.slot;
  assign fresh_req_a.mem_line = dec_trk_req.mem_line;

  assign lookup_fresh_valid_a = alloc_fire_a && request_filtered_a && !request_blocked_a;
  assign lookup_fresh_a.entry = global_entry(alloc_index_a);
  assign lookup_fresh_a.host = dec_trk_req.host;
  assign lookup_fresh_a.op = dec_trk_req.op;
  assign lookup_fresh_a.dpa_line = dec_trk_req.dpa_line;

  // Release the slot of a refused request
  // The host port fills a write's slot from the grant on, so no data move is sent.
  assign alloc_release_valid_a = alloc_fire_a && !request_ok_a;

  function automatic logic [TRK_IDX_W-1:0] global_entry(input logic [LOCAL_W-1:0] local_index);
    logic [TRK_IDX_W-1:0] index;
    index = '0;
    index[LOCAL_W-1:0] = local_index;
    index[TRK_IDX_W-1] = PIPE[0];
    return index;
  endfunction

endmodule
