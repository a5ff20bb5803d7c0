`verilator_config

// Keep every LBIST instance a module of its own, so that the eight share one
// compiled body instead of eight inlined copies
no_inline -module "kl_top"
