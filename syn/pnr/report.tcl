# ============================================================================
# report.tcl : routing and timing checks of a routed unit
# ============================================================================
source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [info script]] checks.tcl]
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
# Clock tree and worst paths
# ============================================================================
report_clock_and_paths {clk clk_port}

# ============================================================================
# Recovery and removal
# ============================================================================
# asynchronous pins of the flops, less those tied to a constant
lassign [async_pin_groups ""] reset_pins tied
puts "pnr async pins [llength $reset_pins] tied [llength $tied]"

report_async_checks $reset_pins
report_unconstrained
