# ============================================================================
# report_timing.tcl : clock-group slack of a floorplanned design
# ============================================================================
# Before placement the reset tree is one unbuffered net, so recovery and
# removal checks on it are not meaningful yet and only the clk group is read.
define_corners SS FF
read_db $::env(SKW_ODB)
foreach corner {SS FF} {
  foreach lib [glob $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/*_${corner}_*.lib*] {
    read_liberty -corner $corner $lib
  }
}
read_sdc $::env(SKW_SDC)
report_checks -path_delay max -path_group clk -format end -group_path_count 1 -corner SS
report_checks -path_delay max -path_group clk -from [all_registers] -to [all_registers] -format end \
  -group_path_count 1 -corner SS
report_checks -path_delay min -path_group clk -format end -group_path_count 1 -corner FF
