# ============================================================================
# block_top.tcl : top netlist joining the routed units
# ============================================================================
set results $::env(SKW_SYNTH_RESULTS)

# reset synchronizer as synthesis mapped it
yosys read_verilog $results/1_2_yosys.v
yosys hierarchy -top {skw_reset_sync$skw_top.u_reset_sync}
yosys rename {skw_reset_sync$skw_top.u_reset_sync} skw_reset_sync
yosys design -stash reset_sync

# The connections are read ahead of the optimization across unit boundaries,
# because the mapped top ties every unit input that the unit's synthesized
# logic leaves unused to a constant, and a routed unit may still use it.
yosys read_rtlil $results/1_1_yosys_canonicalize.rtlil
yosys hierarchy -top skw_top
foreach unit [list skw_reset_sync {*}$::env(SKW_UNITS)] {
  yosys select -assert-count 1 "skw_top/t:$unit\$*"
  yosys chtype -set $unit "skw_top/t:$unit\$*"
}
yosys select -assert-none {skw_top/t:*$*}

yosys design -copy-from reset_sync skw_reset_sync
yosys select skw_top skw_reset_sync
yosys write_verilog -noattr -selected $::env(SKW_BLOCK_TOP)
