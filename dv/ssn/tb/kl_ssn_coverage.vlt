`verilator_config

// Measure the network RTL and the test plan cover points only: the testbench
// and the eight LBIST instances around it are measured by their own regression
coverage_off -file "*dv/*"
coverage_on -file "*dv/ssn/tb/kl_ssn_cover.sv"
coverage_off -file "*rtl/kl_arbiter.sv"
coverage_off -file "*rtl/kl_clock_gate.sv"
coverage_off -file "*rtl/kl_cmd_cdc.sv"
coverage_off -file "*rtl/kl_diag.sv"
coverage_off -file "*rtl/kl_input_stage.sv"
coverage_off -file "*rtl/kl_mbist_bira.sv"
coverage_off -file "*rtl/kl_mbist_bira_sub.sv"
coverage_off -file "*rtl/kl_mbist_collar.sv"
coverage_off -file "*rtl/kl_mbist_ctrl.sv"
coverage_off -file "*rtl/kl_mbist_extract.sv"
coverage_off -file "*rtl/kl_mbist_march.sv"
coverage_off -file "*rtl/kl_mbist_pkg.sv"
coverage_off -file "*rtl/kl_mbist_regs.sv"
coverage_off -file "*rtl/kl_mbist_top.sv"
coverage_off -file "*rtl/kl_part.sv"
coverage_off -file "*rtl/kl_pkg.sv"
coverage_off -file "*rtl/kl_prpg.sv"
coverage_off -file "*rtl/kl_ram_sp.sv"
coverage_off -file "*rtl/kl_regs.sv"
coverage_off -file "*rtl/kl_regs_apb.sv"
coverage_off -file "*rtl/kl_regs_file.sv"
coverage_off -file "*rtl/kl_regs_pkg.sv"
coverage_off -file "*rtl/kl_rst_sync.sv"
coverage_off -file "*rtl/kl_seq.sv"
coverage_off -file "*rtl/kl_sig.sv"
coverage_off -file "*rtl/kl_sync.sv"
coverage_off -file "*rtl/kl_tables_pkg.sv"
coverage_off -file "*rtl/kl_tbl_seq.sv"
coverage_off -file "*rtl/kl_tdr.sv"
coverage_off -file "*rtl/kl_top.sv"
coverage_off -file "*rtl/kl_xmask.sv"
