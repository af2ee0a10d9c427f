# ============================================================================
# config.mk : OpenROAD flow configuration for one unit
# ============================================================================
include $(dir $(lastword $(MAKEFILE_LIST)))../flow.mk

export DESIGN_NAME            = $(SKW_UNIT)
export DESIGN_NICKNAME        = $(SKW_UNIT)_m$(SKW_M)_n$(SKW_N)
export SDC_FILE               = $(SKW_PNR_DIR)/constraint.sdc
