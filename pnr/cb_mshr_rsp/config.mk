export DESIGN_NAME = cb_mshr_rsp
include $(dir $(DESIGN_CONFIG))../block.mk

# The die is sized for the 2,742 port pins rather than the cells.
export CORE_UTILIZATION = 7
