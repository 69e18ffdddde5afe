dv/chk/slv_fifo_chk.sv
dv/chk/slv_rr_arb_chk.sv
dv/chk/slv_rr_bound_chk.sv
dv/chk/slv_credit_rx_chk.sv
dv/chk/slv_credit_tx_chk.sv
dv/chk/slv_ram_1p_chk.sv
dv/chk/slv_ram_1r1w_chk.sv
dv/chk/slv_common_binds.sv
dv/chk/slv_dbuf_chk.sv
dv/chk/slv_dbuf_binds.sv
dv/chk/slv_mport_chk.sv
dv/chk/slv_mport_binds.sv
dv/chk/slv_qos_chk.sv
dv/chk/slv_qos_wrr_chk.sv
dv/chk/slv_qos_binds.sv
dv/chk/slv_decode_chk.sv
dv/chk/slv_decode_binds.sv
dv/chk/slv_trk_chk.sv
dv/chk/slv_trk_account_chk.sv
dv/chk/slv_trk_binds.sv
dv/chk/slv_dcm_chk.sv
dv/chk/slv_ras_chk.sv
dv/chk/slv_record_queue_chk.sv
dv/chk/slv_csr_chk.sv
dv/chk/slv_dcm_binds.sv
dv/chk/slv_ras_binds.sv
dv/chk/slv_csr_binds.sv
dv/chk/slv_hport_chk.sv
dv/chk/slv_hport_binds.sv
dv/chk/slv_hport_proof_chk.sv
dv/chk/slv_trk_proof_chk.sv
dv/chk/slv_dbuf_proof_chk.sv
dv/chk/slv_qos_proof_chk.sv
dv/chk/slv_owner_chk.sv
dv/chk/slv_grant_trk_chk.sv
dv/chk/slv_sf_chk.sv
dv/chk/slv_sf_binds.sv
dv/chk/slv_sf_walk_chk.sv
dv/chk/slv_sf_inclusion_chk.sv
dv/chk/slv_sf_inclusion_binds.sv
