// Clock gate probe

module kl_gate_probe (
    input logic clk_i,
    input logic test_en_i,
    input logic clk_o
);
  import kl_gate_probe_pkg::*;

  // Register this gate
  initial gates++;

  // Count the clock edges and the gated edges that follow them
  // Look at clk_o a little after the edge, so the window check and the
  // gated output always come from the same clock edge.
  always @(posedge clk_i) begin
    if (counting) begin
      clock_edges++;
      if (!test_en_i) closed_edges++;
      #10ps;
      if (clk_o) gated_edges++;
    end
  end

endmodule
