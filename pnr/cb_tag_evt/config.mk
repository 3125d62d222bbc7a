export DESIGN_NAME = cb_tag_evt
include $(dir $(DESIGN_CONFIG))../block.mk

# The die is sized for the 989 port pins rather than the cells.
export CORE_UTILIZATION = 3
export POST_CTS_TCL = $(HOLD_REPAIR_TCL)
