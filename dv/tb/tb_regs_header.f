dv/tb/slv_regs_header_tb.sv
dv/tb/slv_regs_header_check.cpp
