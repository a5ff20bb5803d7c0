// Single-port RAM wrapper

module kl_ram_sp #(
    parameter int unsigned Words = 128,
    parameter int unsigned DataWidth = 64,
    parameter int unsigned AddrWidth = $clog2(Words),
    parameter bit FallWdata = 1'b0
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 write_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [DataWidth-1:0] wdata_i,
    output logic [DataWidth-1:0] rdata_o
);

  logic [DataWidth-1:0] macro_wdata;

  // Take the write data on the falling edge where asked
  // A macro's write data has a 50 ps hold time against a clock that arrives
  // later than that of the flops driving it, so a flop and one gate into
  // wd_in can fail hold at BC. Data taken on the falling edge changes half a
  // cycle away from the macro's edge. This is transparent at the cycle level
  // while wdata_i comes from rising-edge logic or is held over the falling
  // edge before the write.
  if (FallWdata) begin : gen_fall_wdata
    logic [DataWidth-1:0] wdata_q;

    always_ff @(negedge clk_i) begin
      wdata_q <= wdata_i;
    end

    assign macro_wdata = wdata_q;
  end else begin : gen_wdata
    assign macro_wdata = wdata_i;
  end

  // Pick the ASAP7 macro by geometry
  if (Words == 128 && DataWidth == 64) begin : gen_128x64
    fakeram7_128x64 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (write_i),
        .addr_in(addr_i),
        .wd_in  (macro_wdata),
        .rd_out (rdata_o)
    );
  end else if (Words == 64 && DataWidth == 256) begin : gen_64x256
    fakeram7_64x256 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (write_i),
        .addr_in(addr_i),
        .wd_in  (macro_wdata),
        .rd_out (rdata_o)
    );
  end else if (Words == 256 && DataWidth == 34) begin : gen_256x34
    fakeram7_256x34 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (write_i),
        .addr_in(addr_i),
        .wd_in  (macro_wdata),
        .rd_out (rdata_o)
    );
  end else if (Words == 2048 && DataWidth == 39) begin : gen_2048x39
    fakeram7_2048x39 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (write_i),
        .addr_in(addr_i),
        .wd_in  (macro_wdata),
        .rd_out (rdata_o)
    );
  end else begin : gen_unsupported
    $error("kl_ram_sp: no macro for this geometry");
  end

endmodule
