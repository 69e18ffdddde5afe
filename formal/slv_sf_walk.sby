[tasks]
prove
sets8
cover
reset
reset_sets8
reset_cover

[options]
prove: mode prove
sets8: mode prove
cover: mode cover
cover: depth 24
reset: mode prove
reset_sets8: mode prove
reset_cover: mode cover
reset_cover: depth 32

[engines]
prove: abc pdr
sets8: abc pdr
cover: smtbmc yices
reset: abc pdr
reset_sets8: abc pdr
reset_cover: smtbmc yices

[script]
prove: read_slang --top slv_sf_walk_formal slv_pkg.sv slv_sf_walk.sv slv_sf_walk_formal.sv
sets8: read_slang -G SETS=8 -G NUM_HOSTS=8 --top slv_sf_walk_formal slv_pkg.sv slv_sf_walk.sv slv_sf_walk_formal.sv
cover: read_slang --top slv_sf_walk_formal slv_pkg.sv slv_sf_walk.sv slv_sf_walk_formal.sv
reset: read_slang -D SLV_SF_WALK_FORMAL_PORT --top slv_sf_walk_formal slv_pkg.sv slv_sf_walk.sv slv_sf_walk_formal.sv
reset_sets8: read_slang -D SLV_SF_WALK_FORMAL_PORT -G SETS=8 -G NUM_HOSTS=8 --top slv_sf_walk_formal slv_pkg.sv slv_sf_walk.sv slv_sf_walk_formal.sv
reset_cover: read_slang -D SLV_SF_WALK_FORMAL_PORT --top slv_sf_walk_formal slv_pkg.sv slv_sf_walk.sv slv_sf_walk_formal.sv
prep -flatten -top slv_sf_walk_formal
opt -fast
async2sync

[files]
rtl/slv_pkg.sv
rtl/sf/slv_sf_walk.sv
formal/slv_sf_walk_formal.sv
