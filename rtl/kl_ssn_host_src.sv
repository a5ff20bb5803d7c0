// Streaming-scan network host source port

`include "kl_assert.svh"

module kl_ssn_host_src
  import kl_ssn_pkg::*;
(
    input logic tck_i,
    input logic rst_ni,

    // Source
    input  logic                 src_valid_i,
    input  logic                 src_first_i,
    input  logic [WordWidth-1:0] src_data_i,
    output logic                 src_ready_o,

    // Head slot, handed to the scheduler
    output logic         head_valid_o,
    output kl_ssn_slot_t head_o,
    input  logic         head_pop_i,

    // Framing error, one pulse per error
    output logic framing_error_o
);

  localparam int unsigned NumBuffers = 2;
  localparam int unsigned BodyWords = SlotWords - 1;
  localparam logic [WordIdxWidth-1:0] LastWord = WordIdxWidth'(SlotWords - 1);

  // Slot as held in a buffer, with the tag in body word 0
  typedef struct packed {
    logic [KindWidth-1:0]                kind;
    logic [AddrWidth-1:0]                addr;
    logic [BodyWords-1:0][WordWidth-1:0] body;
  } held_slot_t;

  // Framing
  logic                          take;
  logic                          store_header;
  logic                          store_body;
  logic                          complete;
  logic                          framing_error;
  logic       [WordIdxWidth-1:0] fill_q;
  logic       [WordIdxWidth-1:0] fill_d;
  logic                          drop_q;
  logic                          drop_d;

  // Buffers
  held_slot_t [  NumBuffers-1:0] buffer_q;
  logic       [  NumBuffers-1:0] full_q;
  logic       [  NumBuffers-1:0] full_d;
  logic                          write_sel_q;
  logic                          write_sel_d;
  logic                          read_sel_q;
  logic                          read_sel_d;
  logic                          ready_q;
  logic                          ready_d;
  held_slot_t                    head;

  // Follow the framing of the source words
  // A first word always starts a slot. A run of words without one where a
  // slot should start is dropped and counted once.
  assign take = src_valid_i && ready_q;

  always_comb begin
    fill_d        = fill_q;
    drop_d        = drop_q;
    store_header  = 1'b0;
    store_body    = 1'b0;
    complete      = 1'b0;
    framing_error = 1'b0;
    if (take) begin
      if (src_first_i) begin
        framing_error = fill_q != '0;
        store_header  = 1'b1;
        fill_d        = WordIdxWidth'(1);
        drop_d        = 1'b0;
      end else if (fill_q == '0) begin
        framing_error = !drop_q;
        drop_d        = 1'b1;
      end else begin
        store_body = 1'b1;
        if (fill_q == LastWord) begin
          complete = 1'b1;
          fill_d   = '0;
        end else begin
          fill_d = fill_q + WordIdxWidth'(1);
        end
      end
    end
  end

  // Hand the buffers round
  always_comb begin
    full_d      = full_q;
    write_sel_d = write_sel_q;
    read_sel_d  = read_sel_q;
    if (complete) begin
      full_d[write_sel_q] = 1'b1;
      write_sel_d         = !write_sel_q;
    end
    if (head_pop_i) begin
      full_d[read_sel_q] = 1'b0;
      read_sel_d         = !read_sel_q;
    end
  end

  // Register the ready output
  // It stays low through reset and in the first cycle after it.
  assign ready_d = !full_d[write_sel_d];

  always_ff @(posedge tck_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q      <= '0;
      drop_q      <= 1'b0;
      full_q      <= '0;
      write_sel_q <= 1'b0;
      read_sel_q  <= 1'b0;
      ready_q     <= 1'b0;
    end else begin
      fill_q      <= fill_d;
      drop_q      <= drop_d;
      full_q      <= full_d;
      write_sel_q <= write_sel_d;
      read_sel_q  <= read_sel_d;
      ready_q     <= ready_d;
    end
  end

  // Store the words
  // The buffers have no reset, because a buffer is read only once it is full.
  always_ff @(posedge tck_i) begin
    if (store_header) begin
      buffer_q[write_sel_q].kind <= src_data_i[AddrWidth+:KindWidth];
      buffer_q[write_sel_q].addr <= src_data_i[AddrWidth-1:0];
    end
    if (store_body) begin
      buffer_q[write_sel_q].body[fill_q-WordIdxWidth'(1)] <= src_data_i;
    end
  end

  // Present the head slot, with CREDIT 0
  assign head = buffer_q[read_sel_q];

  always_comb begin
    head_o             = '0;
    head_o.header.kind = kl_ssn_kind_e'(head.kind);
    head_o.header.addr = head.addr;
    head_o.tag         = head.body[0];
    head_o.data        = head.body[BodyWords-1:1];
  end

  assign head_valid_o    = full_q[read_sel_q];
  assign src_ready_o     = ready_q;
  assign framing_error_o = framing_error;

  /* verilator lint_off SYNCASYNCNET */

  // Check the buffers
  `KL_ASSERT(ReadyLowInReset_A, !rst_ni |-> !src_ready_o, tck_i, 1'b1)
  `KL_ASSERT(ReadyWhileRoom_A, $past(rst_ni) |-> src_ready_o == !full_q[write_sel_q], tck_i, rst_ni)
  `KL_ASSERT(FillOnlyFree_A, store_header || store_body |-> !full_q[write_sel_q], tck_i, rst_ni)
  `KL_ASSERT(PopOnlyFull_A, head_pop_i |-> head_valid_o, tck_i, rst_ni)
  `KL_ASSERT(FillInSlot_A, fill_q <= LastWord, tck_i, rst_ni)
  `KL_ASSERT(DropOnlyBetweenSlots_A, drop_q |-> fill_q == '0, tck_i, rst_ni)
  `KL_ASSERT(StallWhileBothFull_A, full_q == '1 |-> !src_ready_o, tck_i, rst_ni)

  `KL_COVER(PartialSlotDropped_C, take && src_first_i && fill_q != '0, tck_i, rst_ni)
  `KL_COVER(StrayWordRun_C, take && !src_first_i && fill_q == '0 && drop_q, tck_i, rst_ni)
  `KL_COVER(BothBuffersFull_C, full_q == '1, tck_i, rst_ni)
  `KL_COVER(FillAndPop_C, complete && head_pop_i, tck_i, rst_ni)

  /* verilator lint_on SYNCASYNCNET */

endmodule
