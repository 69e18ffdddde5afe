// Memory port checker binds

bind slv_mport slv_mport_chk #(
    .PORT        (PORT),
    .NUM_PIPES   (NUM_PIPES),
    .QUEUE_DEPTH (QUEUE_DEPTH),
    .WRITE_PLACES(WRITE_PLACES)
) u_slv_mport_chk (
    .*,
    .write_pool_valid_p  (u_write.write_pool_valid_p),
    .write_pool_p        (u_write.write_pool_p),
    .write_pool_load_s   (u_write.write_pool_load_s),
    .fetch_valid_f       (u_write.fetch_valid_f),
    .fetch_place_f       (u_write.fetch_place_f),
    .fetch_issue_f       (u_write.fetch_issue_f),
    .fetch_poison_f      (u_write.fetch_poison_f),
    .fetch_done_f        (u_write.fetch_done_f),
    .fetch_inflight_b    (u_write.fetch_inflight_b),
    .commit_queue_valid_c(u_write.commit_queue_valid_c),
    .ras_pick_p          (u_write.ras_pick_p),
    .write_commit_c      (u_write.write_commit_c),
    .commit_ras_c        (u_write.commit_ras_c)
);

// Read and write issue arbiters
bind slv_mport slv_rr_bound_chk #(
    .N(NUM_PIPES + 1)
) u_rd_rr_bound_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .arb_req  (rd_req_s),
    .arb_grant(rd_grant_s)
);

bind slv_mport slv_rr_bound_chk #(
    .N(NUM_PIPES + 1)
) u_wr_rr_bound_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .arb_req  (wr_req_s),
    .arb_grant(wr_grant_s)
);
