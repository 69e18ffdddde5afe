[tasks]
prove
sets8
cover

[options]
prove: mode prove
sets8: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
sets8: abc pdr
cover: smtbmc yices

[script]
prove: read_slang --top slv_sf_walk_formal slv_pkg.sv slv_sf_walk.sv slv_sf_walk_formal.sv
sets8: read_slang -G SETS=8 -G NUM_HOSTS=8 --top slv_sf_walk_formal slv_pkg.sv slv_sf_walk.sv slv_sf_walk_formal.sv
cover: read_slang --top slv_sf_walk_formal slv_pkg.sv slv_sf_walk.sv slv_sf_walk_formal.sv
prep -flatten -top slv_sf_walk_formal
opt -fast
async2sync

[files]
rtl/slv_pkg.sv
rtl/sf/slv_sf_walk.sv
formal/slv_sf_walk_formal.sv
