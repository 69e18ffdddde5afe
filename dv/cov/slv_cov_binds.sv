// Cover point bindings

bind slv_hport slv_hport_cov #(
    .NUM_PIPES       (NUM_PIPES),
    .LINK_CREDITS_MAX(LINK_CREDITS_MAX)
) u_slv_hport_cov (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .lnk_hport_req_valid   (lnk_hport_req_valid),
    .hport_lnk_req_ready   (hport_lnk_req_ready),
    .lnk_hport_req_msg     (lnk_hport_req_msg),
    .hport_lnk_req_credit  (hport_lnk_req_credit),
    .lnk_hport_rwd_valid   (lnk_hport_rwd_valid),
    .hport_lnk_rwd_ready   (hport_lnk_rwd_ready),
    .lnk_hport_rwd_msg     (lnk_hport_rwd_msg),
    .hport_lnk_rwd_credit  (hport_lnk_rwd_credit),
    .lnk_hport_birsp_valid (lnk_hport_birsp_valid),
    .hport_lnk_birsp_ready (hport_lnk_birsp_ready),
    .hport_lnk_birsp_credit(hport_lnk_birsp_credit),
    .hport_lnk_ndr_valid   (hport_lnk_ndr_valid),
    .lnk_hport_ndr_ready   (lnk_hport_ndr_ready),
    .hport_lnk_ndr_msg     (hport_lnk_ndr_msg),
    .lnk_hport_ndr_credit  (lnk_hport_ndr_credit),
    .hport_lnk_drs_valid   (hport_lnk_drs_valid),
    .lnk_hport_drs_ready   (lnk_hport_drs_ready),
    .hport_lnk_drs_msg     (hport_lnk_drs_msg),
    .lnk_hport_drs_credit  (lnk_hport_drs_credit),
    .hport_lnk_bisnp_valid (hport_lnk_bisnp_valid),
    .lnk_hport_bisnp_ready (lnk_hport_bisnp_ready),
    .lnk_hport_bisnp_credit(lnk_hport_bisnp_credit),
    .lnk_hport_reset_req   (lnk_hport_reset_req),
    .csr_hport_reset_req   (csr_hport_reset_req),
    .hport_reset_active    (hport_reset_active),
    .init_done             (init_done),
    .hport_qos_req_valid   (hport_qos_req_valid),
    .hport_qos_rwd_valid   (hport_qos_rwd_valid),
    .sf_hport_bisnp_valid  (sf_hport_bisnp_valid),
    .trk_hport_busy        (trk_hport_busy),
    .dbuf_hport_busy       (dbuf_hport_busy),
    .sf_hport_busy         (sf_hport_busy)
);

bind slv_decode slv_decode_cov u_slv_decode_cov (
    .clk             (clk),
    .rst_n           (rst_n),
    .qos_dec_valid   (qos_dec_valid),
    .dcm_dec_bt_entry(dcm_dec_bt_entry),
    .dec_trk_valid   (dec_trk_valid),
    .dec_trk_req     (dec_trk_req)
);

bind slv_qos slv_qos_cov #(
    .NUM_HOSTS    (NUM_HOSTS),
    .NUM_PIPES    (NUM_PIPES),
    .TRK_ENTRIES  (TRK_ENTRIES),
    .DBUF_SLOTS   (DBUF_SLOTS),
    .RWD_RESERVE  (RWD_RESERVE),
    .EVICT_RESERVE(EVICT_RESERVE)
) u_slv_qos_cov (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .qos_dec_valid           (qos_dec_valid),
    .qos_dec_req             (qos_dec_req),
    .trk_qos_entry_free_count(trk_qos_entry_free_count),
    .dbuf_qos_slot_free_count(dbuf_qos_slot_free_count)
);

bind slv_sf slv_sf_cov u_slv_sf_cov (
    .clk                (clk),
    .rst_n              (rst_n),
    .trk_sf_lookup_valid(trk_sf_lookup_valid),
    .trk_sf_lookup      (trk_sf_lookup),
    .sf_trk_read_ready  (sf_trk_read_ready),
    .sf_trk_wrback_ready(sf_trk_wrback_ready),
    .sf_trk_result_valid(sf_trk_result_valid),
    .sf_trk_result      (sf_trk_result),
    .dcm_sf_flush_valid (dcm_sf_flush_valid),
    .sf_dcm_flush_done  (sf_dcm_flush_done)
);

// The decision stage has no clock of its own, so its ports are taken from the set pipeline
bind slv_sf_lookup slv_sf_decide_cov #(
    .WAYS(WAYS),
    .WAY_W(WAY_W),
    .MARK_BIT(slv_sf_pkg::way_used_width(NUM_PIPES, NUM_HOSTS, SETS, BLOCK_SHIFT) - 1)
) u_slv_sf_decide_cov (
    .clk             (clk),
    .decide_valid_s3 (u_decide.decide_valid_s3),
    .decide_reset_s3 (u_decide.decide_reset_s3),
    .decide_flush_s3 (u_decide.decide_flush_s3),
    .decide_lookup_s3(u_decide.decide_lookup_s3),
    .decide_row_s3   (u_decide.decide_row_s3),
    .decide_hit_s3   (u_decide.decide_hit_s3),
    .decide_free_s3  (u_decide.decide_free_s3),
    .evict_free_s3   (u_decide.evict_free_s3)
);

bind slv_top slv_top_cov #(
    .NUM_HOSTS (NUM_HOSTS),
    .NUM_MPORTS(NUM_MPORTS)
) u_slv_top_cov (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .slv_lnk_ndr_valid     (slv_lnk_ndr_valid),
    .lnk_slv_ndr_ready     (lnk_slv_ndr_ready),
    .slv_lnk_ndr_msg       (slv_lnk_ndr_msg),
    .hport_csr_error_pulse (hport_csr_error_pulse),
    .slv_mem_aw_valid      (slv_mem_aw_valid),
    .mem_slv_aw_ready      (mem_slv_aw_ready),
    .slv_mem_aw            (slv_mem_aw),
    .mem_slv_b_valid       (mem_slv_b_valid),
    .slv_mem_b_ready       (slv_mem_b_ready),
    .mem_slv_b             (mem_slv_b),
    .mem_slv_r_valid       (mem_slv_r_valid),
    .slv_mem_r_ready       (slv_mem_r_ready),
    .mem_slv_r             (mem_slv_r),
    .ras_csr_error_valid   (ras_csr_error_valid),
    .ras_csr_error         (ras_csr_error),
    .csr_ras_error_pop     (csr_ras_error_pop),
    .ras_csr_error_overflow(ras_csr_error_overflow),
    .csr_dcm_cmd_valid     (csr_dcm_cmd_valid),
    .csr_dcm_cmd           (csr_dcm_cmd),
    .dcm_csr_cmd_ready     (dcm_csr_cmd_ready),
    .dcm_csr_event_valid   (dcm_csr_event_valid),
    .dcm_csr_event         (dcm_csr_event),
    .apb_slv_psel          (apb_slv_psel),
    .apb_slv_penable       (apb_slv_penable),
    .apb_slv_pwrite        (apb_slv_pwrite),
    .apb_slv_paddr         (apb_slv_paddr),
    .apb_slv_pwdata        (apb_slv_pwdata),
    .slv_apb_prdata        (slv_apb_prdata),
    .slv_apb_pready        (slv_apb_pready),
    .slv_apb_pslverr       (slv_apb_pslverr)
);
