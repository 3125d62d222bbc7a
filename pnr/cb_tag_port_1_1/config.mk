export DESIGN_NAME = cb_tag_port
export DESIGN_NICKNAME = cb_tag_port_1_1
include $(dir $(DESIGN_CONFIG))../block.mk

export CORE_UTILIZATION = 40
export POST_CTS_TCL = $(HOLD_REPAIR_TCL)
