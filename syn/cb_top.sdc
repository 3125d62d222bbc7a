# CLOCK
# Times are in picoseconds, the unit of the ASAP7 cell libraries.
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# PORTS
# Every bus port of the block is registered on the far side, so a fifth of
# the period is left for the wire and the neighbour's flop on each side.
set port_delay [expr {$clock_period / 5}]
set timed_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay $port_delay -clock clk $timed_inputs
set_output_delay $port_delay -clock clk [all_outputs]

# A unit is synthesized on its own and joined to its neighbours port to port,
# so its inputs are driven by a small buffer and its outputs carry a few gate
# loads (fF). A unit then buffers its own wide input nets.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $timed_inputs
set_load 3 [all_outputs]

# EXCEPTIONS
# The reset input is asserted asynchronously and only its release is
# synchronized inside the block, so no path from the pin itself is timed.
set_false_path -from [get_ports rst_ni]

# The synchronized reset reaches every register of the block on one net, which
# synthesis leaves unbuffered for layout to build as a tree. Timing through
# the synchronizer is therefore cut here, because that net alone would take
# milliseconds. A layout run must time recovery and removal without this line.
set_disable_timing [get_cells u_rst_sync.*]
