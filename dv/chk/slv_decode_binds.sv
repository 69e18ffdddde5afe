// Address decode checker bind

bind slv_decode slv_decode_chk #(
    .NUM_HOSTS  (NUM_HOSTS),
    .NUM_MPORTS (NUM_MPORTS),
    .BLOCK_SHIFT(BLOCK_SHIFT)
) u_slv_decode_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .qos_dec_valid     (qos_dec_valid),
    .qos_dec_req       (qos_dec_req),
    .csr_dec_range     (csr_dec_range),
    .dec_dcm_bt_ren    (dec_dcm_bt_ren),
    .dec_dcm_bt_addr   (dec_dcm_bt_addr),
    .dcm_dec_bt_entry  (dcm_dec_bt_entry),
    .dcm_dec_generation(dcm_dec_generation),
    .dec_trk_valid     (dec_trk_valid),
    .dec_trk_req       (dec_trk_req),
    .dec_dcm_gen_busy  (dec_dcm_gen_busy)
);
