// Clock gate

`include "kl_assert.svh"

module kl_clock_gate #(
    // Picks the cell on ASAP7 only
    /* verilator lint_off UNUSEDPARAM */
    parameter bit StrongDrive = 1'b0
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

`ifdef KL_ASAP7
  // Drive a gate of many flops from a larger cell, because the flow puts no
  // buffer tree behind a clock gate
  if (StrongDrive) begin : gen_strong
    ICGx4_ASAP7_75t_R u_icg (
        .CLK (clk_i),
        .ENA (en_i),
        .SE  (test_en_i),
        .GCLK(clk_o)
    );
  end else begin : gen_weak
    ICGx1_ASAP7_75t_R u_icg (
        .CLK (clk_i),
        .ENA (en_i),
        .SE  (test_en_i),
        .GCLK(clk_o)
    );
  end
`else
  logic en_latch;

  // Hold the enable while the clock is high
  always_latch begin
    if (!clk_i) begin
      en_latch = en_i | test_en_i;
    end
  end

  assign clk_o = clk_i & en_latch;

  // Pass every edge in test
  // Check the latch at the rising edge rather than clk_o, because the sampled
  // value of clk_o there is always the low phase before the edge.
  `KL_ASSERT(TestEnableOpensGate_A, test_en_i |-> en_latch, clk_i, 1'b1)
`endif

endmodule
