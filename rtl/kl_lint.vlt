`verilator_config

// Packages are imported whole, so most of their constants go unused in any
// one module
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"

// The reset pins also feed the test-mode bypass multiplexers of the reset
// synchronizers, where they are data by design
lint_off -rule SYNCASYNCNET -file "*kl_top.sv" -match "*rst_ni*"
lint_off -rule SYNCASYNCNET -file "*kl_mbist_top.sv" -match "*rst_ni*"
lint_off -rule SYNCASYNCNET -file "*kl_mbist_top.sv" -match "*por_ni*"

// The network reset also feeds the synchronizer of the TDR port reset, which
// asserts on tck edges, so it is data there by design
lint_off -rule SYNCASYNCNET -file "*kl_ssn_top.sv" -match "*rst_ni*"
