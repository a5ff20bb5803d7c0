`verilator_config

// Measure the RTL and the test plan cover points only
coverage_off -file "*dv/*"
coverage_on -file "*dv/tb/kl_cover.sv"
