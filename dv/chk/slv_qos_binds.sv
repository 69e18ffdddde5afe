// Grant stage checker bind

bind slv_qos slv_qos_chk #(
    .NUM_HOSTS    (NUM_HOSTS),
    .NUM_PIPES    (NUM_PIPES),
    .NUM_MPORTS   (NUM_MPORTS),
    .TRK_ENTRIES  (TRK_ENTRIES),
    .DBUF_SLOTS   (DBUF_SLOTS),
    .RWD_RESERVE  (RWD_RESERVE),
    .EVICT_RESERVE(EVICT_RESERVE)
) u_slv_qos_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .hport_qos_req_valid     (hport_qos_req_valid),
    .hport_qos_req           (hport_qos_req),
    .qos_hport_req_pop       (qos_hport_req_pop),
    .hport_qos_rwd_valid     (hport_qos_rwd_valid),
    .hport_qos_rwd           (hport_qos_rwd),
    .qos_hport_rwd_pop       (qos_hport_rwd_pop),
    .qos_dec_valid           (qos_dec_valid),
    .qos_dec_req             (qos_dec_req),
    .dcm_qos_hold            (dcm_qos_hold),
    .dbuf_qos_slot           (dbuf_qos_slot),
    .trk_qos_entry_free_count(trk_qos_entry_free_count),
    .dbuf_qos_slot_free_count(dbuf_qos_slot_free_count),
    .csr_qos_host_cfg        (csr_qos_host_cfg),
    .csr_qos_load_threshold  (csr_qos_load_threshold),
    .trk_qos_occupancy       (trk_qos_occupancy),
    .mport_qos_queue_count   (mport_qos_queue_count),
    .qos_hport_load_class    (qos_hport_load_class)
);

bind slv_qos_wrr slv_qos_wrr_chk #(
    .NUM_HOSTS(NUM_HOSTS),
    .WEIGHT_W (WEIGHT_W)
) u_slv_qos_wrr_chk (.*);
