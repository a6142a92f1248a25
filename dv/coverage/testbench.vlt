`verilator_config

// Only the RTL is measured, so the testbench, its models and the checks bound
// into the design count nothing. Each coverage point costs a counter update
// every time it is passed, and the testbench runs on every cycle.
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/model/*"
