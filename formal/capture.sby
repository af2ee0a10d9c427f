# ============================================================================
# capture.sby : unbounded re-sequencer delivery proof at M = 4
# ============================================================================
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang skw_pkg.sv skw_rotate.sv skw_capture.sv skw_capture_formal.sv -G M=4 -G N=8 --top skw_capture_formal
prep -top skw_capture_formal

[files]
../rtl/skw_pkg.sv
../rtl/skw_rotate.sv
../rtl/skw_capture.sv
skw_capture_formal.sv
