# ============================================================================
# report_timing.tcl : slack by path class of a floorplanned design
# ============================================================================
# Before placement the reset tree is one unbuffered net, so recovery and
# removal checks on it are not meaningful yet and only data pins are read.
define_corners SS FF
read_db $::env(SKW_ODB)
foreach corner {SS FF} {
  foreach lib [glob $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/*_${corner}_*.lib*] {
    read_liberty -corner $corner $lib
  }
}
read_sdc $::env(SKW_SDC)

set inputs [all_inputs -no_clocks]
set registers [all_registers]
set count $::env(SKW_ENDPOINTS)

# each section is one marker line and one endpoint table
puts "section setup"
report_checks -path_delay max -path_group clk -format end -group_path_count $count -corner SS
puts "section register_to_register"
report_checks -path_delay max -path_group clk -from $registers -to $registers -format end -group_path_count 1 -corner SS
puts "section input_to_register"
report_checks -path_delay max -path_group clk -from $inputs -to $registers -format end -group_path_count 1 -corner SS
puts "section register_to_output"
report_checks -path_delay max -path_group clk -from $registers -to [all_outputs] -format end -group_path_count 1 -corner SS
puts "section input_to_output"
report_checks -path_delay max -path_group clk -from $inputs -to [all_outputs] -format end -group_path_count 1 -corner SS
puts "section hold"
report_checks -path_delay min -path_group clk -format end -group_path_count 1 -corner FF
puts "section end"
