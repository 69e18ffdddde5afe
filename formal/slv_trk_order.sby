[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 10
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang --top slv_trk_formal slv_pkg.sv slv_ffs.sv slv_rr_arb.sv slv_ram_1r1w.sv slv_trk_issue.sv slv_trk_resp.sv slv_trk.sv slv_trk_formal.sv
prep -flatten -top slv_trk_formal
memory_map
opt -fast
async2sync

[files]
rtl/slv_pkg.sv
rtl/common/slv_ffs.sv
rtl/common/slv_rr_arb.sv
rtl/common/slv_ram_1r1w.sv
rtl/trk/slv_trk_issue.sv
rtl/trk/slv_trk_resp.sv
rtl/trk/slv_trk.sv
formal/slv_trk_formal.sv
