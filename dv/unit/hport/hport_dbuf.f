rtl/slv_pkg.sv
rtl/common/slv_ram_1p.sv
rtl/common/slv_ram_1r1w.sv
rtl/common/slv_fifo.sv
rtl/common/slv_rr_arb.sv
rtl/common/slv_ffs.sv
rtl/common/slv_credit_rx.sv
rtl/common/slv_credit_tx.sv
rtl/hport/slv_hport_credit.sv
rtl/hport/slv_hport_ingress.sv
rtl/hport/slv_hport_egress.sv
rtl/hport/slv_hport_snoop.sv
rtl/hport/slv_hport.sv
rtl/dbuf/slv_dbuf_bank.sv
rtl/dbuf/slv_dbuf.sv
dv/chk/slv_fifo_chk.sv
dv/chk/slv_rr_arb_chk.sv
dv/chk/slv_rr_bound_chk.sv
dv/chk/slv_credit_rx_chk.sv
dv/chk/slv_credit_tx_chk.sv
dv/chk/slv_ram_1p_chk.sv
dv/chk/slv_ram_1r1w_chk.sv
dv/chk/slv_common_binds.sv
dv/chk/slv_hport_chk.sv
dv/chk/slv_hport_binds.sv
dv/chk/slv_dbuf_chk.sv
dv/chk/slv_dbuf_binds.sv
dv/unit/hport/slv_hport_dbuf_tb.sv
