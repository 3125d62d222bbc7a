# CLOCK
# Times are in picoseconds, the unit of the ASAP7 cell libraries. A unit of
# logic alone has no clock port and is timed port to port on a virtual clock.
set clock_period 2500
if {[llength [get_ports -quiet clk_i]]} {
  create_clock -name clk -period $clock_period [get_ports clk_i]
} else {
  create_clock -name clk -period $clock_period
}
set_clock_uncertainty 50 [get_clocks clk]

# PORTS
# Every port of a unit meets a register of its neighbour, so a fifth of the
# period is left on each side for the wire and that register, as in synthesis.
# The earliest change at an input is the clock-to-Q of the neighbour's register
# at the fast corner with no wire, and an output must hold for the hold time
# and skew of the register it feeds. The reset comes from the block's reset
# synchronizer, so its release is timed like any other input.
set port_delay_max [expr {$clock_period / 5}]
set input_delay_min 50
set output_delay_min -25
set timed_inputs [delete_from_list [all_inputs] [get_ports -quiet clk_i]]

# The neighbour's register hangs on the same clock tree as the unit's own
# registers, so the port delays are taken from the clock pin of one of them.
# Taken from the clock port, every input would have to be padded by the
# whole insertion delay of the tree to meet hold.
set reference {}
set clock_pins [all_registers -edge_triggered -clock_pins]
if {[llength $clock_pins]} {
  set reference [list -reference_pin [lindex $clock_pins 0]]
}
set_input_delay -max $port_delay_max -clock clk {*}$reference $timed_inputs
set_input_delay -min $input_delay_min -clock clk {*}$reference $timed_inputs
set_output_delay -max $port_delay_max -clock clk {*}$reference [all_outputs]
set_output_delay -min $output_delay_min -clock clk {*}$reference [all_outputs]

# LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $timed_inputs
set_load 3 [all_outputs]
