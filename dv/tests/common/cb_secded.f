rtl/cb_pkg.sv
rtl/common/cb_secded_enc.sv
rtl/common/cb_secded_dec.sv
dv/tests/common/secded_check.sv
dv/tests/common/tb_cb_secded.sv
