# M063: reset value of rwd_mid_drop_q in the host port ingress
set top slv_hport
set files {rtl/slv_pkg.sv rtl/common/slv_ffs.sv rtl/common/slv_rr_arb.sv rtl/common/slv_fifo.sv
  rtl/common/slv_ram_1r1w.sv rtl/common/slv_credit_rx.sv rtl/common/slv_credit_tx.sv
  rtl/hport/slv_hport_credit.sv rtl/hport/slv_hport_ingress.sv rtl/hport/slv_hport_egress.sv
  rtl/hport/slv_hport_snoop.sv rtl/hport/slv_hport.sv}

# The register is read only together with rwd_mid_q (second beat and held-back queue head), and
# every beat that sets rwd_mid_q is a first beat, which loads it, so compare it only while
# rwd_mid_q is set
set probes {}
set blacklist {}
set conditions {u_ingress.rwd_mid_drop_q u_ingress.rwd_mid_q}
