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
-GNUM_HOSTS=2
-GNUM_MPORTS=2
-GTRK_ENTRIES=64
-GDBUF_SLOTS=64
-GDBUF_BANKS=2
-GSF_SETS=64
-GBIT_ENTRIES=8
-GRWD_RESERVE=4
