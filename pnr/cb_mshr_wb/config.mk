export DESIGN_NAME = cb_mshr_wb
include $(dir $(DESIGN_CONFIG))../block.mk

export CORE_UTILIZATION = 40
