`verilator_config
// ============================================================================
// skw_regs_lint.vlt : waivers for the register unit testbench build
// ============================================================================
// The package holds constants for every unit, and this build elaborates only a few of them.
lint_off -rule UNUSEDPARAM -file "*/skw_pkg.sv"
// The bound checkers sample the synchronized reset at the clock edge.
lint_off -rule SYNCASYNCNET -file "*/skw_reset_sync.sv"
