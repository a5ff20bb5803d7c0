// ASAP7 cell stand-ins for lint

// Waive the empty port shells of the flow's fakeram7 views, because only their
// ports matter to lint. The waiver sits in a macro so that other readers skip it.
`ifdef VERILATOR
`define KL_LINT_CELLS_WAIVERS \
  `verilator_config \
  lint_off -rule UNDRIVEN -file "*fakeram7_*.sv" -match "*" \
  lint_off -rule UNUSEDSIGNAL -file "*fakeram7_*.sv" -match "*" \
  `verilog
`KL_LINT_CELLS_WAIVERS
`endif

// The file holds a library cell under its library name.
/* verilator lint_off DECLFILENAME */

// Clock gate with the ports of the ASAP7 cell
module ICGx1_ASAP7_75t_R (
    input  logic CLK,
    input  logic ENA,
    input  logic SE,
    output logic GCLK
);

  logic enable_latch;

  always_latch begin
    if (!CLK) begin
      enable_latch = ENA | SE;
    end
  end

  assign GCLK = CLK & enable_latch;

endmodule

/* verilator lint_on DECLFILENAME */

// Larger clock gate, the same function
module ICGx4_ASAP7_75t_R (
    input  logic CLK,
    input  logic ENA,
    input  logic SE,
    output logic GCLK
);

  ICGx1_ASAP7_75t_R u_gate (
      .CLK (CLK),
      .ENA (ENA),
      .SE  (SE),
      .GCLK(GCLK)
  );

endmodule
