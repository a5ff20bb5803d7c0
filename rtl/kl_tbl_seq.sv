// Table window access sequencer

`include "kl_assert.svh"

module kl_tbl_seq (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic go_i,
    input  logic write_i,
    output logic idle_o,
    output logic data_o,
    output logic busy_next_o,
    output logic ram_req_o,
    output logic ram_write_o,
    output logic ack_o
);

  // Read in the grant cycle, write back in the data cycle, answer after
  typedef enum logic [1:0] {
    TblIdle = 2'd0,
    TblData = 2'd1,
    TblAck  = 2'd2
  } tbl_state_e;

  tbl_state_e state_q;
  tbl_state_e state_d;

  always_comb begin
    state_d     = state_q;
    ram_req_o   = 1'b0;
    ram_write_o = 1'b0;

    unique case (state_q)
      TblIdle: begin
        if (go_i) begin
          ram_req_o = 1'b1;
          state_d   = TblData;
        end
      end

      TblData: begin
        if (write_i) begin
          ram_req_o   = 1'b1;
          ram_write_o = 1'b1;
        end
        state_d = TblAck;
      end

      TblAck: begin
        state_d = TblIdle;
      end

      default: begin
        state_d = TblIdle;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= TblIdle;
    end else begin
      state_q <= state_d;
    end
  end

  assign idle_o      = (state_q == TblIdle);
  assign data_o      = (state_q == TblData);
  assign busy_next_o = (state_d != TblIdle);
  assign ack_o       = (state_q == TblAck);

  `KL_ASSERT(GoOnlyIdle_A, go_i |-> idle_o, clk_i, rst_ni)
  `KL_ASSERT(AckIsPulse_A, ack_o |=> !ack_o, clk_i, rst_ni)

endmodule
