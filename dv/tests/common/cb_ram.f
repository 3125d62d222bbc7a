rtl/common/cb_ram_sp.sv
rtl/common/cb_ram_1r1w.sv
dv/tests/common/ram_sp_check.sv
dv/tests/common/ram_1r1w_check.sv
dv/tests/common/tb_cb_ram.sv
