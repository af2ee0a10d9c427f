`verilator_config
// ============================================================================
// skw_tb.vlt : testbench build waivers
// ============================================================================

// The protocol checkers sample PREADY and TVALID at the clock edge. The lint
// takes that for a synchronous use of the reset synchronizer net that drives
// them inside the block, so the rule is waived for the testbench build only.
lint_off -rule SYNCASYNCNET
