export DESIGN_NAME = cb_tag_decode
include $(dir $(DESIGN_CONFIG))../block.mk

# The die is sized for the 5,962 port pins rather than the cells.
export CORE_UTILIZATION = 18
export POST_CTS_TCL = $(HOLD_REPAIR_TCL)
