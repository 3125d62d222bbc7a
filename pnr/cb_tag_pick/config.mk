export DESIGN_NAME = cb_tag_pick
include $(dir $(DESIGN_CONFIG))../block.mk

# The die is sized for the 4,236 port pins rather than the cells.
export CORE_UTILIZATION = 9.5
export POST_CTS_TCL = $(HOLD_REPAIR_TCL)
