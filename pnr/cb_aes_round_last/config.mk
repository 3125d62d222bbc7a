export DESIGN_NAME = cb_aes_round
export DESIGN_NICKNAME = cb_aes_round_last
include $(dir $(DESIGN_CONFIG))../block.mk

export CORE_UTILIZATION = 40
export POST_CTS_TCL = $(HOLD_REPAIR_TCL)
