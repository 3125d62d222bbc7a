export DESIGN_NAME = cb_rekey
include $(dir $(DESIGN_CONFIG))../block.mk

export CORE_UTILIZATION = 40
