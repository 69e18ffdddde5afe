[tasks]
prove
sets8
cover
reset
reset_sets8
reset_cover
# The same properties by k-induction, with invariants on the walker's state asserted beside them
sets8_induction
reset_induction
reset_sets8_induction
reset_sets16_induction

[options]
prove: mode prove
sets8: mode prove
cover: mode cover
cover: depth 24
reset: mode prove
reset_sets8: mode prove
reset_cover: mode cover
reset_cover: depth 32
sets8_induction: mode prove
sets8_induction: depth 36
reset_induction: mode prove
reset_induction: depth 24
reset_sets8_induction: mode prove
reset_sets8_induction: depth 36
reset_sets16_induction: mode prove
reset_sets16_induction: depth 60

[engines]
prove: abc pdr
sets8: abc pdr
cover: smtbmc yices
reset: abc pdr
reset_sets8: abc pdr
reset_cover: smtbmc yices
sets8_induction: smtbmc yices
reset_induction: smtbmc yices
reset_sets8_induction: smtbmc yices
reset_sets16_induction: smtbmc yices

[script]
prove: read_slang --top slv_sf_walk_formal slv_pkg.sv slv_sf_walk.sv slv_sf_walk_formal.sv
sets8: read_slang -G SETS=8 -G NUM_HOSTS=8 --top slv_sf_walk_formal slv_pkg.sv slv_sf_walk.sv slv_sf_walk_formal.sv
cover: read_slang --top slv_sf_walk_formal slv_pkg.sv slv_sf_walk.sv slv_sf_walk_formal.sv
reset: read_slang -D SLV_SF_WALK_FORMAL_PORT --top slv_sf_walk_formal slv_pkg.sv slv_sf_walk.sv slv_sf_walk_formal.sv
reset_sets8: read_slang -D SLV_SF_WALK_FORMAL_PORT -G SETS=8 -G NUM_HOSTS=8 --top slv_sf_walk_formal slv_pkg.sv slv_sf_walk.sv slv_sf_walk_formal.sv
reset_cover: read_slang -D SLV_SF_WALK_FORMAL_PORT --top slv_sf_walk_formal slv_pkg.sv slv_sf_walk.sv slv_sf_walk_formal.sv
sets8_induction: read_slang -D SLV_FORMAL_INDUCTION -G SETS=8 -G NUM_HOSTS=8 --top slv_sf_walk_formal slv_pkg.sv slv_sf_walk.sv slv_sf_walk_formal.sv
reset_induction: read_slang -D SLV_SF_WALK_FORMAL_PORT -D SLV_FORMAL_INDUCTION --top slv_sf_walk_formal slv_pkg.sv slv_sf_walk.sv slv_sf_walk_formal.sv
reset_sets8_induction: read_slang -D SLV_SF_WALK_FORMAL_PORT -D SLV_FORMAL_INDUCTION -G SETS=8 -G NUM_HOSTS=8 --top slv_sf_walk_formal slv_pkg.sv slv_sf_walk.sv slv_sf_walk_formal.sv
reset_sets16_induction: read_slang -D SLV_SF_WALK_FORMAL_PORT -D SLV_FORMAL_INDUCTION -G SETS=16 -G NUM_HOSTS=8 --top slv_sf_walk_formal slv_pkg.sv slv_sf_walk.sv slv_sf_walk_formal.sv
prep -flatten -top slv_sf_walk_formal
opt -fast
async2sync

[files]
rtl/slv_pkg.sv
rtl/sf/slv_sf_walk.sv
formal/slv_sf_walk_formal.sv
