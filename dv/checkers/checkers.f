# ============================================================================
# checkers.f : bound checker modules for simulation builds
# ============================================================================
dv/checkers/skw_capture_checker.sv
dv/checkers/skw_sched_checker.sv
dv/checkers/skw_capture_bind.sv
dv/checkers/skw_datapath_checker.sv
dv/checkers/skw_regfile_checker.sv
dv/checkers/skw_et_status_checker.sv
dv/checkers/skw_store_checker.sv
dv/checkers/skw_corr_checker.sv
dv/checkers/skw_solver_checker.sv
dv/checkers/skw_og_checker.sv
dv/checkers/skw_og_bind.sv
dv/checkers/skw_supervisor_checker.sv
dv/checkers/skw_cover.sv
