export DESIGN_NAME = cb_tag_inv
include $(dir $(DESIGN_CONFIG))../block.mk

# The die is sized for the 1,859 port pins rather than the cells.
export CORE_UTILIZATION = 10.5
export POST_CTS_TCL = $(HOLD_REPAIR_TCL)
