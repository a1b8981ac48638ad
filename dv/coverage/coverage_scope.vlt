// =============================================================================
// coverage_scope.vlt : files left out of line and branch coverage
// =============================================================================
`verilator_config

// Testbench and bound checker code is not design logic, and its line points
// slow every instrumented run. Covergroups stay counted, because coverage_off
// leaves them alone.
coverage_off -file "*dv/*"
coverage_off -file "*rtl/checkers/*"
