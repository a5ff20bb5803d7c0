// Concurrent copies of the streaming-scan ring proofs

`include "kl_assert.svh"

// The file holds all three ring checkers, so no module takes its name.
/* verilator lint_off DECLFILENAME */

// Slot timing and slot changes at one node, and its seed buffer
module kl_ssn_node_ring_sva
  import kl_ssn_pkg::*;
#(
    parameter int unsigned                  NodeIndex = 0,
    parameter logic        [GroupWidth-1:0] NodeGroup = 0
) (
    input logic                            tck_i,
    input logic                            rst_ni,
    input kl_ssn_word_t                    ring_i,
    input kl_ssn_word_t                    ring_o,
    input logic                            rsp_full_i,
    input kl_ssn_rsp_t                     rsp_i,
    input logic         [ CreditWidth-1:0] credits_i,
    input logic         [ SeedCredits-1:0] held_i,
    input logic                            fill_entry_i,
    input logic                            store_seed_i,
    input logic         [WordIdxWidth-1:0] word_i
);

  localparam logic [AddrWidth-1:0] NodeAddr = AddrWidth'(NodeIndex);
  localparam logic [AddrWidth-1:0] GroupAddr = AddrGroupBase + AddrWidth'(NodeGroup);
  localparam logic [MaxNodes-1:0] CreditBit = MaxNodes'(1) << NodeIndex;
  localparam logic [WordIdxWidth-1:0] LastWord = WordIdxWidth'(SlotWords - 1);
  localparam logic [WordIdxWidth-1:0] Outside = WordIdxWidth'(SlotWords);
  localparam int unsigned CycleWidth = 4;
  localparam logic [CycleWidth-1:0] FirstCycle = CycleWidth'(NodeIndex + 1);
  localparam logic [WordIdxWidth-1:0] StartPhase = WordIdxWidth'((NodeIndex + 1) % SlotWords);

  kl_ssn_header_t                    header_in;
  kl_ssn_header_t                    header_in_q;
  kl_ssn_header_t                    header_out;
  kl_ssn_word_t                      in_q;
  logic           [WordIdxWidth-1:0] phase_q;
  logic           [  CycleWidth-1:0] cycle_q;
  logic           [WordIdxWidth-1:0] word_q;
  logic           [WordIdxWidth-1:0] word;
  logic           [             1:0] data_idx;
  logic                              in_request;
  logic                              out_response;
  logic                              own_request;
  logic                              own_empty;
  logic                              own_seed;
  logic                              fill;
  logic                              clear;
  logic                              fill_q;
  logic                              clear_q;
  logic                              credit_q;
  logic                              receiving;
  kl_ssn_rsp_t                       rsp_q;
  logic           [   WordWidth-1:0] rsp_word;

  assign header_in = kl_ssn_header_t'(ring_i.data);
  assign header_in_q = kl_ssn_header_t'(in_q.data);
  assign header_out = kl_ssn_header_t'(ring_o.data);
  assign word = ring_i.first ? '0 : word_q == Outside ? Outside : word_q + WordIdxWidth'(1);

  // Decide from the header what the node may do with the slot
  assign in_request = kl_ssn_is_request(header_in.kind);
  assign out_response = kl_ssn_is_response(header_out.kind);
  assign own_request = in_request && header_in.addr == NodeAddr;
  assign own_empty = header_in.kind == KindEmpty
                     && (header_in.addr == AddrHost || header_in.addr == NodeAddr);
  assign own_seed = header_in.kind == KindSeed
                    && (header_in.addr == NodeAddr || header_in.addr == GroupAddr);
  assign fill = rsp_full_i && (own_request || own_empty);
  assign clear = !rsp_full_i && own_request;
  assign receiving = store_seed_i && word_i < LastWord;

  // Follow the slot through the node
  always_ff @(posedge tck_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q  <= '0;
      cycle_q  <= '0;
      in_q     <= '0;
      word_q   <= Outside;
      fill_q   <= 1'b0;
      clear_q  <= 1'b0;
      credit_q <= 1'b0;
    end else begin
      phase_q <= phase_q == LastWord ? '0 : phase_q + WordIdxWidth'(1);
      if (cycle_q != '1) cycle_q <= cycle_q + CycleWidth'(1);
      in_q   <= ring_i;
      word_q <= word;
      if (ring_i.first) begin
        fill_q   <= fill;
        clear_q  <= clear;
        credit_q <= credits_i != '0;
      end
    end
  end

  always_ff @(posedge tck_i) begin
    if (ring_i.first) rsp_q <= rsp_i;
  end

  // Pick the response word that the slot should carry
  assign data_idx = 2'(word_q - WordIdxWidth'(2));
  assign rsp_word = word_q == WordIdxWidth'(1) ? rsp_q.tag : rsp_q.data[WordWidth*data_idx+:WordWidth];

  /* verilator lint_off SYNCASYNCNET */

  // Slot starts
  `KL_ASSERT(SlotStart_A, ring_i.first == (cycle_q >= FirstCycle && phase_q == StartPhase), tck_i,
             rst_ni)
  `KL_ASSERT(FirstPassed_A, ring_o.first == in_q.first, tck_i, rst_ni)

  // Credit bits
  `KL_ASSERT(OwnBitClear_A, ring_i.first |-> !header_in.credit[NodeIndex], tck_i, rst_ni)
  `KL_ASSERT(CreditBits_A,
             in_q.first |-> header_out.credit == (header_in_q.credit | (credit_q ? CreditBit : '0)),
             tck_i, rst_ni)

  // Headers
  `KL_ASSERT(
      HeaderFilled_A,
      in_q.first && fill_q |-> header_out.kind == rsp_q.kind && out_response && header_out.addr == NodeAddr,
      tck_i, rst_ni)
  `KL_ASSERT(HeaderCleared_A,
             in_q.first && clear_q |-> header_out.kind == KindEmpty && header_out.addr == AddrHost,
             tck_i, rst_ni)
  `KL_ASSERT(
      HeaderPassed_A,
      in_q.first && !fill_q && !clear_q |-> header_out.kind == header_in_q.kind && header_out.addr == header_in_q.addr,
      tck_i, rst_ni)

  // Tag and data words
  `KL_ASSERT(BodyFilled_A, !in_q.first && fill_q |-> ring_o.data == rsp_word, tck_i, rst_ni)
  `KL_ASSERT(BodyCleared_A, !in_q.first && clear_q |-> ring_o.data == '0, tck_i, rst_ni)
  `KL_ASSERT(BodyPassed_A, !in_q.first && !fill_q && !clear_q |-> ring_o.data == in_q.data, tck_i,
             rst_ni)

  // Seed buffer
  `KL_ASSERT(SeedRoom_A, ring_i.first && own_seed |-> !(&held_i), tck_i, rst_ni)
  `KL_ASSERT(SeedIntoFree_A, receiving |-> !held_i[fill_entry_i], tck_i, rst_ni)
  `KL_ASSERT(NodeCreditMax_A, credits_i <= CreditWidth'(SeedCredits), tck_i, rst_ni)

  /* verilator lint_on SYNCASYNCNET */

endmodule

// Slot starts at the host's output and at the tail, and its credit counts
module kl_ssn_host_ring_sva
  import kl_ssn_pkg::*;
#(
    parameter int unsigned NumNodes = RefNumNodes
) (
    input logic                                 tck_i,
    input logic                                 rst_ni,
    input logic                                 out_first_i,
    input logic                                 tail_first_i,
    input logic [NumNodes-1:0][CreditWidth-1:0] credit_i
);

  localparam logic [WordIdxWidth-1:0] LastWord = WordIdxWidth'(SlotWords - 1);
  localparam int unsigned CycleWidth = 4;
  localparam logic [CycleWidth-1:0] TailCycle = CycleWidth'(NumNodes + 1);
  localparam logic [WordIdxWidth-1:0] TailPhase = WordIdxWidth'((NumNodes + 1) % SlotWords);

  logic [WordIdxWidth-1:0] phase_q;
  logic [  CycleWidth-1:0] cycle_q;

  // Count the cycles since reset, and modulo six
  always_ff @(posedge tck_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      cycle_q <= '0;
    end else begin
      phase_q <= phase_q == LastWord ? '0 : phase_q + WordIdxWidth'(1);
      if (cycle_q != '1) cycle_q <= cycle_q + CycleWidth'(1);
    end
  end

  /* verilator lint_off SYNCASYNCNET */

  `KL_ASSERT(OutputStart_A, out_first_i == (phase_q == WordIdxWidth'(1)), tck_i, rst_ni)
  `KL_ASSERT(TailStart_A, tail_first_i == (cycle_q >= TailCycle && phase_q == TailPhase), tck_i,
             rst_ni)

  for (genvar k = 0; k < NumNodes; k++) begin : gen_node
    `KL_ASSERT(HostCreditMax_A, credit_i[k] <= CreditWidth'(SeedCredits), tck_i, rst_ni)
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule

// Seed credits of every node, counted round the whole ring
module kl_ssn_credit_sva
  import kl_ssn_pkg::*;
#(
    parameter int unsigned                                NumNodes   = RefNumNodes,
    parameter logic        [MaxNodes-1:0][GroupWidth-1:0] NodeGroups = RefNodeGroups
) (
    input logic                                          tck_i,
    input logic                                          rst_ni,
    input kl_ssn_word_t [  NumNodes:0]                   ring_i,
    input logic         [NumNodes-1:0][ CreditWidth-1:0] host_credit_i,
    input logic         [NumNodes-1:0][ CreditWidth-1:0] credits_i,
    input logic         [NumNodes-1:0][ SeedCredits-1:0] held_i,
    input logic         [NumNodes-1:0]                   store_seed_i,
    input logic         [NumNodes-1:0][WordIdxWidth-1:0] word_i
);

  localparam int unsigned SumWidth = 5;
  localparam logic [WordIdxWidth-1:0] LastWord = WordIdxWidth'(SlotWords - 1);

  typedef logic [SumWidth-1:0] sum_t;

  kl_ssn_header_t [NumNodes:0] header;

  for (genvar j = 0; j <= NumNodes; j++) begin : gen_header
    assign header[j] = kl_ssn_header_t'(ring_i[j].data);
  end

  for (genvar k = 0; k < NumNodes; k++) begin : gen_node
    localparam logic [AddrWidth-1:0] NodeAddr = AddrWidth'(k);
    localparam logic [AddrWidth-1:0] GroupAddr = AddrGroupBase + AddrWidth'(NodeGroups[k]);

    sum_t in_flight;
    sum_t returning;
    sum_t total;

    // Count the seeds on their way to the node and its credit bits on their
    // way back to the tail
    always_comb begin
      in_flight = '0;
      returning = '0;
      for (int j = 0; j <= k; j++) begin
        if (ring_i[j].first && header[j].kind == KindSeed
            && (header[j].addr == NodeAddr || header[j].addr == GroupAddr)) begin
          in_flight = in_flight + sum_t'(1);
        end
      end
      for (int j = k + 1; j <= NumNodes; j++) begin
        if (ring_i[j].first && header[j].credit[k]) returning = returning + sum_t'(1);
      end
    end

    assign total = sum_t'(host_credit_i[k]) + in_flight
                   + sum_t'(store_seed_i[k] && word_i[k] < LastWord)
                   + sum_t'(held_i[k][0]) + sum_t'(held_i[k][1]) + sum_t'(credits_i[k]) + returning;

    /* verilator lint_off SYNCASYNCNET */
    `KL_ASSERT(CreditsKept_A, total == sum_t'(SeedCredits), tck_i, rst_ni)
    /* verilator lint_on SYNCASYNCNET */
  end

endmodule
