// ============================================================================
// dv/coverage/harness.vlt : testbench left out of line and branch coverage
// ============================================================================

`verilator_config

// Only RTL figures are reported. User cover properties and cover groups of
// the testbench keep their counters, because coverage_off drops only line
// and branch points.
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/top/*"
coverage_off -file "*dv/unit/*"
