# M121: reset value of the R-channel line fault flag, which every R beat loads and only a beat
# with last set reads
set top slv_mport_read
set files {rtl/slv_pkg.sv rtl/common/slv_fifo.sv rtl/mport/slv_mport_read.sv}

# Memory returns the two beats of a burst one after the other, the second with last set, so
# compare only while every beat so far has kept that order. The order starts again at each
# reset, because the memory's AXI interface is reset with rst_n and holds no burst across it.
set monitors {formal/equiv/slv_equiv_mem_r_legal.sv formal/equiv/slv_equiv_mem_r_binds.sv}
set legal u_equiv_mem_r_legal.legal

# The flag is read only while a burst has its first beat in, so compare it only then
set probes {}
set blacklist {}
set conditions {r_line_fault_q u_equiv_mem_r_legal.second_q}
