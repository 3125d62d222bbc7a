rtl/common/cb_rr_arb.sv
dv/tests/common/tb_cb_rr_arb.sv
