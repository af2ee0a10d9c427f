# ============================================================================
# sched.sby : unbounded timeline, skip schedule and bank proof at M = 4
# ============================================================================
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 64

[engines]
prove: smtbmc yices
cover: smtbmc bitwuzla

[script]
read_slang skw_pkg.sv skw_sched.sv skw_sched_formal.sv -G M=4 --top skw_sched_formal
prep -top skw_sched_formal

[files]
../rtl/skw_pkg.sv
../rtl/skw_sched.sv
skw_sched_formal.sv
