export DESIGN_NAME = cb_mem
include $(dir $(DESIGN_CONFIG))../block.mk

# The die is sized for the 4,244 port pins rather than the cells.
export CORE_UTILIZATION = 12

# The flow's hold repair stopped at its buffer limit with the fast corner
# 4.8 ps short on the AXI request outputs, so it runs again with more room.
export POST_CTS_TCL = $(HOLD_REPAIR_TCL)
