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
# An output must hold its value for port_hold after the clock, and an input is
# taken to change no earlier, so the hold of a path between two blocks is
# split between the two layouts with nothing left over. The figure is below
# the fastest clock-to-Q of the flops at the fast corner (32 ps at small
# loads). The reset comes from a register on the same clock, so its release
# is timed at the block's reset stage like any other input.
set port_delay_max [expr {$clock_period / 5}]
set port_hold 25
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
set_input_delay -min $port_hold -clock clk {*}$reference $timed_inputs
set_output_delay -max $port_delay_max -clock clk {*}$reference [all_outputs]
set_output_delay -min [expr {-$port_hold}] -clock clk {*}$reference [all_outputs]

# LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $timed_inputs
set_load 3 [all_outputs]
