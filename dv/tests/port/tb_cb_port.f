rtl/cb_pkg.sv
rtl/common/cb_rst_stage.sv
rtl/common/cb_fifo.sv
rtl/common/cb_rr_arb.sv
rtl/common/cb_ram_1r1w_macro.sv
rtl/common/cb_ram_1r1w.sv
rtl/cb_port_order.sv
rtl/cb_port_rob.sv
rtl/cb_port_wtrack.sv
rtl/cb_port.sv
dv/tests/port/tb_cb_port.sv
