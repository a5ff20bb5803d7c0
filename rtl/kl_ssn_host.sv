// Streaming-scan network host

`include "kl_assert.svh"

module kl_ssn_host
  import kl_ssn_pkg::*;
#(
    parameter int unsigned                                NumNodes   = RefNumNodes,
    parameter logic        [MaxNodes-1:0][GroupWidth-1:0] NodeGroups = RefNodeGroups
) (
    input logic tck_i,
    input logic rst_ni,

    // Source
    input  logic                 src_valid_i,
    input  logic                 src_first_i,
    input  logic [WordWidth-1:0] src_data_i,
    output logic                 src_ready_o,

    // Sink
    output logic                 sink_valid_o,
    output logic                 sink_first_o,
    output logic [WordWidth-1:0] sink_data_o,

    // Sticky host flags
    output logic err_o,

    // Ring
    output kl_ssn_word_t ring_o,
    input  kl_ssn_word_t ring_i
);

  // Reject node counts outside the ring
  if (NumNodes < 1 || NumNodes > MaxNodes) begin : gen_bad_nodes
    $error("kl_ssn_host: NumNodes out of range");
  end

  localparam logic [WordIdxWidth-1:0] LastWord = WordIdxWidth'(SlotWords - 1);
  localparam logic [FrameIdxWidth-1:0] FreePosition = FrameIdxWidth'(FrameSlots - 1);
  localparam logic [NodeIdxWidth-1:0] LastNode = NodeIdxWidth'(NumNodes - 1);
  localparam logic [MaxNodes-1:0] PresentNodes = MaxNodes'((1 << NumNodes) - 1);
  localparam logic [HostWaitWidth-1:0] WaitCountMax = '1;
  localparam logic [FramingCountWidth-1:0] FramingCountMax = '1;

  // Raw kind values, because a header can carry any kind
  localparam logic [KindWidth-1:0] RawSeed = KindWidth'(KindSeed);
  localparam logic [KindWidth-1:0] RawWrite = KindWidth'(KindWrite);
  localparam logic [KindWidth-1:0] RawRead = KindWidth'(KindRead);
  localparam logic [KindWidth-1:0] RawCollect = KindWidth'(KindCollect);
  localparam logic [KindWidth-1:0] RawFlush = KindWidth'(KindFlush);
  localparam logic [KindWidth-1:0] RawResult = KindWidth'(KindResult);
  localparam logic [KindWidth-1:0] RawSignature = KindWidth'(KindSignature);
  localparam logic [KindWidth-1:0] RawError = KindWidth'(KindError);

  // Register fields
  localparam int unsigned NodesGroupLsb = 8;

  // Find the nodes an address reaches, none for the host or outside the ring
  function automatic logic [MaxNodes-1:0] members(input logic [AddrWidth-1:0] addr);
    logic [MaxNodes-1:0] mask;
    mask = '0;
    for (int k = 0; k < NumNodes; k++) begin
      if (addr == AddrWidth'(k)) mask[k] = 1'b1;
      if (addr == AddrGroupBase + AddrWidth'(NodeGroups[k]) && addr != AddrHost) mask[k] = 1'b1;
    end
    return mask;
  endfunction

  // Build the value of NODES
  function automatic logic [HostDataWidth-1:0] nodes_value();
    logic [HostDataWidth-1:0] value;
    value = HostDataWidth'(NumNodes);
    for (int k = 0; k < NumNodes; k++) begin
      value[NodesGroupLsb+GroupWidth*k+:GroupWidth] = NodeGroups[k];
    end
    return value;
  endfunction

  localparam logic [HostDataWidth-1:0] NodesValue = nodes_value();

  // Give each node of the ring its two credits at reset
  function automatic logic [MaxNodes-1:0][CreditWidth-1:0] reset_credits();
    logic [MaxNodes-1:0][CreditWidth-1:0] credits;
    credits = '0;
    for (int k = 0; k < NumNodes; k++) credits[k] = CreditWidth'(SeedCredits);
    return credits;
  endfunction

  localparam logic [MaxNodes-1:0][CreditWidth-1:0] CreditsReset = reset_credits();

  // Slots the scheduler can send
  typedef enum logic [2:0] {
    SendFree,
    SendReserved,
    SendUnknownKind,
    SendBadAddress,
    SendHostAccess,
    SendRequest,
    SendTimeout,
    SendWait
  } send_e;

  // What the tail makes of the slot at its input
  typedef enum logic [1:0] {
    TailDrop,
    TailPass,
    TailStray
  } tail_e;

  // Source buffers
  logic                                                        head_valid;
  kl_ssn_slot_t                                                head;
  logic                                                        head_pop;
  logic                                                        framing_error;

  // Ring output
  logic               [     WordIdxWidth-1:0]                  word_q;
  logic               [     WordIdxWidth-1:0]                  word_d;
  logic                                                        decide;
  kl_ssn_word_t                                                ring_q;
  kl_ssn_word_t                                                ring_d;
  logic               [        SlotWords-2:0][  WordWidth-1:0] shift_q;
  logic               [        SlotWords-2:0][  WordWidth-1:0] shift_d;

  // Schedule
  logic               [    FrameIdxWidth-1:0]                  frame_q;
  logic               [     NodeIdxWidth-1:0]                  pointer_q;
  logic               [     NodeIdxWidth-1:0]                  pointer_d;
  logic               [         MaxNodes-1:0]                  owing;
  logic               [         MaxNodes-1:0]                  has_credit;
  logic               [     NodeIdxWidth-1:0]                  reserved_node;
  logic                                                        reserved_due;
  send_e                                                       send;
  kl_ssn_slot_t                                                out_slot;

  // Head checks
  logic               [        KindWidth-1:0]                  head_kind;
  logic               [        AddrWidth-1:0]                  head_addr;
  logic               [         MaxNodes-1:0]                  targets;
  logic                                                        to_host;
  logic                                                        is_request;
  logic                                                        is_access;
  logic                                                        is_seed;
  logic                                                        head_can_go;
  logic               [        OwedWidth-1:0]                  owe_amount;
  logic                                                        waiting;
  logic                                                        wait_over;
  logic               [    HostWaitWidth-1:0]                  wait_count_q;
  logic               [    HostWaitWidth-1:0]                  wait_count_d;

  // Host register access
  logic               [     RegAddrWidth-1:0]                  reg_addr;
  logic                                                        reg_write;
  logic                                                        reg_mapped;
  logic                                                        reg_read_only;
  logic                                                        reg_error;
  logic               [    HostDataWidth-1:0]                  reg_value;
  logic               [    HostDataWidth-1:0]                  credits_value;
  logic                                                        flags_write;
  logic                                                        wait_limit_write;
  kl_ssn_result_tag_t                                          result_tag;
  kl_ssn_error_tag_t                                           error_tag;

  // Credits and owed responses
  logic               [         MaxNodes-1:0]                  seed_take;
  logic               [         MaxNodes-1:0]                  owe_add;
  logic               [         MaxNodes-1:0]                  credit_return;
  logic               [         MaxNodes-1:0]                  owed_return;
  logic               [         MaxNodes-1:0][CreditWidth-1:0] credit_q;
  logic               [         MaxNodes-1:0][CreditWidth-1:0] credit_d;
  logic               [         MaxNodes-1:0][  OwedWidth-1:0] owed_q;
  logic               [         MaxNodes-1:0][  OwedWidth-1:0] owed_d;

  // Tail
  kl_ssn_header_t                                              tail_header;
  logic               [        KindWidth-1:0]                  tail_kind;
  logic                                                        tail_response;
  logic                                                        tail_stray;
  tail_e                                                       tail_mode_q;
  tail_e                                                       tail_mode_d;
  logic               [     WordIdxWidth-1:0]                  tail_word_q;
  logic               [        KindWidth-1:0]                  stray_kind_q;
  logic               [        AddrWidth-1:0]                  stray_addr_q;
  logic               [        WordWidth-1:0]                  stray_tag_q;
  logic                                                        sink_valid_q;
  logic                                                        sink_valid_d;
  logic                                                        sink_first_q;
  logic               [        WordWidth-1:0]                  sink_data_q;
  logic               [        WordWidth-1:0]                  sink_data_d;

  // Host registers
  logic               [         NumFlags-1:0]                  flags_q;
  logic               [         NumFlags-1:0]                  flags_d;
  logic               [         NumFlags-1:0]                  flags_set;
  logic               [FramingCountWidth-1:0]                  framing_count_q;
  logic               [    HostWaitWidth-1:0]                  wait_limit_q;

  // Assemble slots from the source
  kl_ssn_host_src u_src (
      .tck_i          (tck_i),
      .rst_ni         (rst_ni),
      .src_valid_i    (src_valid_i),
      .src_first_i    (src_first_i),
      .src_data_i     (src_data_i),
      .src_ready_o    (src_ready_o),
      .head_valid_o   (head_valid),
      .head_o         (head),
      .head_pop_i     (head_pop),
      .framing_error_o(framing_error)
  );

  // Count the words on the ring output
  // The count starts at the last word, so the first cycle after reset
  // decides the first slot.
  assign decide = word_q == LastWord;
  assign word_d = decide ? '0 : word_q + WordIdxWidth'(1);

  // Flag the nodes that owe or hold a credit
  always_comb begin
    for (int k = 0; k < MaxNodes; k++) begin
      owing[k]      = owed_q[k] != '0;
      has_credit[k] = credit_q[k] != '0;
    end
  end

  // Find the owing node for a reserved slot
  always_comb begin
    logic [NodeIdxWidth:0] candidate;
    logic                  found;
    reserved_node = '0;
    found         = 1'b0;
    for (int offset = 0; offset < NumNodes; offset++) begin
      candidate = (NodeIdxWidth + 1)'(pointer_q) + (NodeIdxWidth + 1)'(offset);
      if (candidate >= (NodeIdxWidth + 1)'(NumNodes)) begin
        candidate = candidate - (NodeIdxWidth + 1)'(NumNodes);
      end
      if (!found && owing[candidate[NodeIdxWidth-1:0]]) begin
        found         = 1'b1;
        reserved_node = candidate[NodeIdxWidth-1:0];
      end
    end
  end

  assign reserved_due = frame_q inside {FrameIdxWidth'(3), FrameIdxWidth'(7), FrameIdxWidth'(11)}
                        && owing != '0;
  assign pointer_d = reserved_node == LastNode ? '0 : reserved_node + NodeIdxWidth'(1);

  // Check the head slot
  assign head_kind = KindWidth'(head.header.kind);
  assign head_addr = head.header.addr;
  assign targets = members(head_addr);
  assign to_host = head_addr == AddrHost;
  assign is_request = head_kind inside {[RawSeed : RawFlush]};
  assign is_access = head_kind inside {RawWrite, RawRead};
  assign is_seed = head_kind == RawSeed;

  // A SEED needs a credit at every target, a command a target that owes nothing
  assign head_can_go = is_seed ? (targets & ~has_credit) == '0 : (targets & owing) == '0;

  assign owe_amount = head_kind == RawCollect
      ? OwedWidth'(head.tag[2*IntervalWidth-1:IntervalWidth]) + OwedWidth'(1) : OwedWidth'(1);

  // Time the wait at the head
  // The count is 1 from the edge after the first refused decision, so it is
  // nonzero exactly while the head waits.
  assign waiting = wait_count_q != '0;
  assign wait_over = wait_count_q >= wait_limit_q;

  // Decide the next slot
  always_comb begin
    send = SendFree;
    if (frame_q == FreePosition) begin
      send = SendFree;
    end else if (reserved_due) begin
      send = SendReserved;
    end else if (head_valid) begin
      if (!is_request || (to_host && !is_access)) begin
        send = SendUnknownKind;
      end else if (!to_host && targets == '0) begin
        send = SendBadAddress;
      end else if (to_host) begin
        send = SendHostAccess;
      end else if (head_can_go) begin
        send = SendRequest;
      end else if (wait_over) begin
        send = SendTimeout;
      end else begin
        send = SendWait;
      end
    end
  end

  assign head_pop = decide && send inside {SendUnknownKind, SendBadAddress, SendHostAccess,
                                           SendRequest, SendTimeout};

  always_comb begin
    wait_count_d = wait_count_q;
    if (head_pop) begin
      wait_count_d = '0;
    end else if (decide && send == SendWait && !waiting) begin
      wait_count_d = HostWaitWidth'(1);
    end else if (waiting && wait_count_q != WaitCountMax) begin
      wait_count_d = wait_count_q + HostWaitWidth'(1);
    end
  end

  // Decode the host register access
  assign reg_addr = head.tag[RegAddrWidth-1:0];
  assign reg_write = head_kind == RawWrite;
  assign reg_mapped = reg_addr inside {HostRegId, HostRegFlags, HostRegFramingCount,
                                       HostRegWaitLimit, HostRegCredits, HostRegOwing,
                                       HostRegNodes};
  assign reg_read_only = !(reg_addr inside {HostRegFlags, HostRegWaitLimit});
  assign reg_error = !reg_mapped || (reg_write && reg_read_only);
  assign flags_write = decide && send == SendHostAccess && reg_write && reg_addr == HostRegFlags;
  assign wait_limit_write = decide && send == SendHostAccess && reg_write
                            && reg_addr == HostRegWaitLimit;

  always_comb begin
    credits_value = '0;
    for (int k = 0; k < MaxNodes; k++) begin
      credits_value[CreditWidth*k+:CreditWidth] = credit_q[k];
    end
  end

  always_comb begin
    case (reg_addr)
      HostRegId: reg_value = HostId;
      HostRegFlags: reg_value = HostDataWidth'(flags_q);
      HostRegFramingCount: reg_value = HostDataWidth'(framing_count_q);
      HostRegWaitLimit: reg_value = HostDataWidth'(wait_limit_q);
      HostRegCredits: reg_value = credits_value;
      HostRegOwing: reg_value = HostDataWidth'(owing);
      HostRegNodes: reg_value = NodesValue;
      default: reg_value = '0;
    endcase
  end

  // Make the slot to send
  always_comb begin
    result_tag        = '0;
    result_tag.answer = reg_write ? AnswerWrite : AnswerRead;
    result_tag.code   = reg_error ? CodeSlverr : CodeOk;
    result_tag.addr   = reg_addr;

    error_tag         = '0;
    error_tag.kind    = kl_ssn_kind_e'(head_kind);
    error_tag.addr    = head_addr;
    case (send)
      SendUnknownKind: error_tag.code = ErrUnknownKind;
      SendBadAddress:  error_tag.code = ErrBadAddress;
      default:         error_tag.code = ErrHostTimeout;
    endcase

    out_slot             = '0;
    out_slot.header.kind = KindEmpty;
    out_slot.header.addr = AddrHost;
    case (send)
      SendReserved: begin
        out_slot.header.addr = AddrWidth'(reserved_node);
      end
      SendUnknownKind, SendBadAddress, SendTimeout: begin
        out_slot.header.kind         = KindError;
        out_slot.tag                 = error_tag;
        out_slot.data[WordWidth-1:0] = head.tag;
      end
      SendHostAccess: begin
        out_slot.header.kind = KindResult;
        out_slot.tag         = result_tag;
        if (!reg_write) out_slot.data[HostDataWidth-1:0] = reg_value;
      end
      SendRequest: begin
        out_slot.header.kind = head.header.kind;
        out_slot.header.addr = head_addr;
        out_slot.tag         = head.tag;
        out_slot.data        = head.data;
      end
      default: ;
    endcase
  end

  // Send the slot one word a cycle
  always_comb begin
    if (decide) begin
      ring_d.first = 1'b1;
      ring_d.data  = out_slot.header;
      shift_d      = {out_slot.data, out_slot.tag};
    end else begin
      ring_d.first = 1'b0;
      ring_d.data  = shift_q[0];
      shift_d      = shift_q >> WordWidth;
    end
  end

  // Advance the schedule
  always_ff @(posedge tck_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q       <= LastWord;
      ring_q       <= '0;
      frame_q      <= '0;
      pointer_q    <= '0;
      wait_count_q <= '0;
    end else begin
      word_q       <= word_d;
      ring_q       <= ring_d;
      wait_count_q <= wait_count_d;
      if (decide) frame_q <= frame_q + FrameIdxWidth'(1);
      if (decide && send == SendReserved) pointer_q <= pointer_d;
    end
  end

  // Hold the words still to send
  // The shift register is loaded at every decision before it is read, so it
  // needs no reset.
  always_ff @(posedge tck_i) begin
    shift_q <= shift_d;
  end

  // Classify the slot at the tail
  assign tail_header = ring_i.data;
  assign tail_kind = KindWidth'(tail_header.kind);
  assign tail_response = tail_kind inside {RawResult, RawSignature, RawError};
  assign tail_stray = tail_kind inside {[RawSeed : RawFlush]} && tail_header.addr < AddrGroupBase;

  // Return credits and owed responses at every header
  always_comb begin
    credit_return = '0;
    owed_return   = '0;
    if (ring_i.first) begin
      credit_return = tail_header.credit & PresentNodes;
      for (int k = 0; k < NumNodes; k++) begin
        owed_return[k] = tail_kind inside {RawResult, RawSignature}
                         && tail_header.addr == AddrWidth'(k);
      end
    end
  end

  // Count credits and owed responses
  // A change from the head and one from the tail on the same edge both apply.
  always_comb begin
    for (int k = 0; k < MaxNodes; k++) begin
      seed_take[k] = decide && send == SendRequest && is_seed && targets[k];
      owe_add[k]   = decide && send == SendRequest && !is_seed && targets[k];
      credit_d[k]  = credit_q[k] + CreditWidth'(credit_return[k]) - CreditWidth'(seed_take[k]);
      owed_d[k]    = owed_q[k] - OwedWidth'(owed_return[k]) + (owe_add[k] ? owe_amount : '0);
    end
  end

  always_ff @(posedge tck_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CreditsReset;
      owed_q   <= '0;
    end else begin
      credit_q <= credit_d;
      owed_q   <= owed_d;
    end
  end

  // Pass responses and turn stray requests into errors
  always_comb begin
    tail_mode_d  = tail_mode_q;
    sink_valid_d = 1'b0;
    sink_data_d  = '0;
    if (ring_i.first) begin
      tail_mode_d = TailDrop;
      if (tail_response) begin
        tail_mode_d  = TailPass;
        sink_valid_d = 1'b1;
        sink_data_d  = ring_i.data;
      end else if (tail_stray) begin
        tail_mode_d  = TailStray;
        sink_valid_d = 1'b1;
        sink_data_d  = {tail_header.credit, RawError, AddrHost};
      end
    end else begin
      if (tail_mode_q == TailPass) begin
        sink_valid_d = 1'b1;
        sink_data_d  = ring_i.data;
      end
      if (tail_mode_q == TailStray) begin
        sink_valid_d = 1'b1;
        if (tail_word_q == WordIdxWidth'(1)) begin
          sink_data_d = {ErrStray, 4'b0, stray_kind_q, stray_addr_q};
        end
        if (tail_word_q == WordIdxWidth'(2)) sink_data_d = stray_tag_q;
      end
      if (tail_word_q == LastWord) tail_mode_d = TailDrop;
    end
  end

  always_ff @(posedge tck_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_mode_q  <= TailDrop;
      tail_word_q  <= '0;
      sink_valid_q <= 1'b0;
      sink_first_q <= 1'b0;
      sink_data_q  <= '0;
    end else begin
      tail_mode_q  <= tail_mode_d;
      tail_word_q  <= ring_i.first ? WordIdxWidth'(1) : tail_word_q + WordIdxWidth'(1);
      sink_valid_q <= sink_valid_d;
      sink_first_q <= sink_valid_d && ring_i.first;
      sink_data_q  <= sink_data_d;
    end
  end

  // Hold the stray request's header fields and tag
  // These flops are read only in the words of a stray slot that follow the
  // header that loaded them, so they need no reset.
  always_ff @(posedge tck_i) begin
    if (ring_i.first) begin
      stray_kind_q <= tail_kind;
      stray_addr_q <= tail_header.addr;
    end
    if (tail_word_q == WordIdxWidth'(1)) stray_tag_q <= ring_i.data;
  end

  // Update the host registers
  // A flag event beats a write that clears the same flag on the same edge.
  always_comb begin
    flags_set                  = '0;
    flags_set[FlagFraming]     = framing_error;
    flags_set[FlagUnknownKind] = decide && send == SendUnknownKind;
    flags_set[FlagBadAddress]  = decide && send == SendBadAddress;
    flags_set[FlagHostTimeout] = decide && send == SendTimeout;
    flags_set[FlagStray]       = ring_i.first && tail_stray;

    flags_d                    = flags_q;
    if (flags_write) flags_d = flags_q & ~head.data[NumFlags-1:0];
    flags_d = flags_d | flags_set;
  end

  always_ff @(posedge tck_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q         <= '0;
      framing_count_q <= '0;
      wait_limit_q    <= HostWaitReset;
    end else begin
      flags_q <= flags_d;
      if (framing_error && framing_count_q != FramingCountMax) begin
        framing_count_q <= framing_count_q + FramingCountWidth'(1);
      end
      if (wait_limit_write) wait_limit_q <= head.data[HostWaitWidth-1:0];
    end
  end

  // Drive the outputs
  assign ring_o       = ring_q;
  assign sink_valid_o = sink_valid_q;
  assign sink_first_o = sink_first_q;
  assign sink_data_o  = sink_data_q;
  assign err_o        = flags_q != '0;

  /* verilator lint_off SYNCASYNCNET */

  // Check the ring output
  `KL_ASSERT(SlotEverySixCycles_A, ring_o.first |=> !ring_o.first [* 5] ##1 ring_o.first, tck_i,
             rst_ni)
  `KL_ASSERT(FirstSlotAfterReset_A, $rose(rst_ni) |=> ring_o.first, tck_i, rst_ni)
  `KL_ASSERT(HeaderNoCredit_A, ring_o.first |-> ring_o.data[WordWidth-1-:MaxNodes] == '0, tck_i,
             rst_ni)

  // Check the source and sink ports in reset
  `KL_ASSERT(SrcReadyLowInReset_A, !rst_ni |-> !src_ready_o, tck_i, 1'b1)
  `KL_ASSERT(SinkValidLowInReset_A, !rst_ni |-> !sink_valid_o, tck_i, 1'b1)
  `KL_ASSERT(SinkFirstIsValid_A, sink_first_o |-> sink_valid_o, tck_i, rst_ni)

  // Check the counters
  for (genvar k = 0; k < MaxNodes; k++) begin : gen_node_checks
    `KL_ASSERT(CreditBounded_A, credit_q[k] <= CreditWidth'(SeedCredits), tck_i, rst_ni)
    `KL_ASSERT(CreditNoOverflow_A,
               credit_return[k] && !seed_take[k] |-> credit_q[k] < CreditWidth'(SeedCredits), tck_i,
               rst_ni)
    `KL_ASSERT(CreditNotBelowZero_A, seed_take[k] |-> credit_q[k] != '0, tck_i, rst_ni)
    `KL_ASSERT(OwedNotBelowZero_A, owed_return[k] |-> owed_q[k] != '0, tck_i, rst_ni)
  end

  `KL_ASSERT(AbsentNodesIdle_A, ((has_credit | owing) & ~PresentNodes) == '0, tck_i, rst_ni)

  // Check the scheduler
  `KL_ASSERT(SeedOnlyWithCredit_A, (seed_take & ~has_credit) == '0, tck_i, rst_ni)
  `KL_ASSERT(CommandOnlyToIdle_A, (owe_add & owing) == '0, tck_i, rst_ni)
  `KL_ASSERT(RequestInRing_A,
             decide && send == SendRequest |-> targets != '0 && (targets & ~PresentNodes) == '0,
             tck_i, rst_ni)
  `KL_ASSERT(FreeAtPosition15_A, decide && frame_q == FreePosition |-> send == SendFree, tck_i,
             rst_ni)
  `KL_ASSERT(ReservedForOwing_A, decide && send == SendReserved |-> owing[reserved_node], tck_i,
             rst_ni)
  `KL_ASSERT(PointerInRing_A, 32'(pointer_q) < NumNodes, tck_i, rst_ni)
  `KL_ASSERT(WaitOnlyWithHead_A, waiting |-> head_valid, tck_i, rst_ni)
  `KL_ASSERT(TimeoutAfterLimit_A, decide && send == SendTimeout |-> wait_count_q >= wait_limit_q,
             tck_i, rst_ni)

  // Check the host registers
  `KL_ASSERT(ErrMatchesFlags_A, err_o == (flags_q != '0), tck_i, rst_ni)
  `KL_ASSERT(FlagsStickUnlessCleared_A, !flags_write |=> (flags_q & $past(flags_q)) == $past
                                        (flags_q), tck_i, rst_ni)

  // Cover every outcome at the head and the tail
  `KL_COVER(UnknownKindRefused_C, decide && send == SendUnknownKind, tck_i, rst_ni)
  `KL_COVER(BadAddressRefused_C, decide && send == SendBadAddress, tck_i, rst_ni)
  `KL_COVER(HostAccess_C, decide && send == SendHostAccess, tck_i, rst_ni)
  `KL_COVER(SeedSent_C, decide && send == SendRequest && is_seed, tck_i, rst_ni)
  `KL_COVER(CommandSent_C, decide && send == SendRequest && !is_seed, tck_i, rst_ni)
  `KL_COVER(GroupSeedSent_C,
            decide && send == SendRequest && is_seed && head_addr >= AddrGroupBase, tck_i, rst_ni)
  `KL_COVER(HeadWaits_C, decide && send == SendWait, tck_i, rst_ni)
  `KL_COVER(HeadTimedOut_C, decide && send == SendTimeout, tck_i, rst_ni)
  `KL_COVER(ReservedSent_C, decide && send == SendReserved, tck_i, rst_ni)
  `KL_COVER(FreeSent_C, decide && send == SendFree, tck_i, rst_ni)
  `KL_COVER(FreeWhileHeadWaits_C, decide && send == SendFree && waiting, tck_i, rst_ni)
  `KL_COVER(StrayAtTail_C, ring_i.first && tail_stray, tck_i, rst_ni)
  `KL_COVER(CreditAndTakeTogether_C, |(seed_take & credit_return), tck_i, rst_ni)
  `KL_COVER(FlagSetAndCleared_C, flags_write && flags_set != '0, tck_i, rst_ni)

  /* verilator lint_on SYNCASYNCNET */

endmodule
