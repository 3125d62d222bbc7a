export DESIGN_NAME = cb_mshr_k
include $(dir $(DESIGN_CONFIG))../block.mk

# The die is sized for the 5,380 port pins rather than the cells.
export CORE_UTILIZATION = 5.5
export POST_CTS_TCL = $(HOLD_REPAIR_TCL)
