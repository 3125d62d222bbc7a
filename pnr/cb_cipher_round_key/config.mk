export DESIGN_NAME = cb_cipher_round_key
include $(dir $(DESIGN_CONFIG))../block.mk

# The die is sized for the 775 port pins rather than the cells.
export CORE_UTILIZATION = 15
export POST_CTS_TCL = $(HOLD_REPAIR_TCL)
