export DESIGN_NAME = cb_mshr_buf
include $(dir $(DESIGN_CONFIG))../block.mk

# Buffer RAM tiles
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeregfile_32x46.lib

export CORE_UTILIZATION = 40
export POST_CTS_TCL = $(HOLD_REPAIR_TCL)
