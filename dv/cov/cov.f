dv/cov/slv_hport_cov.sv
dv/cov/slv_decode_cov.sv
dv/cov/slv_qos_cov.sv
dv/cov/slv_sf_cov.sv
dv/cov/slv_sf_decide_cov.sv
dv/cov/slv_top_cov.sv
dv/cov/slv_cov_binds.sv
