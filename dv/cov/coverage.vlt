// ============================================================================
// coverage.vlt : code coverage limited to the RTL
// ============================================================================
`verilator_config

// testbenches, bench models and bound checkers carry no line or branch points
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"
coverage_off -file "rtl/check/*"
coverage_off -file "*/rtl/check/*"
