`verilator_config

// Only the RTL is measured. Line points in the testbench would be repeated in
// every inlined copy of its tasks, which makes the build far larger.
coverage_off -file "*dv/*"
