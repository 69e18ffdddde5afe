rtl/slv_pkg.sv
rtl/common/slv_ffs.sv
rtl/common/slv_rr_arb.sv
rtl/common/slv_fifo.sv
rtl/common/slv_credit_rx.sv
rtl/common/slv_credit_tx.sv
rtl/common/slv_ram_1p.sv
rtl/common/slv_ram_1r1w.sv
rtl/qos/slv_qos_account.sv
rtl/qos/slv_qos_bucket.sv
rtl/qos/slv_qos_wrr.sv
rtl/qos/slv_qos_load.sv
rtl/qos/slv_qos.sv
dv/chk/slv_fifo_chk.sv
dv/chk/slv_rr_arb_chk.sv
dv/chk/slv_credit_rx_chk.sv
dv/chk/slv_credit_tx_chk.sv
dv/chk/slv_ram_1p_chk.sv
dv/chk/slv_ram_1r1w_chk.sv
dv/chk/slv_common_binds.sv
dv/chk/slv_qos_chk.sv
dv/chk/slv_qos_wrr_chk.sv
dv/chk/slv_qos_binds.sv
dv/chk/slv_qos_proof_chk.sv
dv/unit/qos/slv_qos_tb.sv
dv/unit/qos/slv_qos_tb_full.sv
dv/unit/qos/slv_qos_tb_proof.sv
