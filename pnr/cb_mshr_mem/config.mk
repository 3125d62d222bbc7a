export DESIGN_NAME = cb_mshr_mem
include $(dir $(DESIGN_CONFIG))../block.mk

# The die is sized for the 3,178 port pins rather than the cells.
export CORE_UTILIZATION = 2.5
