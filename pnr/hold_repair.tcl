estimate_parasitics -placement

# Blocks whose inputs reach many registers directly need more hold buffers
# than the flow's repair allows by default (a fifth of the cells). A block
# with few cells and many such inputs sets HOLD_BUFFER_PERCENT higher. The
# limit only warns, because the sign-off figures decide whether hold is met.
set buffer_percent 60
if {[info exists ::env(HOLD_BUFFER_PERCENT)]} {
  set buffer_percent $::env(HOLD_BUFFER_PERCENT)
}
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent $buffer_percent \
  -warn_on_max_buffer_count

detailed_placement
check_placement -verbose
