`verilator_config

// Testbench sources
coverage_off -file "*/tb/*"
