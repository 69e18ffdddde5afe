rtl/slv_pkg.sv
rtl/common/slv_credit_rx.sv
rtl/common/slv_credit_tx.sv
rtl/common/slv_ffs.sv
rtl/common/slv_fifo.sv
rtl/common/slv_ram_1p.sv
rtl/common/slv_ram_1r1w.sv
rtl/common/slv_record_queue.sv
rtl/common/slv_reset_sync.sv
rtl/common/slv_rr_arb.sv
rtl/sf/slv_sf_pkg.sv
rtl/sf/slv_sf_bisnp.sv
rtl/sf/slv_sf_decide.sv
rtl/sf/slv_sf_evict.sv
rtl/sf/slv_sf_lookup.sv
rtl/sf/slv_sf_table.sv
rtl/sf/slv_sf_walk.sv
rtl/sf/slv_sf.sv
dv/chk/slv_fifo_chk.sv
dv/chk/slv_rr_arb_chk.sv
dv/chk/slv_credit_rx_chk.sv
dv/chk/slv_credit_tx_chk.sv
dv/chk/slv_ram_1p_chk.sv
dv/chk/slv_ram_1r1w_chk.sv
dv/chk/slv_common_binds.sv
dv/chk/slv_sf_chk.sv
dv/chk/slv_sf_binds.sv
dv/chk/slv_sf_inclusion_chk.sv
dv/chk/slv_sf_inclusion_binds.sv
dv/chk/slv_sf_walk_chk.sv
dv/unit/sf/slv_sf_model_pkg.sv
dv/unit/sf/slv_sf_tb.sv
dv/unit/sf/slv_sf_tb_full.sv
dv/unit/sf/slv_sf_tb_full_pipe1.sv
dv/unit/sf/slv_sf_tb_reduced.sv
dv/unit/sf/slv_sf_tb_single.sv
dv/unit/sf/slv_sf_tb_tiny.sv
dv/unit/sf/slv_sf_tb_block16.sv
dv/unit/sf/slv_sf_tb_reduced_block16.sv
