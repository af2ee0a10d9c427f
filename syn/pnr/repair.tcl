# ============================================================================
# repair.tcl : hold buffer limit of the unit timing repair
# ============================================================================
# Every inner port of a unit needs hold delay for the spread of the insertion
# delay envelope, so the hold buffers follow the port bits, not the cells. The
# stock limit of 20% of the instances stops hold repair in the small units
# with wide ports, so repair may add up to as many buffers as there are
# instances.
set ::hold_buffer_percent 100

rename ::repair_timing_helper ::repair_timing_stock
proc ::repair_timing_helper { args } {
  ::repair_timing_stock -max_buffer_percent $::hold_buffer_percent {*}$args
}
