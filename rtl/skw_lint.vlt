// ============================================================================
// skw_lint.vlt : Verilator lint waivers, each with its reason
// ============================================================================
`verilator_config

// PPROT carries no meaning for this slave and is ignored by the specification
lint_off -rule UNUSEDSIGNAL -file "*/skw_top.sv" -match "*apb_skw_pprot_i*"

// Package constants describe every configuration and the register map for
// software and checkers, so one build does not read all of them
lint_off -rule UNUSEDPARAM -file "*/skw_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/skw_filter_pkg.sv"

// Simulation builds bind checkers whose disable conditions sample the
// synchronized reset on the clock. The design only uses it asynchronously.
lint_off -rule SYNCASYNCNET -file "*/skw_reset_sync.sv"
