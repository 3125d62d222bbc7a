export DESIGN_NAME = cb_mshr_part
include $(dir $(DESIGN_CONFIG))../block.mk

# The die is sized for the 1,843 port pins rather than the cells.
export CORE_UTILIZATION = 11
export POST_CTS_TCL = $(HOLD_REPAIR_TCL)
