// Single-port RAM for the proofs

module kl_ram_sp #(
    parameter int unsigned Words = 128,
    parameter int unsigned DataWidth = 64,
    parameter int unsigned AddrWidth = $clog2(Words),
    // Ignored, because the proofs run on one clock and the falling-edge
    // write-data register of the product wrapper is transparent at the cycle
    // level. Simulation runs that register.
    parameter bit FallWdata = 1'b0
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 write_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [DataWidth-1:0] wdata_i,
    output logic [DataWidth-1:0] rdata_o
);

  // The macro output is undefined after a write. The net is left undriven,
  // so the prover may choose any value in every cycle.
  logic [DataWidth-1:0] write_rdata;

  // Power up with zeros, so that every copy of a unit starts with the same
  // tables. The proofs write any other contents through the table window.
  logic [DataWidth-1:0] mem_q[Words] = '{default: '0};

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (write_i) begin
        mem_q[addr_i] <= wdata_i;
        rdata_o <= write_rdata;
      end else begin
        rdata_o <= mem_q[addr_i];
      end
    end
  end

endmodule
