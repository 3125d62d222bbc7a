export DESIGN_NAME = cb_mshr_entry
include $(dir $(DESIGN_CONFIG))../block.mk

# The die is sized for the 5,077 port pins rather than the cells.
export CORE_UTILIZATION = 11
