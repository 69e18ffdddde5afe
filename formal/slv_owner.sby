[tasks]
prove
move
move_cover
cover

[options]
prove: mode bmc
prove: depth 31
move: mode bmc
move: depth 60
move_cover: mode cover
move_cover: depth 60
cover: mode cover
cover: depth 80

[engines]
prove: abc bmc3
move: abc bmc3
move_cover: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang --top slv_owner_formal slv_pkg.sv slv_ffs.sv slv_ffs_index.sv slv_rr_arb.sv slv_rr_pick.sv slv_fifo.sv slv_ram_1p.sv slv_ram_1r1w.sv slv_qos_account.sv slv_qos_bucket.sv slv_qos_load.sv slv_qos_wrr.sv slv_qos.sv slv_decode.sv slv_dcm.sv slv_trk_issue.sv slv_trk_resp.sv slv_trk_entry.sv slv_trk_order.sv slv_trk_evict.sv slv_trk_lookup.sv slv_trk_take.sv slv_trk_account.sv slv_trk_alloc.sv slv_trk_event.sv slv_trk_table.sv slv_trk_payload.sv slv_trk.sv slv_dbuf_bank.sv slv_dbuf.sv slv_mport_write.sv slv_mport_read.sv slv_mport.sv slv_owner_formal.sv
move: read_slang -D SLV_OWNER_FORMAL_SCRIPT -D SLV_OWNER_FORMAL_EAGER --top slv_owner_formal slv_pkg.sv slv_ffs.sv slv_ffs_index.sv slv_rr_arb.sv slv_rr_pick.sv slv_fifo.sv slv_ram_1p.sv slv_ram_1r1w.sv slv_qos_account.sv slv_qos_bucket.sv slv_qos_load.sv slv_qos_wrr.sv slv_qos.sv slv_decode.sv slv_dcm.sv slv_trk_issue.sv slv_trk_resp.sv slv_trk_entry.sv slv_trk_order.sv slv_trk_evict.sv slv_trk_lookup.sv slv_trk_take.sv slv_trk_account.sv slv_trk_alloc.sv slv_trk_event.sv slv_trk_table.sv slv_trk_payload.sv slv_trk.sv slv_dbuf_bank.sv slv_dbuf.sv slv_mport_write.sv slv_mport_read.sv slv_mport.sv slv_owner_formal.sv
move_cover: read_slang -D SLV_OWNER_FORMAL_SCRIPT -D SLV_OWNER_FORMAL_EAGER -D SLV_OWNER_FORMAL_COVER --top slv_owner_formal slv_pkg.sv slv_ffs.sv slv_ffs_index.sv slv_rr_arb.sv slv_rr_pick.sv slv_fifo.sv slv_ram_1p.sv slv_ram_1r1w.sv slv_qos_account.sv slv_qos_bucket.sv slv_qos_load.sv slv_qos_wrr.sv slv_qos.sv slv_decode.sv slv_dcm.sv slv_trk_issue.sv slv_trk_resp.sv slv_trk_entry.sv slv_trk_order.sv slv_trk_evict.sv slv_trk_lookup.sv slv_trk_take.sv slv_trk_account.sv slv_trk_alloc.sv slv_trk_event.sv slv_trk_table.sv slv_trk_payload.sv slv_trk.sv slv_dbuf_bank.sv slv_dbuf.sv slv_mport_write.sv slv_mport_read.sv slv_mport.sv slv_owner_formal.sv
cover: read_slang -D SLV_OWNER_FORMAL_SCRIPT -D SLV_OWNER_FORMAL_EAGER -D SLV_OWNER_FORMAL_COVER -D SLV_OWNER_FORMAL_WRITES --top slv_owner_formal slv_pkg.sv slv_ffs.sv slv_ffs_index.sv slv_rr_arb.sv slv_rr_pick.sv slv_fifo.sv slv_ram_1p.sv slv_ram_1r1w.sv slv_qos_account.sv slv_qos_bucket.sv slv_qos_load.sv slv_qos_wrr.sv slv_qos.sv slv_decode.sv slv_dcm.sv slv_trk_issue.sv slv_trk_resp.sv slv_trk_entry.sv slv_trk_order.sv slv_trk_evict.sv slv_trk_lookup.sv slv_trk_take.sv slv_trk_account.sv slv_trk_alloc.sv slv_trk_event.sv slv_trk_table.sv slv_trk_payload.sv slv_trk.sv slv_dbuf_bank.sv slv_dbuf.sv slv_mport_write.sv slv_mport_read.sv slv_mport.sv slv_owner_formal.sv
prep -flatten -top slv_owner_formal
memory_map
opt -fast
async2sync
# Split the flops into bits, so that the data bits no property reads are removed
simplemap t:$dff t:$dffe t:$sdff t:$sdffe t:$sdffce t:$ff
opt_clean
# Split the muxes as well for the SMT model, which keeps a whole word when one bit is read
move_cover: simplemap t:$mux t:$bwmux t:$and t:$or t:$not t:$xor
move_cover: opt_clean
move_cover: wreduce
move_cover: opt_clean
cover: simplemap t:$mux t:$bwmux t:$and t:$or t:$not t:$xor
cover: opt_clean
cover: wreduce
cover: opt_clean

[files]
rtl/slv_pkg.sv
rtl/common/slv_ffs.sv
rtl/common/slv_ffs_index.sv
rtl/common/slv_rr_arb.sv
rtl/common/slv_rr_pick.sv
rtl/common/slv_fifo.sv
rtl/common/slv_ram_1p.sv
rtl/common/slv_ram_1r1w.sv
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
rtl/dbuf/slv_dbuf_bank.sv
rtl/dbuf/slv_dbuf.sv
rtl/mport/slv_mport_write.sv
rtl/mport/slv_mport_read.sv
rtl/mport/slv_mport.sv
formal/slv_owner_formal.sv
