// One-port macro model with fault injection

module kl_mbist_fault_ram #(
    parameter int unsigned MemIndex = 0,
    parameter int unsigned Words = 256,
    parameter int unsigned Bits = 34,
    localparam int unsigned AddrBits = $clog2(Words)
) (
    input  logic                clk,
    input  logic                ce_in,
    input  logic                we_in,
    input  logic [AddrBits-1:0] addr_in,
    input  logic [    Bits-1:0] wd_in,
    output logic [    Bits-1:0] rd_out
);

  import kl_mbist_fault_pkg::*;

  initial begin
    configure(MemIndex, Words, Bits);
    rd_out = Bits'(random_word(Bits));
  end

  // Drive random data after a write, so that a design that uses it fails
  always @(posedge clk) begin
    note_edge(64'($time));
    if (ce_in) begin
      if (we_in) begin
        void'(macro_access(MemIndex, 1'b1, int'(addr_in), word_t'(wd_in)));
        rd_out <= Bits'(random_word(Bits));
      end else begin
        rd_out <= Bits'(macro_access(MemIndex, 1'b0, int'(addr_in), '0));
      end
    end
  end

endmodule
