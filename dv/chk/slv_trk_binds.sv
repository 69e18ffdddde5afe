// Tracker checker bind

bind slv_trk slv_trk_chk #(
    .PIPE      (PIPE),
    .ENTRIES   (ENTRIES),
    .NUM_HOSTS (NUM_HOSTS),
    .NUM_MPORTS(NUM_MPORTS)
) u_slv_trk_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .dec_trk_valid          (dec_trk_valid),
    .dec_trk_req            (dec_trk_req),
    .dbuf_trk_slot_valid    (dbuf_trk_slot_valid),
    .trk_mport_valid        (trk_mport_valid),
    .trk_mport_req          (trk_mport_req),
    .mport_trk_ready        (mport_trk_ready),
    .mport_trk_rd_done_valid(mport_trk_rd_done_valid),
    .mport_trk_rd_done      (mport_trk_rd_done),
    .mport_trk_wr_done_valid(mport_trk_wr_done_valid),
    .mport_trk_wr_done      (mport_trk_wr_done),
    .trk_hport_ndr_valid    (trk_hport_ndr_valid),
    .hport_trk_ndr_take     (hport_trk_ndr_take),
    .entry_state_q          (entry_state_q),
    .entry_count_q          (entry_count_q),
    .entry_woken_q          (entry_woken_q),
    .entry_wrback           (entry_wrback),
    .entry_write            (entry_write),
    .entry_wait             (entry_wait),
    .entry_wake_sum         (entry_wake_sum),
    .wrback_hold            (wrback_hold),
    .build_set              (build_set),
    .alloc_set              (alloc_set),
    .issue_set              (issue_set),
    .take_free              (take_free),
    .alloc_found            (alloc_found),
    .alloc_index            (alloc_index),
    .fresh_issue            (fresh_issue),
    .request_blocked        (request_blocked)
);
