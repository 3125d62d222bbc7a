export DESIGN_NAME = cb_cipher_stream
include $(dir $(DESIGN_CONFIG))../block.mk

export CORE_UTILIZATION = 40
export POST_CTS_TCL = $(HOLD_REPAIR_TCL)
