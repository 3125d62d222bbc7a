export DESIGN_NAME = cb_tag_probe
include $(dir $(DESIGN_CONFIG))../block.mk

# The die is sized for the 3,805 port pins rather than the cells.
export CORE_UTILIZATION = 1.2
export POST_CTS_TCL = $(HOLD_REPAIR_TCL)
