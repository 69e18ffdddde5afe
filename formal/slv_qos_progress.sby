[tasks]
reserve
progress
# The same properties by k-induction, with the account invariants asserted beside them
reserve_induction
progress_induction
cover

[options]
reserve: mode prove
progress: mode prove
reserve_induction: mode prove
reserve_induction: depth 20
progress_induction: mode prove
progress_induction: depth 22
cover: mode cover
cover: depth 20

[engines]
reserve: abc pdr
progress: abc pdr
reserve_induction: smtbmc yices
progress_induction: smtbmc yices
cover: smtbmc yices

[script]
reserve: read_slang --top slv_qos_formal slv_pkg.sv slv_ffs.sv slv_rr_arb.sv slv_qos_account.sv slv_qos_bucket.sv slv_qos_load.sv slv_qos_wrr.sv slv_qos.sv slv_qos_formal.sv
progress: read_slang -D SLV_FORMAL_PROGRESS -D SLV_FORMAL_NO_MINIMUMS --top slv_qos_formal slv_pkg.sv slv_ffs.sv slv_rr_arb.sv slv_qos_account.sv slv_qos_bucket.sv slv_qos_load.sv slv_qos_wrr.sv slv_qos.sv slv_qos_formal.sv
reserve_induction: read_slang -D SLV_FORMAL_INDUCTION --top slv_qos_formal slv_pkg.sv slv_ffs.sv slv_rr_arb.sv slv_qos_account.sv slv_qos_bucket.sv slv_qos_load.sv slv_qos_wrr.sv slv_qos.sv slv_qos_formal.sv
progress_induction: read_slang -D SLV_FORMAL_PROGRESS -D SLV_FORMAL_INDUCTION --top slv_qos_formal slv_pkg.sv slv_ffs.sv slv_rr_arb.sv slv_qos_account.sv slv_qos_bucket.sv slv_qos_load.sv slv_qos_wrr.sv slv_qos.sv slv_qos_formal.sv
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
