// Memory port checker binds

bind slv_mport slv_mport_chk #(
    .PORT        (PORT),
    .NUM_PIPES   (NUM_PIPES),
    .QUEUE_DEPTH (QUEUE_DEPTH),
    .WRITE_PLACES(WRITE_PLACES)
) u_slv_mport_chk (.*);
