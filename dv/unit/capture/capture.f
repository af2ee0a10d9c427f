../../../rtl/skw_pkg.sv
../../../rtl/skw_rotate.sv
../../../rtl/skw_capture.sv
../../../rtl/skw_sched.sv
../../checkers/skw_capture_checker.sv
../../checkers/skw_sched_checker.sv
../../checkers/skw_capture_bind.sv
skw_capture_tb_pkg.sv
skw_lane_model.sv
skw_capture_scoreboard.sv
skw_capture_tb.sv
