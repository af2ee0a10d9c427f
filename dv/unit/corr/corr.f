# ============================================================================
# corr.f : correlator unit testbench sources
# ============================================================================
../../../rtl/skw_pkg.sv
../../tb/skw_tb_report_pkg.sv
../../../rtl/skw_rotate.sv
../../../rtl/skw_mitchell_mult.sv
../../../rtl/skw_corr_bank.sv
../../checkers/skw_corr_checker.sv
skw_corr_tb.sv
