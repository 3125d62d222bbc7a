export DESIGN_NAME = cb_cipher_pipe
include $(dir $(DESIGN_CONFIG))../block.mk

# The die is sized for the 2,200 port pins rather than the cells.
export CORE_UTILIZATION = 10
export POST_CTS_TCL = $(HOLD_REPAIR_TCL)
