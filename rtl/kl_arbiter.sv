// APB and TAP access arbiter

`include "kl_assert.svh"

module kl_arbiter
  import kl_regs_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    // Turns the check on the requesters off at once at a reset
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       check_rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       apb_req_i,
    input  kl_access_t apb_access_i,
    output logic       apb_done_o,
    input  logic       tap_req_i,
    input  kl_access_t tap_access_i,
    output logic       tap_done_o,
    output logic       valid_o,
    output kl_access_t access_o,
    output logic       tap_o,
    output logic       apb_hold_o,
    input  logic       done_i
);

  logic hold_q;
  logic hold_d;
  logic owner_tap_q;
  logic owner_tap_d;
  logic turn_tap_q;
  logic turn_tap_d;
  logic collision;
  logic pick_tap;

  // Pick a requester
  // A table access keeps its owner until the table answers.
  assign collision  = apb_req_i && tap_req_i;
  assign pick_tap   = hold_q ? owner_tap_q : (tap_req_i && (!apb_req_i || turn_tap_q));
  assign valid_o    = !hold_q && (apb_req_i || tap_req_i);
  assign access_o   = pick_tap ? tap_access_i : apb_access_i;
  assign tap_o      = pick_tap;
  assign apb_hold_o = hold_q && !owner_tap_q;

  // Route the answer
  assign apb_done_o = done_i && !pick_tap;
  assign tap_done_o = done_i && pick_tap;

  // Hold through table waits, alternate on collisions
  always_comb begin
    hold_d      = hold_q;
    owner_tap_d = owner_tap_q;
    turn_tap_d  = turn_tap_q;
    if (done_i) begin
      hold_d = 1'b0;
    end else if (valid_o) begin
      hold_d      = 1'b1;
      owner_tap_d = pick_tap;
    end
    if (valid_o && collision) begin
      turn_tap_d = !pick_tap;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q      <= 1'b0;
      owner_tap_q <= 1'b0;
      turn_tap_q  <= 1'b0;
    end else begin
      hold_q      <= hold_d;
      owner_tap_q <= owner_tap_d;
      turn_tap_q  <= turn_tap_d;
    end
  end

  /* verilator lint_off SYNCASYNCNET */

  // Check the grant
  `KL_ASSERT(DoneWhenServing_A, done_i |-> valid_o || hold_q, clk_i, rst_ni)
  `KL_ASSERT(OwnerKeepsRequest_A, hold_q |-> (owner_tap_q ? tap_req_i : apb_req_i), clk_i,
             rst_ni && check_rst_ni)
  `KL_ASSERT(OneDone_A, !(apb_done_o && tap_done_o), clk_i, rst_ni)
  `KL_COVER(Collision_C, valid_o && collision, clk_i, rst_ni)
  `KL_COVER(CollisionTapWins_C, valid_o && collision && pick_tap, clk_i, rst_ni)

  /* verilator lint_on SYNCASYNCNET */

endmodule
