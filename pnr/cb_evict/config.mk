export DESIGN_NAME = cb_evict
include $(dir $(DESIGN_CONFIG))../block.mk

# The die is sized for the 2,361 port pins rather than the cells.
export CORE_UTILIZATION = 4
