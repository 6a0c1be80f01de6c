// ============================================================================
// coverage.vlt : line and branch coverage of the RTL alone
// ============================================================================
`verilator_config

// Testbench and checkers
// Their cover properties still count, because the filter only removes line
// and branch points.
coverage_off -file "*/dv/*"
