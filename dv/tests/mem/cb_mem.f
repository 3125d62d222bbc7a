rtl/cb_pkg.sv
rtl/common/cb_rst_stage.sv
rtl/common/cb_fifo.sv
rtl/cb_mem.sv
dv/tests/mem/tb_cb_mem.sv
