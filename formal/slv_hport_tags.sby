[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 16
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top slv_hport_formal slv_pkg.sv slv_ffs.sv slv_rr_arb.sv slv_fifo.sv slv_ram_1r1w.sv slv_credit_rx.sv slv_credit_tx.sv slv_hport_credit.sv slv_hport_ingress.sv slv_hport_egress.sv slv_hport_snoop.sv slv_hport.sv slv_hport_formal.sv
prep -flatten -top slv_hport_formal
memory_map
opt -fast
async2sync

[files]
rtl/slv_pkg.sv
rtl/common/slv_ffs.sv
rtl/common/slv_rr_arb.sv
rtl/common/slv_fifo.sv
rtl/common/slv_ram_1r1w.sv
rtl/common/slv_credit_rx.sv
rtl/common/slv_credit_tx.sv
rtl/hport/slv_hport_credit.sv
rtl/hport/slv_hport_ingress.sv
rtl/hport/slv_hport_egress.sv
rtl/hport/slv_hport_snoop.sv
rtl/hport/slv_hport.sv
formal/slv_hport_formal.sv
