[tasks]
refill
bound
# The stored allowance against its plain form, by k-induction
tracker
cover

[options]
refill: mode prove
bound: mode prove
tracker: mode prove
tracker: depth 2
cover: mode cover
cover: depth 20

[engines]
refill: abc pdr
bound: abc pdr
tracker: smtbmc yices
cover: smtbmc yices

[script]
refill: read_slang --top slv_qos_bucket_formal slv_qos_bucket.sv slv_qos_bucket_formal.sv
bound: read_slang -D SLV_FORMAL_BOUND --top slv_qos_bucket_formal slv_qos_bucket.sv slv_qos_bucket_formal.sv
tracker: read_slang -D SLV_FORMAL_BOUND -D SLV_FORMAL_TRACKER --top slv_qos_bucket_formal slv_qos_bucket.sv slv_qos_bucket_formal.sv
cover: read_slang --top slv_qos_bucket_formal slv_qos_bucket.sv slv_qos_bucket_formal.sv
prep -flatten -top slv_qos_bucket_formal
opt -fast
async2sync

[files]
rtl/qos/slv_qos_bucket.sv
formal/slv_qos_bucket_formal.sv
