estimate_parasitics -placement

# Blocks whose inputs reach many registers directly need more hold buffers
# than the flow's repair allows by default (a fifth of the cells). A block
# with few cells and many such inputs sets HOLD_BUFFER_PERCENT higher. The
# limit only warns, because the sign-off figures decide whether hold is met.
set buffer_percent 60
if {[info exists ::env(HOLD_BUFFER_PERCENT)]} {
  set buffer_percent $::env(HOLD_BUFFER_PERCENT)
}
# A block with more such paths than one repair's buffer cap covers sets
# HOLD_REPAIR_ROUNDS, and each round may add buffers up to the cap again.
set rounds 1
if {[info exists ::env(HOLD_REPAIR_ROUNDS)]} {
  set rounds $::env(HOLD_REPAIR_ROUNDS)
}
for {set round 0} {$round < $rounds} {incr round} {
  repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent $buffer_percent \
    -warn_on_max_buffer_count
  if {[worst_slack -min] >= $::env(HOLD_SLACK_MARGIN)} {
    break
  }
}

detailed_placement
check_placement -verbose
