rtl/common/cb_fifo.sv
dv/tests/common/tb_cb_fifo.sv
