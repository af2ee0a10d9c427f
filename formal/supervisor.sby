# ============================================================================
# supervisor.sby : snapshot guard and precision watch proof at M = 2
# ============================================================================
# The proof is unbounded (k-induction of depth 4) at M = 2, N = 10.
# Decisions lie at least 9 clocks apart, so the guard limit is reached only
# near step 82. The cover runs on Yices, because Bitwuzla did not get there
# within the time limit.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 100

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang skw_pkg.sv skw_leading_one.sv skw_supervisor.sv skw_supervisor_formal.sv -G M=2 -G N=10 --top skw_supervisor_formal
prep -top skw_supervisor_formal

[files]
../rtl/skw_pkg.sv
../rtl/skw_leading_one.sv
../rtl/skw_supervisor.sv
skw_supervisor_formal.sv
