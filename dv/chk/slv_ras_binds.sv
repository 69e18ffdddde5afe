// RAS checker binds

bind slv_ras slv_ras_chk #(.NUM_MPORTS(NUM_MPORTS)) u_slv_ras_chk (.*);

bind slv_record_queue slv_record_queue_chk #(
    .WIDTH  (WIDTH),
    .SOURCES(SOURCES),
    .DEPTH  (DEPTH),
    .DROP_W (DROP_W)
) u_slv_record_queue_chk (.*);
