# ============================================================================
# flow.mk : ASAP7 flow settings shared by synthesis and layout
# ============================================================================
export PLATFORM               = asap7

export VERILOG_FILES          = $(SKW_RTL_FILES)

# A unit ignores the parameters it does not have. THIRD_ORDER is given as the
# top derives it, because a unit laid out alone has no top to pass it down.
SKW_THIRD_ORDER              ?= $(if $(filter 14,$(SKW_N)),1,0)
export VERILOG_TOP_PARAMS     = M $(SKW_M) N $(SKW_N) THIRD_ORDER $(SKW_THIRD_ORDER)

export SYNTH_HDL_FRONTEND     = slang
export SYNTH_ARGS             = -noabc
export ADDER_MAP_FILE         =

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
