export PLATFORM = asap7
export DESIGN_NAME = cb_port
export DESIGN_NICKNAME = cb_port

export SDC_FILE = $(abspath $(dir $(DESIGN_CONFIG))../../syn/cb_top.sdc)

# Reorder-buffer data RAM tiles
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeregfile_64x64.lib
# The RAM tiles have an abstract view only.
export GDS_ALLOW_EMPTY = fake.*

# Slow corner for optimization, and both corners for sign-off. The RAM tiles
# have one Liberty view, which serves both.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export HOLD_SLACK_MARGIN = 20
