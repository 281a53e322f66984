`verilator_config
// The testbench is not measured, apart from its cover points
coverage_off -file "*dv/tb/*"
coverage_on -file "*dv/tb/nbf_cover.sv"
