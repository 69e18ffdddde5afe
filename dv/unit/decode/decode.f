rtl/slv_pkg.sv
rtl/decode/slv_decode.sv
dv/chk/slv_decode_chk.sv
dv/chk/slv_decode_binds.sv
dv/unit/decode/slv_decode_tb.sv
