// Register block checker binds

bind slv_csr slv_csr_chk #(
    .NUM_HOSTS    (NUM_HOSTS),
    .NUM_PIPES    (NUM_PIPES),
    .TRK_ENTRIES  (TRK_ENTRIES),
    .DBUF_SLOTS   (DBUF_SLOTS),
    .RWD_RESERVE  (RWD_RESERVE),
    .EVICT_RESERVE(EVICT_RESERVE)
) u_slv_csr_chk (.*);
