export DESIGN_NAME = cb_slice_evt
include $(dir $(DESIGN_CONFIG))../block.mk

# The die is sized for the 890 port pins rather than the cells.
export CORE_UTILIZATION = 7
export POST_CTS_TCL = $(HOLD_REPAIR_TCL)
# It has no registers, and its 416 cells take several hundred hold buffers
# on the paths from its inputs to its outputs, more than one repair adds.
export HOLD_BUFFER_PERCENT = 100
export HOLD_REPAIR_ROUNDS = 4
# Several status outputs are its inputs wired through.
export POST_GLOBAL_PLACE_TCL = $(FEEDTHROUGH_BUFFERS_TCL)
