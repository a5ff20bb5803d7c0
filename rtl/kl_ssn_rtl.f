+incdir+rtl
rtl/kl_ssn_pkg.sv
rtl/kl_sync.sv
rtl/kl_rst_sync.sv
rtl/kl_ssn_host_src.sv
rtl/kl_ssn_host.sv
rtl/kl_ssn_tdr.sv
rtl/kl_ssn_node.sv
rtl/kl_ssn_top.sv
