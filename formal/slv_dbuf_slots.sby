[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top slv_dbuf_formal slv_pkg.sv slv_ffs.sv slv_rr_arb.sv slv_ram_1r1w.sv slv_dbuf_bank.sv slv_dbuf.sv slv_dbuf_formal.sv
prep -flatten -top slv_dbuf_formal
memory_map
opt -fast
async2sync

[files]
rtl/slv_pkg.sv
rtl/common/slv_ffs.sv
rtl/common/slv_rr_arb.sv
rtl/common/slv_ram_1r1w.sv
rtl/dbuf/slv_dbuf_bank.sv
rtl/dbuf/slv_dbuf.sv
formal/slv_dbuf_formal.sv
