[tasks]
reserve
progress
cover

[options]
reserve: mode prove
progress: mode prove
cover: mode cover
cover: depth 20

[engines]
reserve: abc pdr
progress: abc pdr
cover: smtbmc yices

[script]
reserve: read_slang --top slv_qos_formal slv_pkg.sv slv_ffs.sv slv_rr_arb.sv slv_qos_account.sv slv_qos_bucket.sv slv_qos_load.sv slv_qos_wrr.sv slv_qos.sv slv_qos_formal.sv
progress: read_slang -D SLV_FORMAL_PROGRESS --top slv_qos_formal slv_pkg.sv slv_ffs.sv slv_rr_arb.sv slv_qos_account.sv slv_qos_bucket.sv slv_qos_load.sv slv_qos_wrr.sv slv_qos.sv slv_qos_formal.sv
cover: read_slang --top slv_qos_formal slv_pkg.sv slv_ffs.sv slv_rr_arb.sv slv_qos_account.sv slv_qos_bucket.sv slv_qos_load.sv slv_qos_wrr.sv slv_qos.sv slv_qos_formal.sv
prep -flatten -top slv_qos_formal
opt -fast
async2sync

[files]
rtl/slv_pkg.sv
rtl/common/slv_ffs.sv
rtl/common/slv_rr_arb.sv
rtl/qos/slv_qos_account.sv
rtl/qos/slv_qos_bucket.sv
rtl/qos/slv_qos_load.sv
rtl/qos/slv_qos_wrr.sv
rtl/qos/slv_qos.sv
formal/slv_qos_formal.sv
