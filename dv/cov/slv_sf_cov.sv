// Snoop filter outcome cover points

module slv_sf_cov
  import slv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       trk_sf_lookup_valid,
    input sf_lookup_t trk_sf_lookup,
    input logic       sf_trk_read_ready,
    input logic       sf_trk_wrback_ready,
    input logic       sf_trk_result_valid,
    input sf_result_t sf_trk_result,

    input logic dcm_sf_flush_valid,
    input logic sf_dcm_flush_done
);

  // Outcome of every lookup by its operation
  covergroup cg_sf_result with function sample (op_e op, sf_outcome_e outcome, bit retried);
    cp_op: coverpoint op {
      bins rdnc = {OP_RDNC}; bins rds = {OP_RDS}; bins rde = {OP_RDE};
      bins wrback = {OP_WRBACK}; bins evict = {OP_EVICT};
    }
    cp_outcome: coverpoint outcome {
      bins proceed = {SF_PROCEED}; bins wait_bi = {SF_WAIT_BI}; bins evict = {SF_EVICT};
      bins retry = {SF_RETRY}; bins refuse = {SF_REFUSE};
    }
    cp_served_after_retry: coverpoint retried {bins yes = {1};}
    op_x_outcome: cross cp_op, cp_outcome;
  endgroup

  // Flush of a block
  covergroup cg_sf_flush with function sample (bit done);
    cp_flush_done: coverpoint done {bins yes = {1};}
  endgroup

  cg_sf_result cov_result = new();
  cg_sf_flush cov_flush = new();

  op_e op_of_entry[1<<TRK_IDX_W];
  bit retried[1<<TRK_IDX_W];
  bit flush_done_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (retried[entry]) retried[entry] = 1'b0;
      flush_done_q = 1'b0;
    end else begin
      // Record each lookup as it transfers
      if (trk_sf_lookup_valid) begin
        if (((trk_sf_lookup.op inside {OP_RDNC, OP_RDS, OP_RDE}) && sf_trk_read_ready)
            || ((trk_sf_lookup.op inside {OP_WRBACK, OP_EVICT}) && sf_trk_wrback_ready)) begin
          op_of_entry[trk_sf_lookup.entry] = trk_sf_lookup.op;
        end
      end

      // Sample its outcome
      if (sf_trk_result_valid) begin
        cov_result.sample(op_of_entry[sf_trk_result.entry], sf_trk_result.outcome,
                          retried[sf_trk_result.entry] && sf_trk_result.outcome != SF_RETRY);
        retried[sf_trk_result.entry] = sf_trk_result.outcome == SF_RETRY;
      end

      if (dcm_sf_flush_valid && sf_dcm_flush_done && !flush_done_q) cov_flush.sample(1'b1);
      flush_done_q = sf_dcm_flush_done;
    end
  end

endmodule
