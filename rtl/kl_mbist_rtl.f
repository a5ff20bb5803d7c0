+incdir+rtl
rtl/kl_mbist_pkg.sv
rtl/kl_sync.sv
rtl/kl_rst_sync.sv
rtl/kl_clock_gate.sv
rtl/kl_ram_sp.sv
rtl/kl_mbist_regs.sv
rtl/kl_mbist_ctrl.sv
rtl/kl_mbist_march.sv
rtl/kl_mbist_bira_sub.sv
rtl/kl_mbist_bira.sv
rtl/kl_mbist_extract.sv
rtl/kl_mbist_collar.sv
rtl/kl_mbist_top.sv
