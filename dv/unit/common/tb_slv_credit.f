rtl/common/slv_credit_rx.sv
rtl/common/slv_credit_tx.sv
rtl/common/slv_reset_sync.sv
dv/chk/slv_credit_rx_chk.sv
dv/chk/slv_credit_tx_chk.sv
dv/chk/slv_common_binds.sv
dv/unit/common/tb_slv_credit_case.sv
dv/unit/common/tb_slv_reset_sync_case.sv
dv/unit/common/tb_slv_credit.sv
