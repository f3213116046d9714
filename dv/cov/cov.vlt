`verilator_config

// Testbench code is not measured
coverage_off -file "dv/*"
