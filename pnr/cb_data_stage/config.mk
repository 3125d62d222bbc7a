export DESIGN_NAME = cb_data_stage
include $(dir $(DESIGN_CONFIG))../block.mk

# The die is sized for the 5,647 port pins rather than the cells.
export CORE_UTILIZATION = 6.4
export POST_CTS_TCL = $(HOLD_REPAIR_TCL)
