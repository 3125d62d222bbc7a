export DESIGN_NAME = cb_data_access
include $(dir $(DESIGN_CONFIG))../block.mk

# The die is sized for the 5,052 port pins rather than the cells.
export CORE_UTILIZATION = 0.65
export POST_CTS_TCL = $(HOLD_REPAIR_TCL)
