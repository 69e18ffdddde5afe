-f rtl/slv.f
-f dv/chk/chk.f
+incdir+dv/model
+incdir+dv/tb
-GBLOCK_SHIFT=16
dv/model/slv_model_pkg.sv
dv/tb/slv_tb_regs_pkg.sv
dv/tb/slv_tb_ctrl_if.sv
dv/tb/slv_tb_pkg.sv
dv/tb/slv_tb_host.sv
dv/tb/slv_tb_mem.sv
dv/tb/slv_tb_lookup_monitor.sv
dv/tb/slv_tb.sv
