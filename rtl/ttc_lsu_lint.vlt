`verilator_config
// ============================================================================
// ttc_lsu_lint.vlt
// Lint waivers of the load-store unit's build
// ============================================================================

// The RAM wrapper takes its word type from the operand collector's package,
// whose other constants this block does not use
lint_off -rule UNUSEDPARAM -file "*rtl/ttc_pkg.sv"
