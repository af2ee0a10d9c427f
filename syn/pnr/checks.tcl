# ============================================================================
# checks.tcl : checks shared by the unit and block reports
# ============================================================================

# Asynchronous pins of the flops as three lists: those to check, those tied to
# a constant and those whose full name matches the skip pattern.
proc async_pin_groups {skip} {
  set checked {}
  set tied {}
  set skipped {}
  foreach pin [all_registers -async_pins] {
    set drivers [get_pins -quiet -of_objects [get_nets -of_objects $pin] -filter "direction == output"]
    if {[llength $drivers] == 1 && [string match TIE* [get_property [get_cells -of_objects $drivers] ref_name]]} {
      lappend tied [get_full_name $pin]
    } elseif {$skip ne "" && [string match $skip [get_full_name $pin]]} {
      lappend skipped [get_full_name $pin]
    } else {
      lappend checked [get_full_name $pin]
    }
  }
  return [list $checked $tied $skipped]
}

# recovery at max and removal at min, each with the pins it does not reach
proc report_async_checks {reset_pins} {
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
}

# ports without a delay and endpoints without a check
proc report_unconstrained {} {
  puts "pnr unconstrained"
  check_setup -verbose -unconstrained_endpoints -no_input_delay -no_output_delay -no_clock
  puts "pnr end"
}

# insertion delay per corner, then setup and hold at both corners on the data
# pins of the given path groups
proc report_clock_and_paths {groups} {
  foreach scene {WC BC} {
    puts "pnr clock latency $scene"
    report_clock_latency -clocks clk -scenes $scene -digits 1
  }
  foreach {delay scene} {max WC min BC max BC min WC} {
    puts "pnr path $delay $scene"
    report_checks -path_delay $delay -scenes $scene -path_group $groups -format full -digits 1
  }
  puts "pnr path max WC registers"
  report_checks -path_delay max -scenes WC -path_group $groups -from [all_registers] -to [all_registers] \
    -format full -digits 1
}
