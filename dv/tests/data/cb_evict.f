rtl/cb_pkg.sv
rtl/common/cb_rst_stage.sv
rtl/cb_evict.sv
dv/tests/data/tb_cb_evict.sv
