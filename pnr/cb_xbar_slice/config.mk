export DESIGN_NAME = cb_xbar_slice
include $(dir $(DESIGN_CONFIG))../block.mk

# Queue and write-data RAM tiles
export ADDITIONAL_LEFS = $(addprefix $(PLATFORM_DIR)/lef/,fakeregfile_128x64.lef fakeregfile_32x46.lef)
export ADDITIONAL_LIBS = $(addprefix $(LIB_DIR)/,fakeregfile_128x64.lib fakeregfile_32x46.lib)

# The die is sized for the 6,324 port pins rather than the cells.
export CORE_UTILIZATION = 25

# The power stripes of the 128-entry tile end 24 nm from its pins on M4, and
# the router leaves violations at those pins. The platform's wider halo left
# the fewest (681) of the five layouts tried. With the router's second seed
# the extraction of that layout also finishes, which it did not with the first.
export MACRO_PLACE_HALO = 10 10
export OR_SEED = 2
