export DESIGN_NAME = cb_data_read
include $(dir $(DESIGN_CONFIG))../block.mk

# The die is sized for the 5,333 port pins rather than the cells.
export CORE_UTILIZATION = 3.8
export POST_CTS_TCL = $(HOLD_REPAIR_TCL)
