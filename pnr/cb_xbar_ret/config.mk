export DESIGN_NAME = cb_xbar_ret
include $(dir $(DESIGN_CONFIG))../block.mk

# Return-queue RAM tiles
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeregfile_32x46.lib

export CORE_UTILIZATION = 40
