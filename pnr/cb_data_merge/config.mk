export DESIGN_NAME = cb_data_merge
include $(dir $(DESIGN_CONFIG))../block.mk

# The die is sized for the 2,610 port pins rather than the cells.
export CORE_UTILIZATION = 4
export POST_CTS_TCL = $(HOLD_REPAIR_TCL)
