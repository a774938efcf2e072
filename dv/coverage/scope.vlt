// ============================================================================
// scope.vlt
// Line and branch coverage of the RTL only
// ============================================================================

`verilator_config

// Testbenches, models and cover points are measured by their own checks
coverage_off -file "*/dv/*"
coverage_off -file "dv/*"
