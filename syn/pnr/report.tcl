# ============================================================================
# report.tcl : routing and timing checks of a routed unit
# ============================================================================
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

# ============================================================================
# Cells and nets
# ============================================================================
set block [ord::get_db_block]

# cells without fill and tap cells
set cells 0
foreach inst [$block getInsts] {
  if {[lsearch {CORE_SPACER CORE_WELLTAP ENDCAP} [[$inst getMaster] getType]] < 0} {
    incr cells
  }
}

# signal nets with two or more pins
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] == "NULL"} {
    incr unrouted
  }
}

puts "pnr cells $cells"
puts "pnr nets $nets unrouted $unrouted routed_check [design_is_routed]"

# ============================================================================
# Clock tree
# ============================================================================
# insertion delay, to compare with the port clock latency
foreach scene {WC BC} {
  puts "pnr clock latency $scene"
  report_clock_latency -clocks clk -scenes $scene -digits 1
}

# ============================================================================
# Worst paths
# ============================================================================
# setup and hold at both corners
foreach {delay scene} {max WC min BC max BC min WC} {
  puts "pnr path $delay $scene"
  report_checks -path_delay $delay -scenes $scene -format full -digits 1
}

puts "pnr path max WC registers"
report_checks -path_delay max -scenes WC -from [all_registers] -to [all_registers] -format full -digits 1

# ports without a delay and endpoints without a check
puts "pnr unconstrained"
check_setup -verbose -unconstrained_endpoints -no_input_delay -no_output_delay -no_clock
puts "pnr end"
