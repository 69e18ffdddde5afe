// Tracker proof harness

module slv_trk_formal
  import slv_pkg::*;
#(
    parameter int unsigned ENTRIES    = 4,
    parameter int unsigned NUM_HOSTS  = 2,
    parameter int unsigned NUM_MPORTS = 1
) (
    input logic clk,

    input logic     dec_trk_valid,
    input trk_req_t dec_trk_req,

    input logic                  dbuf_trk_slot_valid,
    input logic [SLOT_IDX_W-1:0] dbuf_trk_slot,

    input logic [NUM_MPORTS-1:0] mport_trk_ready,

    input logic      [NUM_MPORTS-1:0] mport_trk_rd_done_valid,
    input mem_done_t [NUM_MPORTS-1:0] mport_trk_rd_done,
    input logic      [NUM_MPORTS-1:0] mport_trk_wr_done_valid,
    input mem_done_t [NUM_MPORTS-1:0] mport_trk_wr_done,

    input logic [NUM_HOSTS-1:0] hport_trk_ndr_take,

    input logic sf_trk_read_ready,
    input logic sf_trk_wrback_ready,

    input logic [NUM_HOSTS-1:0]                 hport_trk_drs_take,
    input logic [NUM_HOSTS-1:0][SLOT_IDX_W-1:0] hport_trk_drs_slot
);

  localparam int unsigned LOCAL_W = $clog2(ENTRIES);
  localparam int unsigned COUNT_SUM_W = $clog2(ENTRIES + 2 * NUM_MPORTS + NUM_HOSTS + 1) + 1;

  // Hold reset for the first cycle
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // Unit under proof
  logic                                trk_dbuf_alloc_valid;
  slot_alloc_t                         trk_dbuf_alloc;
  logic                                trk_dbuf_release_valid;
  logic          [SLOT_IDX_W-1:0]      trk_dbuf_release_slot;
  logic                                trk_hport_move_valid;
  rwd_move_t                           trk_hport_move;
  logic          [NUM_MPORTS-1:0]      trk_mport_valid;
  mem_req_t                            trk_mport_req;
  logic          [ NUM_HOSTS-1:0]      trk_hport_ndr_valid;
  ndr_ready_t    [ NUM_HOSTS-1:0]      trk_hport_ndr;
  logic          [ NUM_HOSTS-1:0][3:0] trk_qos_entry_free_count;
  logic          [   COUNT_W-1:0]      trk_qos_occupancy;
  logic          [           1:0]      trk_dcm_gen_busy;
  logic          [ NUM_HOSTS-1:0]      trk_hport_busy;
  logic                                trk_ras_error_valid;
  error_record_t                       trk_ras_error;
  logic                                trk_sf_lookup_valid;
  sf_lookup_t                          trk_sf_lookup;
  logic                                sf_trk_result_valid;
  sf_result_t                          sf_trk_result;
  logic                                trk_sf_evict_valid;
  logic          [ TRK_IDX_W-1:0]      trk_sf_evict_entry;

  // Pass every lookup one cycle after it transfers
  // The filter is tied so that coherent requests always get SF_PROCEED, and it starts no
  // back-invalidate and no eviction. The readies stay free, so WrBack priority and the read
  // hold are explored. The eviction path is covered by the unit tests, not by this proof.
  logic                                lookup_fire;
  logic                                lookup_read;

  assign lookup_read = (trk_sf_lookup.op == OP_RDNC) || (trk_sf_lookup.op == OP_RDS) ||
      (trk_sf_lookup.op == OP_RDE);
  assign lookup_fire = trk_sf_lookup_valid &&
      (lookup_read ? sf_trk_read_ready : sf_trk_wrback_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sf_trk_result_valid <= 1'b0;
      sf_trk_result <= '0;
    end else begin
      sf_trk_result_valid <= lookup_fire;
      sf_trk_result <= '0;
      sf_trk_result.entry <= trk_sf_lookup.entry;
      sf_trk_result.outcome <= SF_PROCEED;
    end
  end

  slv_trk #(
      .PIPE         (0),
      .ENTRIES      (ENTRIES),
      .NUM_HOSTS    (NUM_HOSTS),
      .NUM_MPORTS   (NUM_MPORTS),
      .RWD_RESERVE  (1),
      .EVICT_RESERVE(1)
  ) u_trk (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .dec_trk_valid           (dec_trk_valid),
      .dec_trk_req             (dec_trk_req),
      .dbuf_trk_slot_valid     (dbuf_trk_slot_valid),
      .dbuf_trk_slot           (dbuf_trk_slot),
      .trk_dbuf_alloc_valid    (trk_dbuf_alloc_valid),
      .trk_dbuf_alloc          (trk_dbuf_alloc),
      .trk_dbuf_release_valid  (trk_dbuf_release_valid),
      .trk_dbuf_release_slot   (trk_dbuf_release_slot),
      .trk_hport_move_valid    (trk_hport_move_valid),
      .trk_hport_move          (trk_hport_move),
      .trk_mport_valid         (trk_mport_valid),
      .trk_mport_req           (trk_mport_req),
      .mport_trk_ready         (mport_trk_ready),
      .mport_trk_rd_done_valid (mport_trk_rd_done_valid),
      .mport_trk_rd_done       (mport_trk_rd_done),
      .mport_trk_wr_done_valid (mport_trk_wr_done_valid),
      .mport_trk_wr_done       (mport_trk_wr_done),
      .trk_hport_ndr_valid     (trk_hport_ndr_valid),
      .trk_hport_ndr           (trk_hport_ndr),
      .hport_trk_ndr_take      (hport_trk_ndr_take),
      .trk_qos_entry_free_count(trk_qos_entry_free_count),
      .trk_qos_occupancy       (trk_qos_occupancy),
      .trk_dcm_gen_busy        (trk_dcm_gen_busy),
      .trk_hport_busy          (trk_hport_busy),
      .trk_ras_error_valid     (trk_ras_error_valid),
      .trk_ras_error           (trk_ras_error),
      .trk_sf_lookup_valid     (trk_sf_lookup_valid),
      .trk_sf_lookup           (trk_sf_lookup),
      .sf_trk_read_ready       (sf_trk_read_ready),
      .sf_trk_wrback_ready     (sf_trk_wrback_ready),
      .sf_trk_result_valid     (sf_trk_result_valid),
      .sf_trk_result           (sf_trk_result),
      .trk_sf_evict_valid      (trk_sf_evict_valid),
      .trk_sf_evict_entry      (trk_sf_evict_entry),
      .sf_trk_bi_done_valid    (1'b0),
      .sf_trk_bi_done_entry    ('0),
      .hport_trk_drs_take      (hport_trk_drs_take),
      .hport_trk_drs_slot      (hport_trk_drs_slot)
  );

  // Shadow of every entry, kept from the ports
  logic [    ENTRIES-1:0]                shadow_valid_q;
  logic [    ENTRIES-1:0]                shadow_ok_q;
  logic [    ENTRIES-1:0]                shadow_write_q;
  logic [    ENTRIES-1:0]                shadow_wrback_q;
  logic [    ENTRIES-1:0]                shadow_handed_q;
  logic [    ENTRIES-1:0]                shadow_woken_q;
  logic [    ENTRIES-1:0]                shadow_done_q;
  logic [    ENTRIES-1:0]                shadow_coherent_read_q;
  logic [    ENTRIES-1:0]                shadow_taken_q;
  logic [    ENTRIES-1:0][   HOST_W-1:0] shadow_host_q;
  logic [    ENTRIES-1:0][    TAG_W-1:0] shadow_tag_q;
  logic [    ENTRIES-1:0][LINE_HASH_W:0] shadow_key_q;
  logic [    ENTRIES-1:0][  ENTRIES-1:0] shadow_older_q;
  logic [COUNT_SUM_W-1:0]                charged_q;

  // Decode the port events
  logic                                  alloc_fire;
  logic [    LOCAL_W-1:0]                alloc_entry;
  logic                                  request_ok;
  logic                                  request_write;
  logic                                  request_wrback;
  logic [  LINE_HASH_W:0]                request_key;
  logic                                  issue_fire;
  logic [    LOCAL_W-1:0]                issue_entry;
  logic [    ENTRIES-1:0]                read_done;
  logic [    ENTRIES-1:0]                write_done;
  logic [    ENTRIES-1:0]                done_twice;
  logic [    ENTRIES-1:0]                ndr_taken;
  logic [    ENTRIES-1:0]                retired;
  logic [    ENTRIES-1:0]                private_read_done;
  logic                                  request_coherent_read;
  logic                                  drs_take_any;

  assign alloc_fire = dec_trk_valid;
  assign alloc_entry = u_trk.alloc_index_a;
  assign request_ok = (dec_trk_req.status == STATUS_OK);
  assign request_wrback = (dec_trk_req.op == OP_WRBACK);
  assign request_write = (dec_trk_req.op == OP_WRNC) || request_wrback;
  assign request_key = {dec_trk_req.coherent, dec_trk_req.line_hash};
  assign request_coherent_read = dec_trk_req.coherent && request_ok &&
      ((dec_trk_req.op == OP_RDNC) || (dec_trk_req.op == OP_RDS) || (dec_trk_req.op == OP_RDE));

  // Retire a coherent read after a DRS take, named by the retire strobe
  assign retired = u_trk.retire_set_e;
  assign private_read_done = read_done & ~shadow_coherent_read_q;
  assign drs_take_any = (hport_trk_drs_take != '0);
  assign issue_fire = (trk_mport_valid & mport_trk_ready) != '0;
  assign issue_entry = trk_mport_req.entry[LOCAL_W-1:0];

  always_comb begin
    read_done  = '0;
    write_done = '0;
    done_twice = '0;
    for (int unsigned port = 0; port < NUM_MPORTS; port++) begin
      if (mport_trk_rd_done_valid[port]) begin
        done_twice[mport_trk_rd_done[port].entry[LOCAL_W-1:0]] |=
            read_done[mport_trk_rd_done[port].entry[LOCAL_W-1:0]];
        read_done[mport_trk_rd_done[port].entry[LOCAL_W-1:0]] = 1'b1;
      end
    end
    for (int unsigned port = 0; port < NUM_MPORTS; port++) begin
      if (mport_trk_wr_done_valid[port]) begin
        done_twice[mport_trk_wr_done[port].entry[LOCAL_W-1:0]] |=
            read_done[mport_trk_wr_done[port].entry[LOCAL_W-1:0]] ||
            write_done[mport_trk_wr_done[port].entry[LOCAL_W-1:0]];
        write_done[mport_trk_wr_done[port].entry[LOCAL_W-1:0]] = 1'b1;
      end
    end
  end

  // Map each NDR take to its entry by host and tag
  always_comb begin
    ndr_taken = '0;
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (hport_trk_ndr_take[host] && shadow_valid_q[entry] &&
            (shadow_host_q[entry] == HOST_W'(host)) &&
            (shadow_tag_q[entry] == trk_hport_ndr[host].tag)) begin
          ndr_taken[entry] = 1'b1;
        end
      end
    end
  end

  // Count the entries and the frees being reported
  logic [COUNT_SUM_W-1:0] valid_count;
  logic [COUNT_SUM_W-1:0] reported_frees;

  always_comb begin
    valid_count = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      valid_count += COUNT_SUM_W'(shadow_valid_q[entry]);
    end
    reported_frees = '0;
    for (int unsigned host = 0; host < NUM_HOSTS; host++) begin
      reported_frees += COUNT_SUM_W'(trk_qos_entry_free_count[host]);
    end
  end

  // Update the shadow
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid_q  <= '0;
      shadow_handed_q <= '0;
      shadow_woken_q  <= '0;
      shadow_done_q   <= '0;
      shadow_older_q  <= '0;
      charged_q       <= '0;
    end else begin
      charged_q <= charged_q + COUNT_SUM_W'(alloc_fire) - reported_frees;
      shadow_woken_q <= shadow_woken_q | private_read_done | write_done | retired;
      shadow_done_q <= shadow_done_q | read_done | write_done;
      shadow_valid_q <= shadow_valid_q & ~private_read_done & ~ndr_taken & ~retired;
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        shadow_older_q[entry] <= shadow_older_q[entry] & ~private_read_done & ~ndr_taken & ~retired;
        // Every slot is 0 in this harness, so any take may hand over any finished read, even
        // one finishing in the take's cycle, because the tracker matches a take a cycle later
        if (drs_take_any && (shadow_done_q[entry] || read_done[entry])) begin
          shadow_taken_q[entry] <= 1'b1;
        end
      end
      if (issue_fire) begin
        shadow_handed_q[issue_entry] <= 1'b1;
      end
      if (alloc_fire) begin
        shadow_valid_q[alloc_entry] <= 1'b1;
        shadow_ok_q[alloc_entry] <= request_ok;
        shadow_write_q[alloc_entry] <= request_write;
        shadow_wrback_q[alloc_entry] <= request_wrback;
        shadow_handed_q[alloc_entry] <= 1'b0;
        shadow_woken_q[alloc_entry] <= !request_ok;
        shadow_done_q[alloc_entry] <= 1'b0;
        shadow_coherent_read_q[alloc_entry] <= request_coherent_read;
        shadow_taken_q[alloc_entry] <= 1'b0;
        shadow_host_q[alloc_entry] <= dec_trk_req.host;
        shadow_tag_q[alloc_entry] <= dec_trk_req.tag;
        shadow_key_q[alloc_entry] <= request_key;
        shadow_older_q[alloc_entry] <= shadow_valid_q & ~private_read_done & ~ndr_taken & ~retired;
      end
    end
  end

  // Constrain the environment
  logic tag_in_use;

  always_comb begin
    tag_in_use = 1'b0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      tag_in_use |= shadow_valid_q[entry] && (shadow_host_q[entry] == dec_trk_req.host) &&
          (shadow_tag_q[entry] == dec_trk_req.tag);
    end
  end

  always_comb begin
    if (!rst_n) begin
      assume (!dec_trk_valid);
      assume (mport_trk_rd_done_valid == '0);
      assume (mport_trk_wr_done_valid == '0);
      assume (hport_trk_ndr_take == '0);
    end else begin
      // Grant only against a free entry, with a slot, and with a tag not in use
      if (dec_trk_valid) begin
        assume (charged_q < COUNT_SUM_W'(ENTRIES));
        assume (dbuf_trk_slot_valid);
        assume (32'(dec_trk_req.host) < NUM_HOSTS);
        assume (!tag_in_use);
        assume (32'(dec_trk_req.mport) < NUM_MPORTS);
        assume (dec_trk_req.line_hash[LINE_HASH_W-1:1] == '0);
        assume (dec_trk_req.tag[TAG_W-1:2] == '0);
        assume (dec_trk_req.mem_line == '0);
        assume (dec_trk_req.dpa_line == '0);
        assume (dec_trk_req.block == '0);
        assume (dbuf_trk_slot == '0);
        assume (dec_trk_req.op inside {OP_RDNC, OP_RDS, OP_RDE, OP_WRNC, OP_WRBACK} || !request_ok);
      end

      // Complete only issued entries, each once
      for (int unsigned port = 0; port < NUM_MPORTS; port++) begin
        if (mport_trk_rd_done_valid[port]) begin
          assume (mport_trk_rd_done[port].entry[TRK_IDX_W-1:LOCAL_W] == '0);
        end
        if (mport_trk_wr_done_valid[port]) begin
          assume (mport_trk_wr_done[port].entry[TRK_IDX_W-1:LOCAL_W] == '0);
        end
      end
      assume (done_twice == '0);
      assume ((read_done & ~(shadow_valid_q & shadow_handed_q & ~shadow_write_q & ~shadow_done_q))
              == '0);
      assume ((write_done & ~(shadow_valid_q & shadow_handed_q & shadow_write_q & ~shadow_done_q))
              == '0);

      // Take only offered responses
      assume ((hport_trk_ndr_take & ~trk_hport_ndr_valid) == '0);
    end
  end

  // Find older entries of the issuing entry's line that have not woken
  logic [ENTRIES-1:0] older_same;
  logic [ENTRIES-1:0] older_unwoken;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      older_same[entry] = shadow_older_q[issue_entry][entry] && shadow_valid_q[entry] &&
          shadow_ok_q[entry] && (shadow_key_q[entry] == shadow_key_q[issue_entry]);
      older_unwoken[entry] = older_same[entry] && !shadow_woken_q[entry];
    end
  end

  // Same-line order
  always_comb begin
    if (rst_n) begin
      assert (!issue_fire || shadow_wrback_q[issue_entry] || (older_unwoken == '0));
    end
  end

  // Coherent reads retire only after a DRS take, and no eviction starts
  always_comb begin
    if (rst_n) begin
      assert ((retired & ~(shadow_coherent_read_q & shadow_taken_q)) == '0);
      assert (!trk_sf_evict_valid);
    end
  end

  // Entries never lost or allocated twice
  always_comb begin
    if (rst_n) begin
      assert (!alloc_fire || !shadow_valid_q[alloc_entry]);
      assert (u_trk.entry_valid == shadow_valid_q);
      assert (charged_q == valid_count + reported_frees);
      assert (COUNT_SUM_W'(trk_qos_occupancy) == valid_count);
    end
  end

  // Reach the interesting cases
  always_comb begin
    if (rst_n) begin
      cover (issue_fire && !shadow_wrback_q[issue_entry] && (older_same != '0));
      cover (issue_fire && shadow_wrback_q[issue_entry] && (older_unwoken != '0));
      cover (alloc_fire && (valid_count == COUNT_SUM_W'(ENTRIES - 1)));
      cover (issue_fire && shadow_coherent_read_q[issue_entry]);
      cover (retired != '0);
      cover ((reported_frees != '0) && (valid_count == COUNT_SUM_W'(ENTRIES - 1)));
    end
  end

endmodule
