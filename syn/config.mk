# ============================================================================
# config.mk : OpenROAD flow configuration for ASAP7
# ============================================================================
export PLATFORM               = asap7
export DESIGN_NAME            = skw_top
export DESIGN_NICKNAME        = skw_top_m$(SKW_M)_n$(SKW_N)

export VERILOG_FILES          = $(SKW_RTL_FILES)
export VERILOG_TOP_PARAMS     = M $(SKW_M) N $(SKW_N)
export SDC_FILE               = $(SKW_SYN_DIR)/constraint.sdc

export SYNTH_HDL_FRONTEND     = slang
export SYNTH_ARGS             = -noabc
export ADDER_MAP_FILE         =

# each unit stays a module, so the statistic gives its cells
export SYNTH_CANONICALIZE_TCL = $(SKW_SYN_DIR)/keep_units.tcl
export SYNTH_OPT_HIER         = 1

export CORNER                 = WC
export CORNERS                = WC BC
export WC_LIB_FILES           = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES           = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO       = 2 2
export GDS_ALLOW_EMPTY        = fake.*

export CORE_UTILIZATION       = 55
export CORE_ASPECT_RATIO      = 1
export CORE_MARGIN            = 2
export PLACE_DENSITY          = 0.60
