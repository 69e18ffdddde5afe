# One task per size that the tracker instantiates the index-only find-first and round-robin pick
# with: the proof tracker, the reduced and full halves, and the sizes between
[tasks]
n4
n8
n16
n32
n64
n128

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
n4: read_slang -G N=4 --top slv_pick_equiv_formal slv_ffs.sv slv_ffs_index.sv slv_rr_arb.sv slv_rr_pick.sv slv_pick_equiv_formal.sv
n8: read_slang -G N=8 --top slv_pick_equiv_formal slv_ffs.sv slv_ffs_index.sv slv_rr_arb.sv slv_rr_pick.sv slv_pick_equiv_formal.sv
n16: read_slang -G N=16 --top slv_pick_equiv_formal slv_ffs.sv slv_ffs_index.sv slv_rr_arb.sv slv_rr_pick.sv slv_pick_equiv_formal.sv
n32: read_slang -G N=32 --top slv_pick_equiv_formal slv_ffs.sv slv_ffs_index.sv slv_rr_arb.sv slv_rr_pick.sv slv_pick_equiv_formal.sv
n64: read_slang -G N=64 --top slv_pick_equiv_formal slv_ffs.sv slv_ffs_index.sv slv_rr_arb.sv slv_rr_pick.sv slv_pick_equiv_formal.sv
n128: read_slang -G N=128 --top slv_pick_equiv_formal slv_ffs.sv slv_ffs_index.sv slv_rr_arb.sv slv_rr_pick.sv slv_pick_equiv_formal.sv
prep -flatten -top slv_pick_equiv_formal
opt -fast
async2sync

[files]
rtl/common/slv_ffs.sv
rtl/common/slv_ffs_index.sv
rtl/common/slv_rr_arb.sv
rtl/common/slv_rr_pick.sv
formal/slv_pick_equiv_formal.sv
