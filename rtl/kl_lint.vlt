`verilator_config

// Packages are imported whole, so most of their constants go unused in any
// one module
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"
