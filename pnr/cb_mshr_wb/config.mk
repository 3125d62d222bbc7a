export DESIGN_NAME = cb_mshr_wb
include $(dir $(DESIGN_CONFIG))../block.mk

export CORE_UTILIZATION = 40

# The fast corner missed hold by 4.7 ps after the flow's own repair, so hold
# is repaired again with more room for buffers.
export POST_CTS_TCL = $(HOLD_REPAIR_TCL)
