rtl/common/slv_fifo.sv
dv/chk/slv_fifo_chk.sv
dv/chk/slv_common_binds.sv
dv/unit/common/tb_slv_fifo_case.sv
dv/unit/common/tb_slv_fifo.sv
