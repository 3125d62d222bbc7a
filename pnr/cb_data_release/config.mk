export DESIGN_NAME = cb_data_release
include $(dir $(DESIGN_CONFIG))../block.mk

# The die is sized for the 2,400 port pins rather than the cells.
export CORE_UTILIZATION = 1.2
export POST_CTS_TCL = $(HOLD_REPAIR_TCL)
