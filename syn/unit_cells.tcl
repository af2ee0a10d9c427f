# ============================================================================
# unit_cells.tcl : generic cell count of each unit synthesized alone
# ============================================================================
set units {
  skw_capture       {M N}
  skw_sched         {M}
  skw_og_cal        {M N}
  skw_coarse_corr   {M N}
  skw_fine_corr     {M N}
  skw_output        {M N}
  skw_corr_bank     {M N}
  skw_solver        {M N}
  skw_supervisor    {M N}
  skw_coef_store    {M}
  skw_coef_banks    {M}
  skw_regfile       {M N}
}
set report [open $::env(SKW_STAT) w]
foreach {unit parameters} $units {
  set overrides {}
  foreach name $parameters {
    lappend overrides -G $name=$::env(SKW_$name)
  }
  yosys design -reset
  yosys read_slang -f $::env(SKW_RTL_LIST) --top $unit {*}$overrides
  yosys synth -top $unit -flatten
  yosys tee -q -o $::env(SKW_STAT).$unit stat
  set text [read [open $::env(SKW_STAT).$unit]]
  regexp {(\d+) +cells} $text -> cells
  puts $report [format "%-18s %8d" $unit $cells]
  flush $report
}
close $report
