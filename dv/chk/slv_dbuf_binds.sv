// Data buffer checker binds

bind slv_dbuf slv_dbuf_chk #(
    .DBUF_SLOTS(DBUF_SLOTS),
    .DBUF_BANKS(DBUF_BANKS),
    .NUM_PIPES (NUM_PIPES),
    .NUM_HOSTS (NUM_HOSTS),
    .NUM_MPORTS(NUM_MPORTS)
) u_slv_dbuf_chk (.*);

// Bank write and read arbiters
bind slv_dbuf_bank slv_rr_bound_chk #(
    .N(REQUESTERS)
) u_wr_rr_bound_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .arb_req  (bank_wr_req),
    .arb_grant(bank_wr_grant)
);

bind slv_dbuf_bank slv_rr_bound_chk #(
    .N(REQUESTERS)
) u_rd_rr_bound_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .arb_req  (bank_rd_req),
    .arb_grant(bank_rd_grant)
);
