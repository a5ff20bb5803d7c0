// Port shells of the ASAP7 macros that the flow ships only as models

// The flow has black-box views of the other macros. These two follow them, so
// that lint and elaboration see the ports of the macros and nothing else.
/* verilator lint_off DECLFILENAME */

(* blackbox *)
module fakeram7_256x34 (
    output logic [33:0] rd_out,
    input  logic [ 7:0] addr_in,
    input  logic        we_in,
    input  logic [33:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);
endmodule

(* blackbox *)
module fakeram7_2048x39 (
    output logic [38:0] rd_out,
    input  logic [10:0] addr_in,
    input  logic        we_in,
    input  logic [38:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);
endmodule
