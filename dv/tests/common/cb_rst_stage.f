rtl/common/cb_rst_stage.sv
dv/tests/common/tb_cb_rst_sync.sv
