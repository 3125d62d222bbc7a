export DESIGN_NAME = cb_mem
include $(dir $(DESIGN_CONFIG))../block.mk

# The die is sized for the 4,244 port pins rather than the cells.
export CORE_UTILIZATION = 12
