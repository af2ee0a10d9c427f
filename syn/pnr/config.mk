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

# Hold is repaired on placement and global route estimates and not after
# detailed routing, and the long hold buffer chains of the ports lost up to
# 33 ps of hold slack between the repair and the routed design.
export HOLD_SLACK_MARGIN      = 50

# hold repair in clock tree synthesis and after global route
export PRE_CTS_TCL            = $(SKW_PNR_DIR)/repair.tcl
export PRE_GLOBAL_ROUTE_TCL   = $(SKW_PNR_DIR)/repair.tcl
