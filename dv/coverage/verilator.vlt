`verilator_config

// TESTBENCH
// Only the RTL is measured. Testbenches, checkers and memory models are left
// without coverage points, which keeps their runs close to the normal speed.
coverage_off -file "*dv/*"
