export DESIGN_NAME = cb_tag_port
include $(dir $(DESIGN_CONFIG))../block.mk

# The die is sized for the hold buffers of the write code, which passes
# through to wdata_o behind one gate. At 40% the rows were full before hold
# was met.
export CORE_UTILIZATION = 10
export POST_CTS_TCL = $(HOLD_REPAIR_TCL)
