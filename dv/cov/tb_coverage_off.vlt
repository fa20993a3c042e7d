`verilator_config
// Testbench code is not scored, so it is built without line counters
coverage_off -file "*dv/*"
