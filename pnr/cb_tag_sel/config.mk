export DESIGN_NAME = cb_tag_sel
include $(dir $(DESIGN_CONFIG))../block.mk

# The die is sized for the 889 port pins rather than the cells.
export CORE_UTILIZATION = 23
export POST_CTS_TCL = $(HOLD_REPAIR_TCL)
