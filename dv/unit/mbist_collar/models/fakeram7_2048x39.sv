// Behavioral model of fakeram7_2048x39 with stuck cells

module fakeram7_2048x39 (
    output logic [38:0] rd_out,
    input  logic [10:0] addr_in,
    input  logic        we_in,
    input  logic [38:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  localparam int unsigned Words = 2048;
  localparam int unsigned Bits = 39;

  logic        [Bits-1:0] mem        [Words];
  logic        [Bits-1:0] stuck_mask [Words];
  logic        [Bits-1:0] stuck_value[Words];
  int unsigned            accesses;

  // Callers pass plain integers, of which only the low bits address the array
  /* verilator lint_off UNUSEDSIGNAL */

  // Stick one cell at a value; reads return it whatever was written
  function automatic void set_stuck(input int unsigned addr, input int unsigned col,
                                    input logic value);
    stuck_mask[addr][col]  = 1'b1;
    stuck_value[addr][col] = value;
  endfunction

  function automatic void clear_stuck();
    for (int a = 0; a < Words; a++) begin
      stuck_mask[a]  = '0;
      stuck_value[a] = '0;
    end
  endfunction

  // Read and write the stored word behind the port
  function automatic logic [Bits-1:0] peek(input int unsigned addr);
    return mem[addr];
  endfunction

  function automatic void poke(input int unsigned addr, input logic [Bits-1:0] value);
    mem[addr] = value;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [Bits-1:0] random_word();
    logic [Bits-1:0] word;
    for (int b = 0; b < Bits; b++) begin
      word[b] = 1'($urandom());
    end
    return word;
  endfunction

  initial begin
    clear_stuck();
    accesses = 0;
  end

  // Read data one edge after a read; a write leaves a scrambled output, and
  // an idle cycle holds it
  always @(posedge clk) begin
    if (ce_in) begin
      accesses <= accesses + 1;
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out <= random_word();
      end else begin
        rd_out <= (mem[addr_in] & ~stuck_mask[addr_in]) | (stuck_value[addr_in] & stuck_mask[addr_in]);
      end
    end
  end

endmodule
