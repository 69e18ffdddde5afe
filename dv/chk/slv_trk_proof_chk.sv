// Tracker entry accounting checker

module slv_trk_proof_chk
  import slv_pkg::*;
#(
    parameter  int unsigned PIPE       = 0,
    parameter  int unsigned ENTRIES    = 128,
    parameter  int unsigned NUM_HOSTS  = 8,
    parameter  int unsigned NUM_MPORTS = 4,
    localparam int unsigned LOCAL_W    = (ENTRIES > 1) ? $clog2(ENTRIES) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic                             dec_trk_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the host and tag name an entry here.
    input trk_req_t                         dec_trk_req,
    input mem_done_t  [NUM_MPORTS-1:0]      mport_trk_rd_done,
    input ndr_ready_t [ NUM_HOSTS-1:0]      trk_hport_ndr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [NUM_MPORTS-1:0]      mport_trk_rd_done_valid,
    input logic       [ NUM_HOSTS-1:0]      hport_trk_ndr_take,
    input logic       [ NUM_HOSTS-1:0][3:0] trk_qos_entry_free_count,
    input logic       [   COUNT_W-1:0]      trk_qos_occupancy,
    input logic       [   ENTRIES-1:0]      entry_valid,
    input logic       [   LOCAL_W-1:0]      alloc_index,

    // Entries the filter path opens and closes inside the tracker
    input logic [ENTRIES-1:0] evict_alloc_set,
    input logic [ENTRIES-1:0] evict_retire,
    input logic [ENTRIES-1:0] retire_set,

    // Lane winners
    input logic [ENTRIES-1:0] lane_set
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Model every entry from the ports
  logic [ENTRIES-1:0] model_valid_q;
  logic [ENTRIES-1:0][HOST_W-1:0] model_host_q;
  logic [ENTRIES-1:0][TAG_W-1:0] model_tag_q;
  logic [ENTRIES-1:0] model_evict_q;
  logic [ENTRIES-1:0] model_ndr_q;
  logic [ENTRIES-1:0] model_coherent_read_q;
  logic [ENTRIES-1:0] model_read_wait_q;
  logic [ENTRIES-1:0] read_done;
  logic [ENTRIES-1:0] read_free;
  logic [ENTRIES-1:0] ndr_free;
  int charged_q;
  int valid_count;
  int reported_frees;
  int evict_count;

  always_comb begin
    read_done = '0;
    ndr_free  = '0;
    for (int unsigned port = 0; port < NUM_MPORTS; port++) begin
      if (mport_trk_rd_done_valid[port] &&
          (mport_trk_rd_done[port].entry[TRK_IDX_W-1] == PIPE[0])) begin
        read_done[mport_trk_rd_done[port].entry[LOCAL_W-1:0]] = 1'b1;
      end
    end

    // Private reads leave when they win their lane, coherent reads at their DRS take and
    // evictions at their last BIAck
    read_done &= ~model_coherent_read_q;
    read_free = lane_set & model_read_wait_q;
    ndr_free  = model_valid_q & ((retire_set & model_coherent_read_q) | evict_retire);

    // Free the write or refused request that an NDR take names. A read's host and tag can
    // belong to a newer request before the read is freed, and an eviction's are stale or unset.
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      if (hport_trk_ndr_take[host]) begin
        for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
          if (model_valid_q[entry] && model_ndr_q[entry] &&
              (model_host_q[entry] == HOST_W'(host)) &&
              (model_tag_q[entry] == trk_hport_ndr[host].tag)) begin
            ndr_free[entry] = 1'b1;
          end
        end
      end
    end
    valid_count = $countones(model_valid_q);
    evict_count = $countones(model_valid_q & model_evict_q);
    reported_frees = 0;
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      reported_frees += int'(trk_qos_entry_free_count[host]);
    end
  end

  // Apply allocations as masks, with evictions last
  logic [ENTRIES-1:0] alloc_mask;
  logic alloc_coherent_read;
  logic alloc_ndr;

  assign alloc_mask = dec_trk_valid ? (ENTRIES'(1) << alloc_index) : '0;
  assign alloc_coherent_read = dec_trk_req.coherent && (dec_trk_req.status == STATUS_OK) &&
      ((dec_trk_req.op == OP_RDNC) || (dec_trk_req.op == OP_RDS) || (dec_trk_req.op == OP_RDE));
  assign alloc_ndr = (dec_trk_req.status != STATUS_OK) || (dec_trk_req.op == OP_WRNC) ||
      (dec_trk_req.op == OP_WRBACK);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_valid_q <= '0;
      model_evict_q <= '0;
      model_ndr_q <= '0;
      model_coherent_read_q <= '0;
      model_read_wait_q <= '0;
      charged_q <= 0;
    end else begin
      charged_q <= charged_q + int'(dec_trk_valid) - reported_frees;
      model_valid_q <= (model_valid_q & ~read_free & ~ndr_free) | alloc_mask | evict_alloc_set;
      model_read_wait_q <= (model_read_wait_q | read_done) & ~read_free;
      model_evict_q <= (model_evict_q & ~alloc_mask) | evict_alloc_set;
      model_ndr_q <= ((model_ndr_q & ~alloc_mask) | (alloc_mask & {ENTRIES{alloc_ndr}})) &
          ~evict_alloc_set;
      model_coherent_read_q <= ((model_coherent_read_q & ~alloc_mask) |
                                (alloc_mask & {ENTRIES{alloc_coherent_read}})) & ~evict_alloc_set;
      if (dec_trk_valid) begin
        model_host_q[alloc_index] <= dec_trk_req.host;
        model_tag_q[alloc_index] <= dec_trk_req.tag;
      end
    end
  end

  // Never reuse a live entry
  alloc_of_free_entry :
  assert property (dec_trk_valid |-> !model_valid_q[alloc_index])
  else $error("entry %0d allocated while it holds a request", alloc_index);

  // Never lose an entry
  entries_match_model :
  assert property (entry_valid == model_valid_q)
  else $error("valid entries %h, live requests %h", entry_valid, model_valid_q);

  // Report every free once
  charge_conserved :
  assert property (charged_q == valid_count - evict_count + reported_frees)
  else
    $error(
        "%0d entries charged, %0d valid, %0d of them evictions, and %0d frees reported",
        charged_q,
        valid_count,
        evict_count,
        reported_frees
    );

  occupancy_matches :
  assert property (int'(trk_qos_occupancy) == valid_count)
  else $error("occupancy %0d with %0d entries valid", trk_qos_occupancy, valid_count);

endmodule

bind slv_trk slv_trk_proof_chk #(
    .PIPE      (PIPE),
    .ENTRIES   (ENTRIES),
    .NUM_HOSTS (NUM_HOSTS),
    .NUM_MPORTS(NUM_MPORTS)
) u_slv_trk_proof_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .dec_trk_valid           (dec_trk_valid),
    .dec_trk_req             (dec_trk_req),
    .mport_trk_rd_done       (mport_trk_rd_done),
    .trk_hport_ndr           (trk_hport_ndr),
    .mport_trk_rd_done_valid (mport_trk_rd_done_valid),
    .hport_trk_ndr_take      (hport_trk_ndr_take),
    .trk_qos_entry_free_count(trk_qos_entry_free_count),
    .trk_qos_occupancy       (trk_qos_occupancy),
    .entry_valid             (entry_valid),
    .alloc_index             (alloc_index_a),
    .evict_alloc_set         (evict_alloc_set_v),
    .evict_retire            (evict_retire_e),
    .retire_set              (retire_set_e),
    .lane_set                (lane_set_e)
);
