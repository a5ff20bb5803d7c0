# Sample logic gate netlist

read_slang dv/tb/kl_sample_logic.sv --top kl_sample_logic
synth -flatten -top kl_sample_logic
abc -g AND,NAND,OR,NOR,XOR,XNOR
opt_clean -purge

# Rename cells to simulation primitives
chtype -map $_NOT_ INV1 -map $_BUF_ BUF1
chtype -map $_AND_ AND2 -map $_NAND_ NAND2 -map $_OR_ OR2 -map $_NOR_ NOR2
chtype -map $_XOR_ XOR2 -map $_XNOR_ XNOR2
stat
write_verilog -noattr -noexpr build/grade/kl_sample_logic_gates.v
