# M048: enable of the write-done payload register, which counts only while its valid is set
set top slv_mport
set files {rtl/slv_pkg.sv rtl/common/slv_ffs.sv rtl/common/slv_rr_arb.sv rtl/common/slv_fifo.sv
  rtl/common/slv_ram_1r1w.sv rtl/common/slv_ram_1p.sv rtl/mport/slv_mport_read.sv
  rtl/mport/slv_mport_write.sv rtl/mport/slv_mport.sv}
set probes {}
set blacklist {}
set conditions {wr_done_d wr_done_valid_d mport_trk_wr_done mport_trk_wr_done_valid}
