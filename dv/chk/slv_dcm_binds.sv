// Dynamic-capacity manager checker binds

bind slv_dcm slv_dcm_chk #(
    .NUM_PIPES(NUM_PIPES)
) u_slv_dcm_chk (
    .*,
    .csr_dcm_cmd_block  (csr_dcm_cmd.block),
    .dcm_csr_event_code (dcm_csr_event.code),
    .dcm_csr_event_block(dcm_csr_event.info[BLOCK_IDX_W-1:0])
);
