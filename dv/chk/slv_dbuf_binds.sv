// Data buffer checker binds

bind slv_dbuf slv_dbuf_chk #(
    .DBUF_SLOTS(DBUF_SLOTS),
    .DBUF_BANKS(DBUF_BANKS),
    .NUM_PIPES (NUM_PIPES),
    .NUM_HOSTS (NUM_HOSTS),
    .NUM_MPORTS(NUM_MPORTS)
) u_slv_dbuf_chk (.*);
