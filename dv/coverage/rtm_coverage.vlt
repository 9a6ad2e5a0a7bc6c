// Code coverage of the RTL only

`verilator_config

// Skip the testbenches, the bound checkers and the simulator's own library
coverage_off -file "dv/*"
coverage_off -file "formal/*"
coverage_off -file "*_sva.sv"
coverage_off -file "*verilated_std.sv"
