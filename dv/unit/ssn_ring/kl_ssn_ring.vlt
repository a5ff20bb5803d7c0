`verilator_config

// The shared network model and the source and sink models keep their state
// in blocking assignments inside clocked processes
lint_off -rule BLKSEQ -file "*dv/ssn/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/ssn/*"
lint_off -rule PROCASSINIT -file "*dv/ssn/*"
lint_off -rule DECLFILENAME -file "*dv/ssn/*"
lint_off -rule VARHIDDEN -file "*dv/ssn/*"
lint_off -rule UNDRIVEN -file "*dv/ssn/model/*" -match "*__Vincrement*"

// The bench counts cycles and slots in mixed widths, and the sink monitor
// samples the reset pin as data
lint_off -rule WIDTHEXPAND -file "*dv/unit/ssn_ring/*"
lint_off -rule PROCASSINIT -file "*dv/unit/ssn_ring/*"
lint_off -rule SYNCASYNCNET -file "*dv/unit/ssn_ring/*" -match "*rst_n*"

// Keep the nodes and the TDR models modules of their own, so that the eight
// copies share one compiled body
no_inline -module "kl_ssn_node"
no_inline -module "kl_ssn_tdr_model"
