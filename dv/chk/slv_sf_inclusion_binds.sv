// Snoop filter inclusion checker bind

bind slv_sf slv_sf_inclusion_chk #(
    .PIPE       (PIPE),
    .NUM_HOSTS  (NUM_HOSTS),
    .BIT_ENTRIES(BIT_ENTRIES),
    .TRK_ENTRIES(TRK_ENTRIES),
    .BLOCK_SHIFT(BLOCK_SHIFT)
) u_slv_sf_inclusion_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .trk_sf_lookup_valid  (trk_sf_lookup_valid),
    .trk_sf_lookup        (trk_sf_lookup),
    .sf_trk_read_ready    (sf_trk_read_ready),
    .sf_trk_wrback_ready  (sf_trk_wrback_ready),
    .sf_trk_result_valid  (sf_trk_result_valid),
    .sf_trk_result        (sf_trk_result),
    .sf_trk_bi_done_valid (sf_trk_bi_done_valid),
    .sf_trk_bi_done_entry (sf_trk_bi_done_entry),
    .sf_hport_bisnp       (sf_hport_bisnp),
    .hport_sf_bisnp_take  (hport_sf_bisnp_take),
    .hport_sf_birsp_valid (hport_sf_birsp_valid),
    .hport_sf_birsp_tag   (hport_sf_birsp_tag),
    .csr_sf_range         (csr_sf_range),
    .hport_sf_reset_active(hport_sf_reset_active)
);
