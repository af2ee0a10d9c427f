`verilator_config
// ============================================================================
// skw_supervisor_lint.vlt : waivers for the supervisor unit testbench build
// ============================================================================
// The package holds constants for every unit, and this build elaborates only a few of them.
lint_off -rule UNUSEDPARAM -file "*/skw_pkg.sv"
// The bound checker's disable condition samples the testbench reset at the clock edge.
lint_off -rule SYNCASYNCNET -file "*/skw_supervisor_tb.sv"
