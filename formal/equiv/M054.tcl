# M054: payload RAM arbiter built for four requesters, of which the fourth is tied low
set top slv_trk_payload
set files {rtl/slv_pkg.sv rtl/common/slv_ffs.sv rtl/common/slv_rr_arb.sv
  rtl/common/slv_ram_1r1w.sv rtl/trk/slv_trk_payload.sv}
# Compare the arbiter's mask over the three requesters, because its pointer resets to 2 in one
# copy and to 3 in the other and means the same mask
set probes {equiv_arb_mask 3 u_ram_arb.priority_mask[2:0]}
set blacklist {u_ram_arb.last_winner_q}
set conditions {}
