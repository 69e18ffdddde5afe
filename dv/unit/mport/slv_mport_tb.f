rtl/slv_pkg.sv
rtl/common/slv_ffs.sv
rtl/common/slv_rr_arb.sv
rtl/common/slv_fifo.sv
rtl/common/slv_credit_rx.sv
rtl/common/slv_credit_tx.sv
rtl/common/slv_ram_1p.sv
rtl/common/slv_ram_1r1w.sv
rtl/mport/slv_mport_write.sv
rtl/mport/slv_mport_read.sv
rtl/mport/slv_mport.sv
dv/chk/slv_fifo_chk.sv
dv/chk/slv_rr_arb_chk.sv
dv/chk/slv_rr_bound_chk.sv
dv/chk/slv_credit_rx_chk.sv
dv/chk/slv_credit_tx_chk.sv
dv/chk/slv_ram_1p_chk.sv
dv/chk/slv_ram_1r1w_chk.sv
dv/chk/slv_common_binds.sv
dv/chk/slv_mport_chk.sv
dv/chk/slv_mport_binds.sv
dv/unit/mport/slv_mport_tb.sv
dv/unit/mport/slv_mport_tb_full.sv
dv/unit/mport/slv_mport_tb_single.sv
