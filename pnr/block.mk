export PLATFORM = asap7
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export SDC_FILE = $(abspath $(dir $(DESIGN_CONFIG))../block.sdc)

# The RAM tiles have an abstract view only.
export GDS_ALLOW_EMPTY = fake.*

# Slow corner for optimization, and both corners for sign-off. The RAM tiles
# have one Liberty view, which serves both.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The RAM tiles are small, so a narrow halo keeps their pins close to the logic.
export MACRO_PLACE_HALO = 4 4

export PLACE_DENSITY ?= 0.60
export HOLD_SLACK_MARGIN ?= 20

# A block whose inputs reach many registers directly can take more hold
# buffers than the flow's repair allows, and then misses hold at the fast
# corner by a few picoseconds. Such a block sets POST_CTS_TCL to this script.
HOLD_REPAIR_TCL = $(abspath $(dir $(DESIGN_CONFIG))../hold_repair.tcl)

# A block with ports wired straight through sets POST_GLOBAL_PLACE_TCL to this
# script, because the flow removes the buffers of such nets before placement.
FEEDTHROUGH_BUFFERS_TCL = $(abspath $(dir $(DESIGN_CONFIG))../feedthrough_buffers.tcl)
