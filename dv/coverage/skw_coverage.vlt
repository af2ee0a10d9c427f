`verilator_config
// ============================================================================
// skw_coverage.vlt : coverage scope of the top-level testbench build
// ============================================================================

// Line and branch coverage is measured on the design only. The cover points
// of skw_cover.sv are user coverage and are kept by these rules.
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/checkers/*"

// The coverage counters in the generate loops of the rotators make Verilator
// report their stage arrays as circular logic. The build without coverage
// shows no such loop, and elaboration checks the design for combinational
// loops, so the warning is waived for this build.
lint_off -rule UNOPTFLAT -file "*rtl/skw_rotate.sv"
