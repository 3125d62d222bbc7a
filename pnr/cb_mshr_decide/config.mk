export DESIGN_NAME = cb_mshr_decide
include $(dir $(DESIGN_CONFIG))../block.mk

# The die is sized for the 3,000 port pins rather than the cells.
export CORE_UTILIZATION = 1.3
