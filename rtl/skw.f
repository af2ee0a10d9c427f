# ============================================================================
# skw.f : design sources in compile order
# ============================================================================
rtl/skw_pkg.sv
rtl/skw_filter_pkg.sv
rtl/skw_reset_sync.sv
rtl/skw_rotate.sv
rtl/skw_coef_rotate.sv
rtl/skw_csa_tree.sv
rtl/skw_csa_fir.sv
rtl/skw_csa_mult.sv
rtl/skw_carry_add.sv
rtl/skw_fir_sum.sv
rtl/skw_frame_delay.sv
rtl/skw_sample_window.sv
rtl/skw_product_subtract.sv
rtl/skw_leading_one.sv
rtl/skw_capture.sv
rtl/skw_sched.sv
rtl/skw_og_stats.sv
rtl/skw_og_loop.sv
rtl/skw_og_cal.sv
rtl/skw_coarse_corr.sv
rtl/skw_fine_corr.sv
rtl/skw_output.sv
rtl/skw_regfile_counters.sv
rtl/skw_regfile_decode.sv
rtl/skw_regfile.sv
rtl/skw_mitchell_mult.sv
rtl/skw_corr_bank.sv
rtl/skw_split_mac.sv
rtl/skw_solver.sv
rtl/skw_supervisor.sv
rtl/skw_coef_store.sv
rtl/skw_coef_banks.sv
rtl/skw_top.sv
