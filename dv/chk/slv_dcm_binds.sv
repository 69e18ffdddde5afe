// Dynamic-capacity manager checker binds

bind slv_dcm slv_dcm_chk #(
    .NUM_PIPES(NUM_PIPES)
) u_slv_dcm_chk (
    .*,
    .write_unsanitized_t1(table_entry_t1.unsanitized),
    .read_unsanitized_t2 (read_entry_t2.unsanitized),
    .csr_dcm_cmd_opcode  (csr_dcm_cmd.opcode),
    .csr_dcm_cmd_block   (csr_dcm_cmd.block),
    .dcm_csr_event_code  (dcm_csr_event.code),
    .dcm_csr_event_block (dcm_csr_event.info[BLOCK_IDX_W-1:0])
);
