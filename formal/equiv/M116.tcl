# M116: width of the free count of the BIRSP credit block, whose one-bit input is zero-extended
set top slv_hport
set files {rtl/slv_pkg.sv rtl/common/slv_ffs.sv rtl/common/slv_rr_arb.sv rtl/common/slv_fifo.sv rtl/common/slv_ram_1r1w.sv
  rtl/common/slv_credit_rx.sv rtl/common/slv_credit_tx.sv rtl/hport/slv_hport_credit.sv
  rtl/hport/slv_hport_ingress.sv rtl/hport/slv_hport_egress.sv rtl/hport/slv_hport_snoop.sv
  rtl/hport/slv_hport.sv}
set probes {}
set blacklist {}
set conditions {}
