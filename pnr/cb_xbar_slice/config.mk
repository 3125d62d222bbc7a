export DESIGN_NAME = cb_xbar_slice
include $(dir $(DESIGN_CONFIG))../block.mk

# Queue and write-data RAM tiles
export ADDITIONAL_LEFS = $(addprefix $(PLATFORM_DIR)/lef/,fakeregfile_64x64.lef fakeregfile_32x46.lef)
export ADDITIONAL_LIBS = $(addprefix $(LIB_DIR)/,fakeregfile_64x64.lib fakeregfile_32x46.lib)

# The die is sized for the port pins rather than the cells, and for the hold
# buffers of the inputs that go straight to the RAM tiles, whose wires left
# the column of tiles at the die's edge too crowded to route at 25%.
export CORE_UTILIZATION = 20
