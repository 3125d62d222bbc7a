estimate_parasitics -placement

# Blocks whose inputs reach many registers directly need more hold buffers
# than the flow's repair allows by default (a fifth of the cells).
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60

detailed_placement
check_placement -verbose
