`verilator_config

// Every checked value is widened to 64 bits for one comparison function
lint_off -rule WIDTHEXPAND -file "*tb_kl_mbist_model.sv" -match "*expect_int*"

// The lint counts a variable that is only passed by reference as unused
lint_off -rule UNUSEDSIGNAL -file "*tb_kl_mbist_model.sv" -match "Function variable is not used:*"
