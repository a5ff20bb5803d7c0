// Falling-edge input stage

`include "kl_assert.svh"

module kl_input_stage
  import kl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Turns the input checks off at once at a reset, when the SoC may
    // change any input in mid-cycle
    /* verilator lint_off UNUSEDSIGNAL */
    input logic check_rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic test_en_i,
    input logic apb_hold_i,

    // APB4 request
    input  logic                      psel_i,
    input  logic                      penable_i,
    input  logic                      pwrite_i,
    input  logic [  ApbAddrWidth-1:0] paddr_i,
    input  logic [  ApbDataWidth-1:0] pwdata_i,
    input  logic [ApbDataWidth/8-1:0] pstrb_i,
    output logic                      psel_o,
    output logic                      penable_o,
    output logic                      pwrite_o,
    output logic [  ApbAddrWidth-1:0] paddr_o,
    output logic [  ApbDataWidth-1:0] pwdata_o,
    output logic [ApbDataWidth/8-1:0] pstrb_o,

    // Handshake acknowledges
    input  logic cc_ack_i,
    input  logic quiesce_ack_i,
    input  logic part_rst_ack_i,
    output logic cc_ack_o,
    output logic quiesce_ack_o,
    output logic part_rst_ack_o,

    // Chain outputs
    input  logic [NumChains-1:0] scan_out_i,
    output logic [NumChains-1:0] scan_out_o
);

  logic clk_n;
  logic apb_clk;

  // The inputs are launched by rising-edge flops outside the block with a
  // minimum delay far below the clock insertion delay inside it. Taking them
  // on the falling edge gives every input half a cycle of hold margin, and
  // the rising-edge logic behind this stage still sees the value of the
  // current cycle.

  // Register the control inputs
  always_ff @(negedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      psel_o         <= 1'b0;
      penable_o      <= 1'b0;
      cc_ack_o       <= 1'b0;
      quiesce_ack_o  <= 1'b0;
      part_rst_ack_o <= 1'b0;
    end else begin
      psel_o         <= psel_i;
      penable_o      <= penable_i;
      cc_ack_o       <= cc_ack_i;
      quiesce_ack_o  <= quiesce_ack_i;
      part_rst_ack_o <= part_rst_ack_i;
    end
  end

  // Register the data inputs, which the logic behind reads only under a
  // registered control input
  always_ff @(negedge clk_i) begin
    scan_out_o <= scan_out_i;
  end

  // Hold the APB data through a table access of APB
  // The table units read the access from these flops until the table
  // answers. An APB master that is reset with the block may change its
  // outputs in mid-cycle before the core takes the reset, so the flops stop
  // loading for that time and a table write keeps its address and data.
  assign clk_n = !clk_i;

  kl_clock_gate #(
      .StrongDrive(1'b1)
  ) u_apb_gate (
      .clk_i    (clk_n),
      .en_i     (!apb_hold_i),
      .test_en_i(test_en_i),
      .clk_o    (apb_clk)
  );

  always_ff @(posedge apb_clk) begin
    pwrite_o <= pwrite_i;
    paddr_o  <= paddr_i;
    pwdata_o <= pwdata_i;
    pstrb_o  <= pstrb_i;
  end

  // Inputs must settle before the falling edge
  `KL_ASSERT(
      ControlSettled_A,
      {psel_o, penable_o, cc_ack_o, quiesce_ack_o, part_rst_ack_o} == {psel_i, penable_i, cc_ack_i, quiesce_ack_i, part_rst_ack_i},
      clk_i, rst_ni && check_rst_ni)
  `KL_ASSERT(
      ApbSettled_A,
      psel_i |-> {pwrite_o, paddr_o, pwdata_o, pstrb_o} == {pwrite_i, paddr_i, pwdata_i, pstrb_i},
      clk_i, rst_ni && check_rst_ni)

endmodule
