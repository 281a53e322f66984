`verilator_config
// The transmit testbench and the bound properties are not measured, apart from the cover points
coverage_off -file "*dv/txtb/*"
coverage_off -file "*dv/formal/*"
