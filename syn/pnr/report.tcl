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
# setup and hold at both corners, on the data pins of the two clocks
foreach {delay scene} {max WC min BC max BC min WC} {
  puts "pnr path $delay $scene"
  report_checks -path_delay $delay -scenes $scene -path_group {clk clk_port} -format full -digits 1
}

puts "pnr path max WC registers"
report_checks -path_delay max -scenes WC -from [all_registers] -to [all_registers] -format full -digits 1

# ============================================================================
# Recovery and removal
# ============================================================================
# asynchronous pins of the flops, less those tied to a constant
set reset_pins {}
set tied 0
foreach pin [all_registers -async_pins] {
  set drivers [get_pins -quiet -of_objects [get_nets -of_objects $pin] -filter "direction == output"]
  if {[llength $drivers] == 1 && [string match TIE* [get_property [get_cells -of_objects $drivers] ref_name]]} {
    incr tied
  } else {
    lappend reset_pins [get_full_name $pin]
  }
}
puts "pnr async pins [llength $reset_pins] tied $tied"

# recovery at max and removal at min, each with the pins it does not reach
foreach {delay scene} {max WC min BC max BC min WC} {
  set checked {}
  foreach end [find_timing_paths -path_delay $delay -scenes $scene -path_group asynchronous \
                 -group_path_count 1000000 -endpoint_path_count 1] {
    dict set checked [get_full_name [get_property $end endpoint]] 1
  }
  set untimed {}
  foreach pin $reset_pins {
    if {![dict exists $checked $pin]} {
      lappend untimed $pin
    }
  }
  puts "pnr async $delay $scene checked [dict size $checked] untimed [llength $untimed]"
  foreach pin [lrange $untimed 0 5] {
    puts "  $pin"
  }
  puts "pnr path $delay $scene async"
  report_checks -path_delay $delay -scenes $scene -path_group asynchronous -format full -digits 1
}

# ports without a delay and endpoints without a check
puts "pnr unconstrained"
check_setup -verbose -unconstrained_endpoints -no_input_delay -no_output_delay -no_clock
puts "pnr end"
