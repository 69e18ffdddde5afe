rtl/common/slv_ffs.sv
rtl/common/slv_rr_arb.sv
dv/chk/slv_rr_arb_chk.sv
dv/chk/slv_common_binds.sv
dv/unit/common/tb_slv_ffs_case.sv
dv/unit/common/tb_slv_rr_arb_case.sv
dv/unit/common/tb_slv_arb.sv
