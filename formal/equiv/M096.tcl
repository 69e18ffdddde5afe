# M096: reset value of out_scrub_q in the RAS memory port stage
set top slv_ras
set files {rtl/slv_pkg.sv rtl/common/slv_ram_1p.sv rtl/common/slv_ram_1r1w.sv rtl/common/slv_fifo.sv
  rtl/common/slv_rr_arb.sv rtl/common/slv_ffs.sv rtl/common/slv_record_queue.sv
  rtl/ras/slv_ras_scrub.sv rtl/ras/slv_ras_sanitize.sv rtl/ras/slv_ras_port.sv rtl/ras/slv_ras.sv}

# The register is loaded in every cycle that sets out_valid_q and is read only while out_valid_q
# is set, so compare it only then
set probes {}
set blacklist {}
set conditions {g_port[0].u_port.out_scrub_q g_port[0].u_port.out_valid_q
  g_port[1].u_port.out_scrub_q g_port[1].u_port.out_valid_q
  g_port[2].u_port.out_scrub_q g_port[2].u_port.out_valid_q
  g_port[3].u_port.out_scrub_q g_port[3].u_port.out_valid_q}
