+incdir+dv/ssn/tests
dv/model/kl_model_pkg.sv
dv/ssn/model/kl_ssn_model_pkg.sv
dv/tb/kl_ring_chains.sv
dv/bfm/kl_cc_bfm.sv
dv/bfm/kl_part_bfm.sv
dv/bfm/kl_tap_bfm.sv
dv/formal/kl_formal_sva.sv
dv/formal/kl_ssn_ring_sva.sv
dv/formal/kl_ssn_tdr_sva.sv
dv/ssn/bfm/kl_ssn_src_bfm.sv
dv/ssn/bfm/kl_ssn_sink_mon.sv
dv/ssn/bfm/kl_ssn_port_mon.sv
dv/ssn/tb/kl_ssn_lbist_slice.sv
dv/ssn/tb/kl_ssn_cover.sv
dv/ssn/tb/kl_ssn_tb.sv
dv/ssn/tb/kl_ssn_bind_ring.sv
dv/ssn/tb/kl_ssn_bind_tdr.sv
dv/ssn/tb/kl_ssn_bind_order.sv
