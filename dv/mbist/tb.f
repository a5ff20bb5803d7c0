+incdir+dv/mbist/tests
rtl/kl_pkg.sv
dv/mbist/models/kl_mbist_fault_pkg.sv
dv/mbist/models/kl_mbist_fault_ram.sv
dv/mbist/models/fakeram7_256x34.sv
dv/mbist/models/fakeram7_2048x39.sv
dv/mbist/models/fakeram7_64x256.sv
dv/mbist/model/kl_mbist_model_pkg.sv
dv/mbist/model/kl_mbist_solver_pkg.sv
dv/bfm/kl_apb_bfm.sv
dv/bfm/kl_mbist_sys_bfm.sv
dv/bfm/kl_mbist_func_bfm.sv
dv/mbist/formal/kl_mbist_formal_sva.sv
dv/mbist/tb/kl_mbist_cover.sv
dv/mbist/tb/kl_mbist_tb.sv
