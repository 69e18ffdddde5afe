// Decode cover points

module slv_decode_cov
  import slv_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         qos_dec_valid,
    input block_entry_t dcm_dec_bt_entry,
    input logic         dec_trk_valid,
    input trk_req_t     dec_trk_req
);

  typedef enum int {
    REFUSED_FREE,
    REFUSED_NOT_OWNER,
    REFUSED_REVOKING,
    REFUSED_SANITIZING,
    REFUSED_WRNC_COHERENT
  } refusal_e;

  // Reason of every access refusal
  covergroup cg_decode_access with function sample (refusal_e reason, bit write);
    cp_reason: coverpoint reason {
      bins block_free = {REFUSED_FREE}; bins not_owner = {REFUSED_NOT_OWNER};
      bins revoking = {REFUSED_REVOKING}; bins sanitizing = {REFUSED_SANITIZING};
      bins wrnc_coherent = {REFUSED_WRNC_COHERENT};
    }
    cp_direction: coverpoint write {bins read = {0}; bins write = {1};}
  endgroup

  // Interleave of the block of every accepted request
  covergroup cg_decode_interleave with function sample (ways_e ways, int granule, bit coherent);
    cp_ways: coverpoint ways {bins ways_1 = {WAYS_1}; bins ways_2 = {WAYS_2}; bins ways_4 = {WAYS_4};}
    cp_granule: coverpoint granule {
      bins bytes_256 = {0}; bins bytes_512 = {1}; bins kb_1 = {2}; bins kb_2 = {3}; bins kb_4 = {4};
    }
    cp_mode: coverpoint coherent {bins private_block = {0}; bins coherent_block = {1};}
    ways_x_granule: cross cp_ways, cp_granule;
  endgroup

  cg_decode_access cov_access = new();
  cg_decode_interleave cov_interleave = new();

  // The block entry arrives one cycle after the grant and leaves with the request a cycle later
  bit entry_valid_q;
  block_entry_t entry_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_q = 1'b0;
    end else begin
      if (dec_trk_valid && dec_trk_req.status == STATUS_ACCESS_ERR) begin
        if (entry_q.state == BLOCK_FREE) begin
          cov_access.sample(REFUSED_FREE, dec_trk_req.rwd);
        end else if (entry_q.state == BLOCK_REVOKING) begin
          cov_access.sample(REFUSED_REVOKING, dec_trk_req.rwd);
        end else if (entry_q.state == BLOCK_SANITIZING) begin
          cov_access.sample(REFUSED_SANITIZING, dec_trk_req.rwd);
        end else if (!entry_q.owners[dec_trk_req.host]) begin
          cov_access.sample(REFUSED_NOT_OWNER, dec_trk_req.rwd);
        end else begin
          cov_access.sample(REFUSED_WRNC_COHERENT, dec_trk_req.rwd);
        end
      end
      if (dec_trk_valid && dec_trk_req.status == STATUS_OK) begin
        cov_interleave.sample(entry_q.ways, int'(entry_q.granule), entry_q.coherent);
      end
      if (entry_valid_q) entry_q = dcm_dec_bt_entry;
      entry_valid_q = qos_dec_valid;
    end
  end

endmodule
