rtl/slv_pkg.sv
rtl/common/slv_ram_1p.sv
rtl/common/slv_ram_1r1w.sv
rtl/common/slv_fifo.sv
rtl/common/slv_rr_arb.sv
rtl/common/slv_ffs.sv
rtl/common/slv_credit_rx.sv
rtl/common/slv_credit_tx.sv
rtl/dcm/slv_dcm.sv
dv/chk/slv_fifo_chk.sv
dv/chk/slv_rr_arb_chk.sv
dv/chk/slv_credit_rx_chk.sv
dv/chk/slv_credit_tx_chk.sv
dv/chk/slv_ram_1p_chk.sv
dv/chk/slv_ram_1r1w_chk.sv
dv/chk/slv_common_binds.sv
dv/chk/slv_dcm_chk.sv
dv/chk/slv_dcm_binds.sv
+incdir+dv/unit/dcm
dv/unit/dcm/slv_dcm_smoke_tb.sv
dv/unit/dcm/slv_dcm_queue_tb.sv
