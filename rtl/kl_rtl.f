+incdir+rtl
rtl/kl_pkg.sv
rtl/kl_tables_pkg.sv
rtl/kl_regs_pkg.sv
rtl/kl_sync.sv
rtl/kl_rst_sync.sv
rtl/kl_clock_gate.sv
rtl/kl_ram_sp.sv
rtl/kl_tbl_seq.sv
rtl/kl_arbiter.sv
rtl/kl_regs_apb.sv
rtl/kl_regs_file.sv
rtl/kl_cmd_cdc.sv
rtl/kl_tdr.sv
rtl/kl_input_stage.sv
rtl/kl_regs.sv
rtl/kl_part.sv
rtl/kl_seq.sv
rtl/kl_prpg.sv
rtl/kl_xmask.sv
rtl/kl_sig.sv
rtl/kl_diag.sv
rtl/kl_top.sv
