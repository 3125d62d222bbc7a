export DESIGN_NAME = cb_slice_ctl
include $(dir $(DESIGN_CONFIG))../block.mk

# The die is sized for the 5,179 port pins rather than the cells.
export CORE_UTILIZATION = 1.1
export POST_CTS_TCL = $(HOLD_REPAIR_TCL)
