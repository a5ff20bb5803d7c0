// APB4 slave front end

`include "kl_assert.svh"

module kl_regs_apb
  import kl_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    out_rst_ni,
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    // The address is watched by the checks only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ApbAddrWidth-1:0] paddr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [ApbDataWidth-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,
    output logic                    req_o,
    input  logic                    done_i,
    input  logic                    error_i,
    input  logic [ApbDataWidth-1:0] rdata_i
);

  logic                    awake_q;
  logic                    pready_q;
  logic                    pslverr_q;
  logic                    read_ok_q;
  logic [ApbDataWidth-1:0] prdata_q;

  // Wake one edge after reset
  // The access is carried out on the edge that ends the setup phase and
  // answered from flops, so the first pready_o comes two edges after reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awake_q <= 1'b0;
    end else begin
      awake_q <= 1'b1;
    end
  end

  // Request from setup until the answer
  assign req_o = psel_i && awake_q && !pready_q;

  // Register the answer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      read_ok_q <= 1'b0;
    end else begin
      pready_q  <= req_o && done_i;
      pslverr_q <= req_o && done_i && error_i;
      read_ok_q <= req_o && done_i && !pwrite_i && !error_i;
    end
  end

  // Hold the read data
  // The data flops are not reset, because read_ok_q gates them to 0.
  always_ff @(posedge clk_i) begin
    prdata_q <= rdata_i;
  end

  // Drop the answer at once at a reset, ahead of the logic behind it
  assign pready_o  = pready_q && out_rst_ni;
  assign pslverr_o = pslverr_q && out_rst_ni;
  assign prdata_o  = read_ok_q && out_rst_ni ? prdata_q : '0;

  /* verilator lint_off SYNCASYNCNET */

  // Check the answer
  `KL_ASSERT(ErrorWithReady_A, pslverr_o |-> pready_o, clk_i, rst_ni)
  `KL_ASSERT(DataWithReady_A, !pready_o |-> prdata_o == '0, clk_i, rst_ni)
  `KL_ASSERT(ReadyIsPulse_A, pready_o |=> !pready_o, clk_i, rst_ni)
  `KL_ASSERT(DoneWithRequest_A, done_i |-> req_o, clk_i, rst_ni && out_rst_ni)
  `KL_ASSERT(ReadyInTransfer_A, pready_o |-> psel_i && penable_i, clk_i, rst_ni)

  // Check the master
  `KL_ASSERT(HoldAddress_A, req_o && !done_i |=> psel_i && $stable(paddr_i) && $stable(pwrite_i),
             clk_i, rst_ni && out_rst_ni)

  /* verilator lint_on SYNCASYNCNET */

endmodule
