dv/tb/cb_tb_if.sv
dv/tb/cb_tb_pkg.sv
dv/tb/cb_tb_ram_tap.sv
dv/tb/cb_tb_top.sv
