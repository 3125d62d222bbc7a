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

# The flow's hold repair stops at its buffer limit on blocks whose inputs
# reach many registers directly, and then leaves hold missed at the fast
# corner. Every block therefore repairs hold again after the clock tree with
# this script, whose limit is higher.
HOLD_REPAIR_TCL = $(abspath $(dir $(DESIGN_CONFIG))../hold_repair.tcl)
export POST_CTS_TCL ?= $(HOLD_REPAIR_TCL)

# A block with ports wired straight through sets POST_GLOBAL_PLACE_TCL to this
# script, because the flow removes the buffers of such nets before placement.
FEEDTHROUGH_BUFFERS_TCL = $(abspath $(dir $(DESIGN_CONFIG))../feedthrough_buffers.tcl)
