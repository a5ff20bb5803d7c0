// Sample circuit with scan chains

// Chain c holds flops 8 c to 8 c + 7 of kl_sample_logic, flop 8 c + p at
// position p. Shift takes priority when shift_i and capture_i are both high,
// and every flop holds when neither is.

module kl_sample_circuit (
    input  logic         clk_i,
    input  logic         shift_i,
    input  logic         capture_i,
    input  logic [399:0] scan_in_i,
    output logic [399:0] scan_out_o
);

  localparam int unsigned NumChains = 400;
  localparam int unsigned ChainLength = 8;
  localparam int unsigned NumFlops = NumChains * ChainLength;

  logic [NumFlops-1:0] state_q;
  logic [NumFlops-1:0] next_state;
  logic [NumFlops-1:0] shifted;

  kl_sample_logic #(
      .NumChains  (NumChains),
      .ChainLength(ChainLength)
  ) u_logic (
      .state_i(state_q),
      .next_o (next_state)
  );

  // Shift path
  for (genvar chain = 0; chain < NumChains; chain++) begin : g_chain
    localparam int unsigned Base = chain * ChainLength;
    assign shifted[Base+:ChainLength] = {scan_in_i[chain], state_q[Base+1+:ChainLength-1]};
    assign scan_out_o[chain] = state_q[Base];
  end

  // Scan flops
  always_ff @(posedge clk_i) begin
    if (shift_i) begin
      state_q <= shifted;
    end else if (capture_i) begin
      state_q <= next_state;
    end
  end

endmodule
