# ============================================================================
# block.tcl : timing of skw_top assembled from the routed units
# ============================================================================
source [file join [file dirname [info script]] checks.tcl]

# timing groups from output pins in the ASAP7 libraries, which ORFS also
# suppresses
suppress_msg 1212
define_corners {*}$::env(CORNERS)
foreach scene $::env(CORNERS) {
  foreach library $::env(${scene}_LIB_FILES) {
    read_liberty -corner $scene $library
  }
}

# ============================================================================
# Netlist and parasitics
# ============================================================================
# one routed netlist and SPEF per unit
set layouts {}
foreach unit $::env(SKW_UNITS) {
  set results [glob -nocomplain -type d $::env(SKW_PNR_BUILD)/$unit/results/*/*/base]
  if {[llength $results] != 1 || ![file exists $results/6_final.v] || ![file exists $results/6_final.spef]} {
    error "block.tcl: no routed netlist and SPEF of $unit"
  }
  dict set layouts $unit $results
  read_verilog $results/6_final.v
}
read_verilog $::env(SKW_BLOCK_TOP)
link_design -no_black_boxes skw_top

# The top has no cells of its own but the reset synchronizer, and its nets
# carry no parasitics, so the clock reaches every unit's clock pin with no
# delay of the top.
foreach cell [get_cells *] {
  set unit [get_property $cell ref_name]
  puts "pnr unit $unit [get_full_name $cell]"
  if {[dict exists $layouts $unit]} {
    read_spef -path [get_full_name $cell] [dict get $layouts $unit]/6_final.spef
    dict unset layouts $unit
  }
}
if {[dict size $layouts]} {
  error "block.tcl: units not in the top: [dict keys $layouts]"
}

read_sdc $::env(SDC_FILE)
set_propagated_clock [all_clocks]

set cells 0
foreach cell [get_cells -hierarchical *] {
  if {![get_property $cell is_hierarchical]} {
    incr cells
  }
}
puts "pnr cells $cells"

# ============================================================================
# Clock tree and worst paths
# ============================================================================
report_clock_and_paths clk

# ============================================================================
# Paths between units
# ============================================================================
# unit inputs driven by another unit, less the clock and the reset
set inner_pins {}
foreach net [get_nets *] {
  if {[llength [get_pins -quiet -of_objects $net -filter "direction == output"]] == 1
      && [lsearch {clk_i rst_sync_n} [get_full_name $net]] < 0} {
    lappend inner_pins {*}[get_pins -quiet -of_objects $net -filter "direction == input"]
  }
}
puts "pnr inner pins [llength $inner_pins]"

foreach {delay scene} {max WC min BC max BC min WC} {
  puts "pnr path $delay $scene inner"
  report_checks -path_delay $delay -scenes $scene -through $inner_pins -format full -digits 1
}

# worst slack through each input bus of every unit
set buses {}
foreach pin $inner_pins {
  dict lappend buses [regsub {\[[0-9]+\]$} [get_full_name $pin] {}] $pin
}
dict for {bus pins} $buses {
  set figures {}
  foreach {delay scene} {max WC min BC max BC min WC} {
    set ends [find_timing_paths -path_delay $delay -scenes $scene -through $pins]
    if {[llength $ends]} {
      lappend figures [format %.1f [get_property [lindex $ends 0] slack]]
    } else {
      lappend figures none
    }
  }
  puts "pnr inner bus $bus [llength $pins] [join $figures { }]"
}

# ============================================================================
# Recovery and removal
# ============================================================================
# Asynchronous pins of the flops, less those tied to a constant and those of
# the reset synchronizer, which the block constraints leave untimed from
# rst_ni on purpose.
set synchronizer [get_full_name [get_cells -filter "ref_name == skw_reset_sync" *]]
lassign [async_pin_groups $synchronizer/*] reset_pins tied synchronizer_pins
puts "pnr async pins [llength $reset_pins] tied [llength $tied] synchronizer [llength $synchronizer_pins]"

report_async_checks $reset_pins
report_unconstrained
