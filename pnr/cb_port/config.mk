export DESIGN_NAME = cb_port
include $(dir $(DESIGN_CONFIG))../block.mk

# Reorder-buffer data RAM tiles
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeregfile_64x64.lib

export CORE_UTILIZATION = 40
