# M067: reset value of overrun_seen_q in the three credit blocks of the host port
set top slv_hport
set files {rtl/slv_pkg.sv rtl/common/slv_ffs.sv rtl/common/slv_rr_arb.sv rtl/common/slv_fifo.sv rtl/common/slv_ram_1r1w.sv
  rtl/common/slv_credit_rx.sv rtl/common/slv_credit_tx.sv rtl/hport/slv_hport_credit.sv
  rtl/hport/slv_hport_ingress.sv rtl/hport/slv_hport_egress.sv rtl/hport/slv_hport_snoop.sv
  rtl/hport/slv_hport.sv}

# The register is loaded with zero in every cycle while the port is closed, so compare it only
# while the port is open
set probes {equiv_port_open 1 port_open}
set blacklist {}
set conditions {u_ingress.u_req_credit.overrun_seen_q equiv_port_open u_ingress.u_rwd_credit.overrun_seen_q equiv_port_open
  u_snoop.u_birsp_credit.overrun_seen_q equiv_port_open}
