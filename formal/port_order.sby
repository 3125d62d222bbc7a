[tasks]
goals

[options]
vcd_sim on
mode bmc
depth 12

[engines]
# -a solves every output, and -x keeps the counterexample of each, without
# which the engine's write_cex -a crashes.
abc bmc3 -a -x

[script]
read_slang cb_pkg_line8.sv cb_secded_enc.sv cb_secded_dec.sv cb_rst_stage.sv cb_fifo.sv cb_rr_arb.sv cb_ram_1r1w.sv cb_port_order.sv cb_port_rob.sv cb_port_wtrack.sv cb_port.sv cb_xbar_ret.sv unit_reset.sv reach_goals.sv port_order_check.sv port_order.sv --top port_order -G Reach=4
prep -top port_order
async2sync

[files]
rtl/cb_pkg_line8.sv
rtl/cb_secded_enc.sv
rtl/cb_secded_dec.sv
rtl/cb_rst_stage.sv
rtl/cb_fifo.sv
rtl/cb_rr_arb.sv
rtl/cb_ram_1r1w.sv
rtl/cb_port_order.sv
rtl/cb_port_rob.sv
rtl/cb_port_wtrack.sv
rtl/cb_port.sv
rtl/cb_xbar_ret.sv
harness/unit_reset.sv
harness/reach_goals.sv
harness/port_order_check.sv
harness/port_order.sv
