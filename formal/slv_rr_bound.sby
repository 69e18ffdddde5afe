# One task per requester count that the bound checker is bound with: the memory port with one
# and two pipelines, and a data buffer bank at reduced and full size
[tasks]
n2
n3
n4
n12

[options]
mode prove

[engines]
abc pdr

[script]
n2: read_slang -G N=2 --top slv_rr_bound_formal slv_ffs.sv slv_rr_arb.sv slv_rr_bound_chk.sv slv_rr_bound_formal.sv
n3: read_slang -G N=3 --top slv_rr_bound_formal slv_ffs.sv slv_rr_arb.sv slv_rr_bound_chk.sv slv_rr_bound_formal.sv
n4: read_slang -G N=4 --top slv_rr_bound_formal slv_ffs.sv slv_rr_arb.sv slv_rr_bound_chk.sv slv_rr_bound_formal.sv
n12: read_slang -G N=12 --top slv_rr_bound_formal slv_ffs.sv slv_rr_arb.sv slv_rr_bound_chk.sv slv_rr_bound_formal.sv
prep -flatten -top slv_rr_bound_formal
opt -fast
async2sync

[files]
rtl/common/slv_ffs.sv
rtl/common/slv_rr_arb.sv
dv/chk/slv_rr_bound_chk.sv
formal/slv_rr_bound_formal.sv
