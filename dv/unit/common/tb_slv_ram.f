rtl/common/slv_ram_1p.sv
rtl/common/slv_ram_1r1w.sv
dv/chk/slv_ram_1p_chk.sv
dv/chk/slv_ram_1r1w_chk.sv
dv/chk/slv_common_binds.sv
dv/unit/common/tb_slv_ram_1p_case.sv
dv/unit/common/tb_slv_ram_1r1w_case.sv
dv/unit/common/tb_slv_ram.sv
