export DESIGN_NAME = cb_data_bank
export DESIGN_NICKNAME = cb_data_bank_rptr
include $(dir $(DESIGN_CONFIG))../block.mk

export CORE_UTILIZATION = 40
export POST_CTS_TCL = $(HOLD_REPAIR_TCL)
