// Snoop filter lookup monitor

module slv_tb_lookup_monitor
  import slv_pkg::*;
  import slv_tb_pkg::*;
#(
    parameter int unsigned PIPE = 0
) (
    input logic clk,
    input logic rst_n,

    input logic       trk_sf_lookup_valid,
    input sf_lookup_t trk_sf_lookup,
    input logic       sf_trk_read_ready,
    input logic       sf_trk_wrback_ready,
    input logic       sf_trk_result_valid,
    input sf_result_t sf_trk_result,

    input logic                 trk_sf_evict_valid,
    input logic [TRK_IDX_W-1:0] trk_sf_evict_entry,
    input logic                 sf_trk_bi_done_valid,
    input logic [TRK_IDX_W-1:0] sf_trk_bi_done_entry
);

  bit rds_pending[1<<TRK_IDX_W];
  bit in_window;
  bit read_op;
  bit transfer;

  initial slv_tb_lookup_counts::bound[PIPE] = 1'b1;

  // The window is compared with the cycle count before its update at this edge, so a window
  // of N cycles takes the transfers of exactly N clock edges.
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (rds_pending[entry]) rds_pending[entry] = 1'b0;
    end else begin
      in_window = cycle >= slv_tb_lookup_counts::window_start
          && cycle < slv_tb_lookup_counts::window_end;
      read_op = trk_sf_lookup.op inside {OP_RDNC, OP_RDS, OP_RDE};
      transfer = trk_sf_lookup_valid && (read_op ? sf_trk_read_ready : sf_trk_wrback_ready);

      // Sort the outcome of an RdS taken in the window
      if (sf_trk_result_valid && rds_pending[sf_trk_result.entry]) begin
        rds_pending[sf_trk_result.entry] = 1'b0;
        if (sf_trk_result.outcome == SF_PROCEED) slv_tb_lookup_counts::rds_hits[PIPE]++;
        else slv_tb_lookup_counts::rds_other[PIPE]++;
      end

      // Count every eviction outcome of the run
      if (sf_trk_result_valid && (sf_trk_result.outcome == SF_EVICT)) begin
        slv_tb_lookup_counts::evictions[PIPE]++;
      end

      // Count lookups as S0 takes them
      if (in_window && transfer) begin
        slv_tb_lookup_counts::lookups[PIPE]++;
        if (trk_sf_lookup.op == OP_RDS) rds_pending[trk_sf_lookup.entry] = 1'b1;
      end

      // Count read slots that the tracker left unused
      if (in_window && sf_trk_read_ready && !transfer) slv_tb_lookup_counts::unused[PIPE]++;

      // Log the port while a test asks for it
      if (slv_tb_filter_trace::enabled) begin
        slv_tb_filter_trace::read_ready(PIPE, cycle, sf_trk_read_ready);
        if (trk_sf_lookup_valid)
          slv_tb_filter_trace::lookup(PIPE, cycle, transfer, trk_sf_lookup);
        if (sf_trk_result_valid) slv_tb_filter_trace::result(PIPE, cycle, sf_trk_result);
        if (trk_sf_evict_valid)
          slv_tb_filter_trace::add(PIPE, cycle, slv_tb_filter_trace::EVICT_ENTRY,
                                   int'(trk_sf_evict_entry));
        if (sf_trk_bi_done_valid)
          slv_tb_filter_trace::add(PIPE, cycle, slv_tb_filter_trace::BI_DONE,
                                   int'(sf_trk_bi_done_entry));
      end
    end
  end

endmodule

bind slv_sf slv_tb_lookup_monitor #(
    .PIPE(PIPE)
) u_slv_tb_lookup_monitor (
    .clk                 (clk),
    .rst_n               (rst_n),
    .trk_sf_lookup_valid (trk_sf_lookup_valid),
    .trk_sf_lookup       (trk_sf_lookup),
    .sf_trk_read_ready   (sf_trk_read_ready),
    .sf_trk_wrback_ready (sf_trk_wrback_ready),
    .sf_trk_result_valid (sf_trk_result_valid),
    .sf_trk_result       (sf_trk_result),
    .trk_sf_evict_valid  (trk_sf_evict_valid),
    .trk_sf_evict_entry  (trk_sf_evict_entry),
    .sf_trk_bi_done_valid(sf_trk_bi_done_valid),
    .sf_trk_bi_done_entry(sf_trk_bi_done_entry)
);
