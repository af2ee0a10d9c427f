# ============================================================================
# store.sby : store zero sum, whole updates and freeze, solver update sum
# ============================================================================
# The store groups are unbounded (k-induction of depth 2) at M = 4. The solver
# update is a bounded proof of depth 16 at M = 2, over one window latched in
# the first clock out of reset.
[tasks]
zero_sum
whole
offset_sum
gain_sum
freeze
update
cover

[options]
zero_sum: mode prove
zero_sum: depth 2
whole: mode prove
whole: depth 2
offset_sum: mode prove
offset_sum: depth 2
gain_sum: mode prove
gain_sum: depth 2
freeze: mode prove
freeze: depth 2
update: mode bmc
update: depth 16
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
zero_sum: read_slang skw_pkg.sv skw_leading_one.sv skw_split_mac.sv skw_solver.sv skw_coef_store.sv skw_store_formal.sv -G M=4 -G N=10 -G SOLVER_FEED=0 -G GROUP=0 --top skw_store_formal
whole: read_slang skw_pkg.sv skw_leading_one.sv skw_split_mac.sv skw_solver.sv skw_coef_store.sv skw_store_formal.sv -G M=4 -G N=10 -G SOLVER_FEED=0 -G GROUP=1 --top skw_store_formal
offset_sum: read_slang skw_pkg.sv skw_leading_one.sv skw_split_mac.sv skw_solver.sv skw_coef_store.sv skw_store_formal.sv -G M=4 -G N=10 -G SOLVER_FEED=0 -G GROUP=2 --top skw_store_formal
gain_sum: read_slang skw_pkg.sv skw_leading_one.sv skw_split_mac.sv skw_solver.sv skw_coef_store.sv skw_store_formal.sv -G M=4 -G N=10 -G SOLVER_FEED=0 -G GROUP=5 --top skw_store_formal
freeze: read_slang skw_pkg.sv skw_leading_one.sv skw_split_mac.sv skw_solver.sv skw_coef_store.sv skw_store_formal.sv -G M=4 -G N=10 -G SOLVER_FEED=0 -G GROUP=3 --top skw_store_formal
update: read_slang skw_pkg.sv skw_leading_one.sv skw_split_mac.sv skw_solver.sv skw_coef_store.sv skw_store_formal.sv -G M=2 -G N=10 -G SOLVER_FEED=1 -G GROUP=4 --top skw_store_formal
cover: read_slang skw_pkg.sv skw_leading_one.sv skw_split_mac.sv skw_solver.sv skw_coef_store.sv skw_store_formal.sv -G M=2 -G N=10 -G SOLVER_FEED=1 -G GROUP=4 --top skw_store_formal
prep -top skw_store_formal

[files]
../rtl/skw_pkg.sv
../rtl/skw_leading_one.sv
../rtl/skw_split_mac.sv
../rtl/skw_solver.sv
../rtl/skw_coef_store.sv
skw_store_formal.sv
