// Table macro write watch

module kl_macro_watch #(
    parameter string       Name      = "macro",
    parameter int unsigned AddrWidth = 7,
    parameter time         Settle    = 100ps
) (
    input logic                 clk_i,
    input logic                 ce_i,
    input logic                 we_i,
    input logic [AddrWidth-1:0] addr_i
);

  typedef logic [AddrWidth+1:0] pins_t;

  // Current write cycle, open from Settle after a rising edge of clk_i
  bit                   write_cycle = 1'b0;
  int unsigned          cycle_id = 0;
  pins_t                held;
  logic [AddrWidth-1:0] write_addr;
  longint unsigned      write_cycles = 0;

  // First change of the pins inside a write cycle
  int unsigned          moved_id = 0;
  time                  moved_at = 0;
  pins_t                moved_to;

  // Results
  int unsigned          violations = 0;
  string                last_violation = "";

  function automatic string pins_text(input pins_t pins);
    return $sformatf("ce %b we %b addr 0x%0h", pins[AddrWidth+1], pins[AddrWidth],
                     pins[AddrWidth-1:0]);
  endfunction

  // Note the first change inside an open write cycle
  // A change on the closing edge itself is told apart by its time, because the
  // flops may update before or after the edge process below has run.
  always @(ce_i or we_i or addr_i) begin
    if (write_cycle && moved_id != cycle_id && {ce_i, we_i, addr_i} !== held) begin
      moved_id = cycle_id;
      moved_at = $time;
      moved_to = {ce_i, we_i, addr_i};
    end
  end

  // Close the write cycle on the edge that writes, then open the next one
  always @(posedge clk_i) begin
    if (write_cycle && moved_id == cycle_id && moved_at < $time) begin
      violations++;
      last_violation = $sformatf(
          "%s macro pins moved between clock edges in a write cycle: %s -> %s at %0d ps, %0d ps %s",
          Name,
          pins_text(held),
          pins_text(moved_to),
          moved_at,
          $time - moved_at,
          "before the write edge"
      );
    end
    write_cycle = 1'b0;

    // Sample the pins once the flops have settled
    #(Settle);
    cycle_id++;
    held = {ce_i, we_i, addr_i};
    if (ce_i === 1'b1 && we_i === 1'b1) begin
      write_cycle = 1'b1;
      write_addr = addr_i;
      write_cycles++;
    end
  end

endmodule
