`verilator_config
// only the RTL is counted, so the testbench carries no line points
coverage_off -file "dv/*"
