# ============================================================================
# config.mk : OpenROAD flow configuration for ASAP7
# ============================================================================
include $(dir $(lastword $(MAKEFILE_LIST)))flow.mk

export DESIGN_NAME            = skw_top
export DESIGN_NICKNAME        = skw_top_m$(SKW_M)_n$(SKW_N)
export SDC_FILE               = $(SKW_SYN_DIR)/constraint.sdc

# each unit stays a module, so the statistic gives its cells
export SYNTH_CANONICALIZE_TCL = $(SKW_SYN_DIR)/keep_units.tcl
export SYNTH_OPT_HIER         = 1
