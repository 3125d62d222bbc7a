export DESIGN_NAME = cb_data_inval
include $(dir $(DESIGN_CONFIG))../block.mk

# The die is sized for the 5,578 port pins rather than the cells.
export CORE_UTILIZATION = 1.1
export POST_CTS_TCL = $(HOLD_REPAIR_TCL)
