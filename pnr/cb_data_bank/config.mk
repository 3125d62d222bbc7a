export DESIGN_NAME = cb_data_bank
include $(dir $(DESIGN_CONFIG))../block.mk

# Line RAM tiles
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_128x64.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeram7_128x64.lib

export CORE_UTILIZATION = 40
export POST_CTS_TCL = $(HOLD_REPAIR_TCL)
