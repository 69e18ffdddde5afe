# M142: default of the fresh request's port-open flag in the issue stage, which the port loop
# overwrites for every port number when the build has as many memory ports as the port field
# can name
set top slv_trk_issue
set files {rtl/slv_pkg.sv rtl/common/slv_ffs.sv rtl/common/slv_ffs_index.sv rtl/common/slv_rr_arb.sv
  rtl/common/slv_rr_pick.sv rtl/trk/slv_trk_issue.sv}

set probes {}
set blacklist {}
set conditions {}
