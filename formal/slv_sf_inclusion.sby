[tasks]
prove
narrow
cover
narrow_cover

[options]
prove: mode bmc
prove: depth 20
narrow: mode bmc
narrow: depth 24
cover: mode cover
cover: depth 24
cover: vcd_sim on
narrow_cover: mode cover
narrow_cover: depth 24

[engines]
prove: abc bmc3
narrow: abc bmc3
cover: smtbmc yices
narrow_cover: smtbmc yices

[script]
prove: read_slang --top slv_sf_formal slv_pkg.sv slv_ffs.sv slv_rr_arb.sv slv_ram_1p.sv slv_sf_pkg.sv slv_sf_lookup.sv slv_sf_decide.sv slv_sf_table.sv slv_sf_bisnp.sv slv_sf_evict.sv slv_sf_walk.sv slv_sf.sv slv_sf_formal.sv
narrow: read_slang -D SLV_SF_FORMAL_EAGER -D SLV_SF_FORMAL_NARROW --top slv_sf_formal slv_pkg.sv slv_ffs.sv slv_rr_arb.sv slv_ram_1p.sv slv_sf_pkg.sv slv_sf_lookup.sv slv_sf_decide.sv slv_sf_table.sv slv_sf_bisnp.sv slv_sf_evict.sv slv_sf_walk.sv slv_sf.sv slv_sf_formal.sv
narrow_cover: read_slang -D SLV_SF_FORMAL_EAGER -D SLV_SF_FORMAL_NARROW --top slv_sf_formal slv_pkg.sv slv_ffs.sv slv_rr_arb.sv slv_ram_1p.sv slv_sf_pkg.sv slv_sf_lookup.sv slv_sf_decide.sv slv_sf_table.sv slv_sf_bisnp.sv slv_sf_evict.sv slv_sf_walk.sv slv_sf.sv slv_sf_formal.sv
cover: read_slang -D SLV_SF_FORMAL_EAGER --top slv_sf_formal slv_pkg.sv slv_ffs.sv slv_rr_arb.sv slv_ram_1p.sv slv_sf_pkg.sv slv_sf_lookup.sv slv_sf_decide.sv slv_sf_table.sv slv_sf_bisnp.sv slv_sf_evict.sv slv_sf_walk.sv slv_sf.sv slv_sf_formal.sv
prep -flatten -top slv_sf_formal
memory_map
opt -fast
async2sync

[files]
rtl/slv_pkg.sv
rtl/common/slv_ffs.sv
rtl/common/slv_rr_arb.sv
rtl/common/slv_ram_1p.sv
rtl/sf/slv_sf_pkg.sv
rtl/sf/slv_sf_lookup.sv
rtl/sf/slv_sf_decide.sv
rtl/sf/slv_sf_table.sv
rtl/sf/slv_sf_bisnp.sv
rtl/sf/slv_sf_evict.sv
rtl/sf/slv_sf_walk.sv
rtl/sf/slv_sf.sv
formal/slv_sf_formal.sv
