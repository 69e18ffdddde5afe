rtl/slv_pkg.sv
rtl/common/slv_ram_1p.sv
rtl/common/slv_ram_1r1w.sv
rtl/common/slv_fifo.sv
rtl/common/slv_rr_arb.sv
rtl/common/slv_rr_pick.sv
rtl/common/slv_ffs.sv
rtl/common/slv_ffs_index.sv
rtl/common/slv_credit_rx.sv
rtl/common/slv_credit_tx.sv
rtl/common/slv_reset_sync.sv
rtl/trk/slv_trk_issue.sv
rtl/trk/slv_trk_resp.sv
rtl/trk/slv_trk_entry.sv
rtl/trk/slv_trk_order.sv
rtl/trk/slv_trk_evict.sv
rtl/trk/slv_trk_lookup.sv
rtl/trk/slv_trk_take.sv
rtl/trk/slv_trk_account.sv
rtl/trk/slv_trk_alloc.sv
rtl/trk/slv_trk_event.sv
rtl/trk/slv_trk_table.sv
rtl/trk/slv_trk_payload.sv
rtl/trk/slv_trk.sv
dv/chk/slv_fifo_chk.sv
dv/chk/slv_rr_arb_chk.sv
dv/chk/slv_rr_bound_chk.sv
dv/chk/slv_credit_rx_chk.sv
dv/chk/slv_credit_tx_chk.sv
dv/chk/slv_ram_1p_chk.sv
dv/chk/slv_ram_1r1w_chk.sv
dv/chk/slv_common_binds.sv
dv/chk/slv_trk_chk.sv
dv/chk/slv_trk_account_chk.sv
dv/chk/slv_trk_binds.sv
dv/chk/slv_trk_proof_chk.sv
dv/unit/trk/slv_trk_tb.sv
dv/unit/trk/slv_trk_tb_full.sv
dv/unit/trk/slv_trk_tb_proof.sv
