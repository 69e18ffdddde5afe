// Dynamic-capacity manager checker binds

bind slv_dcm slv_dcm_chk #(
    .NUM_PIPES(NUM_PIPES)
) u_slv_dcm_chk (
    .*,
    .dcm_csr_event_code(dcm_csr_event.code)
);
