# ============================================================================
# config.mk : OpenROAD flow configuration for one unit
# ============================================================================
include $(dir $(lastword $(MAKEFILE_LIST)))../flow.mk

export DESIGN_NAME            = $(SKW_UNIT)
export DESIGN_NICKNAME        = $(SKW_UNIT)_m$(SKW_M)_n$(SKW_N)
export SDC_FILE               = $(SKW_PNR_DIR)/constraint.sdc

# The hold buffers of the inner ports more than double the cells of a unit
# whose port bits rival its cells, so such a unit gets a larger core, roomy
# enough that legalizing the buffers keeps the hold margin.
SKW_PORT_BOUND_UNITS          = skw_capture skw_output skw_coef_banks
export CORE_UTILIZATION       = $(if $(filter $(SKW_UNIT),$(SKW_PORT_BOUND_UNITS)),20,55)

# Hold is repaired on placement and global route estimates, which make the
# port nets slower than detailed routing does, and not after detailed routing.
# Unit outputs missed hold by up to 15 ps after routing without a margin.
export HOLD_SLACK_MARGIN      = 25

# hold repair in clock tree synthesis and after global route
export PRE_CTS_TCL            = $(SKW_PNR_DIR)/repair.tcl
export PRE_GLOBAL_ROUTE_TCL   = $(SKW_PNR_DIR)/repair.tcl
