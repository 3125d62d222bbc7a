export DESIGN_NAME = cb_maint
include $(dir $(DESIGN_CONFIG))../block.mk

# The die is sized for the 2,932 port pins rather than the cells.
export CORE_UTILIZATION = 1.5
