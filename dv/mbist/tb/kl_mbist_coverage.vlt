`verilator_config

// Measure the RTL and the test plan cover points only
coverage_off -file "*dv/*"
coverage_on -file "*dv/mbist/tb/kl_mbist_cover.sv"
