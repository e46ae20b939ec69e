// ============================================================================
// coverage.vlt : coverage collected in test builds
// ============================================================================
`verilator_config

// make coverage reports the lines and branches of rtl/ and the cover points,
// so the testbench lines and branches are left out to save build and run time
coverage_off -file "dv/*"
