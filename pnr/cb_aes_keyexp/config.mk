export DESIGN_NAME = cb_aes_keyexp
include $(dir $(DESIGN_CONFIG))../block.mk

export CORE_UTILIZATION = 40
