rtl/slv_pkg.sv
rtl/common/slv_credit_rx.sv
rtl/common/slv_credit_tx.sv
rtl/common/slv_ffs.sv
rtl/common/slv_ffs_index.sv
rtl/common/slv_fifo.sv
rtl/common/slv_ram_1p.sv
rtl/common/slv_ram_1r1w.sv
rtl/common/slv_record_queue.sv
rtl/common/slv_reset_sync.sv
rtl/common/slv_rr_arb.sv
rtl/common/slv_rr_pick.sv
rtl/hport/slv_hport_credit.sv
rtl/hport/slv_hport_egress.sv
rtl/hport/slv_hport_ingress.sv
rtl/hport/slv_hport_snoop.sv
rtl/hport/slv_hport.sv
rtl/qos/slv_qos_account.sv
rtl/qos/slv_qos_bucket.sv
rtl/qos/slv_qos_load.sv
rtl/qos/slv_qos_wrr.sv
rtl/qos/slv_qos.sv
rtl/decode/slv_decode.sv
rtl/dcm/slv_dcm.sv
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
rtl/sf/slv_sf_pkg.sv
rtl/sf/slv_sf_lookup.sv
rtl/sf/slv_sf_decide.sv
rtl/sf/slv_sf_evict.sv
rtl/sf/slv_sf_table.sv
rtl/sf/slv_sf_bisnp.sv
rtl/sf/slv_sf_walk.sv
rtl/sf/slv_sf.sv
rtl/dbuf/slv_dbuf_bank.sv
rtl/dbuf/slv_dbuf.sv
rtl/mport/slv_mport_write.sv
rtl/mport/slv_mport_read.sv
rtl/mport/slv_mport.sv
rtl/ras/slv_ras_port.sv
rtl/ras/slv_ras_sanitize.sv
rtl/ras/slv_ras_scrub.sv
rtl/ras/slv_ras.sv
rtl/csr/slv_csr_range.sv
rtl/csr/slv_csr.sv
rtl/slv_top.sv
