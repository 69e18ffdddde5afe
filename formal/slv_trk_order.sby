[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 12
cover: mode cover
cover: depth 12

[engines]
# Merge equivalent latches and rewrite before BMC, which needs about a third of the CPU time
prove: abc scorr; dc2; bmc3
cover: smtbmc yices

[script]
read_slang --top slv_trk_formal slv_pkg.sv slv_ffs.sv slv_ffs_index.sv slv_rr_arb.sv slv_rr_pick.sv slv_ram_1r1w.sv slv_trk_issue.sv slv_trk_resp.sv slv_trk_entry.sv slv_trk_order.sv slv_trk_evict.sv slv_trk_lookup.sv slv_trk_take.sv slv_trk_account.sv slv_trk_alloc.sv slv_trk_event.sv slv_trk_table.sv slv_trk_payload.sv slv_trk.sv slv_trk_formal.sv
prep -flatten -top slv_trk_formal
memory_map
opt -fast
async2sync

[files]
rtl/slv_pkg.sv
rtl/common/slv_ffs.sv
rtl/common/slv_ffs_index.sv
rtl/common/slv_rr_arb.sv
rtl/common/slv_rr_pick.sv
rtl/common/slv_ram_1r1w.sv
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
formal/slv_trk_formal.sv
