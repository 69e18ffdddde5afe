# M062: reset value of rwd_mid_q in the host port ingress
set top slv_hport
set files {rtl/slv_pkg.sv rtl/common/slv_ffs.sv rtl/common/slv_rr_arb.sv rtl/common/slv_fifo.sv
  rtl/common/slv_ram_1r1w.sv rtl/common/slv_credit_rx.sv rtl/common/slv_credit_tx.sv
  rtl/hport/slv_hport_credit.sv rtl/hport/slv_hport_ingress.sv rtl/hport/slv_hport_egress.sv
  rtl/hport/slv_hport_snoop.sv rtl/hport/slv_hport.sv}

# The register is loaded with zero in every cycle while the port is closed, which it is during
# and for at least one cycle after every reset. While the port is closed the RWD ready and
# rwd_mid_next are low, and the held-back queue head is masked during a port reset and has no
# queued line before INIT_DONE, so compare the register only while the port is open
set probes {equiv_port_open 1 port_open}
set blacklist {}
set conditions {u_ingress.rwd_mid_q equiv_port_open}
