export DESIGN_NAME = cb_data_resp
include $(dir $(DESIGN_CONFIG))../block.mk

# The die is sized for the 2,344 port pins rather than the cells.
export CORE_UTILIZATION = 3.0
export POST_CTS_TCL = $(HOLD_REPAIR_TCL)
