rtl/cb_pkg.sv
rtl/cb_evict.sv
dv/tests/data/tb_cb_evict.sv
