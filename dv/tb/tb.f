# ============================================================================
# tb.f : top-level testbench file list
# ============================================================================
dv/tb/skw_tb_report_pkg.sv
dv/tb/skw_tb_pkg.sv
dv/tb/skw_array_pkg.sv
dv/tb/skw_axis_checker.sv
dv/tb/skw_apb_checker.sv
dv/tb/skw_tb.sv
