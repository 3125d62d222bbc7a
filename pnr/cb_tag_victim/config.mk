export DESIGN_NAME = cb_tag_victim
include $(dir $(DESIGN_CONFIG))../block.mk

# The die is sized for the 2,793 port pins rather than the cells.
export CORE_UTILIZATION = 1.8
export POST_CTS_TCL = $(HOLD_REPAIR_TCL)
