# ============================================================================
# elab.tcl : whole-design elaboration and structural checks
# ============================================================================
yosys read_slang -f $::env(SKW_RTL_LIST) --top skw_top -G M=$::env(SKW_M) -G N=$::env(SKW_N)
yosys hierarchy -check -top skw_top
yosys proc
yosys flatten
yosys opt_clean

# any latch is unintended in this design
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# loops, undriven and multiply driven nets
yosys check -assert
