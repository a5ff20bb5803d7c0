+incdir+dv/tests
dv/model/kl_model_pkg.sv
dv/tb/kl_gate_probe_pkg.sv
dv/tb/kl_gate_probe.sv
dv/tb/kl_scoreboard.sv
dv/tb/kl_response_check.sv
dv/tb/kl_sample_logic.sv
dv/tb/kl_sample_circuit.sv
dv/tb/kl_ring_chains.sv
dv/tb/kl_cover.sv
dv/tb/kl_macro_watch.sv
dv/bfm/kl_apb_bfm.sv
dv/bfm/kl_cc_bfm.sv
dv/bfm/kl_part_bfm.sv
dv/bfm/kl_tap_bfm.sv
dv/formal/kl_formal_sva.sv
dv/tb/kl_tb.sv
