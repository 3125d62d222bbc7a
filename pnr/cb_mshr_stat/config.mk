export DESIGN_NAME = cb_mshr_stat
include $(dir $(DESIGN_CONFIG))../block.mk

# The die is sized for the 2,519 port pins rather than the cells.
export CORE_UTILIZATION = 1.7
export POST_CTS_TCL = $(HOLD_REPAIR_TCL)
