// Streaming-scan network test plan cover points

module kl_ssn_cover
  import kl_ssn_pkg::*;
#(
    parameter int unsigned NumNodes = RefNumNodes
) (
    input logic tck_i,
    input logic rst_ni,
    input logic [NumNodes-1:0] core_rst_ni,
    input logic [NumNodes-1:0] trst_ni,
    input logic ssn_en_i,

    // Source and sink ports
    input logic                 src_valid_i,
    input logic                 src_first_i,
    input logic [WordWidth-1:0] src_data_i,
    input logic                 src_ready_i,
    input logic                 sink_valid_i,
    input logic                 sink_first_i,
    input logic [WordWidth-1:0] sink_data_i,

    // Slot stream from the host output through every node to the host input
    input kl_ssn_word_t [NumNodes:0] ring_i,

    // TDR ports of the instances
    input logic [NumNodes-1:0] capture_dr_i,
    input logic [NumNodes-1:0] shift_dr_i,
    input logic [NumNodes-1:0] update_dr_i,
    input logic [NumNodes-1:0] sel_access_i,
    input logic [NumNodes-1:0] sel_seed_i,
    input logic [NumNodes-1:0] tdo_i
);

  localparam int unsigned Hops = NumNodes + 1;
  localparam int unsigned SeedPendingBit = 0;
  localparam int unsigned AccessPendingBit = 32;
  localparam int unsigned NoSlot = SlotWords;
  // Edges from a rise of ssn_en_i to the first capture: the select changes
  // on one edge and the capture follows on the next, seen here one sample later
  localparam int unsigned RiseCaptureEdges = 4;

  typedef enum int unsigned {
    MeetCreditAtDecision,
    MeetOwedAtDecision,
    MeetWaitLimitGoes,
    MeetFixedEmptyWhileWaiting,
    MeetTakeAndReturn,
    MeetFlushInSeedTransfer,
    MeetFlushAtChip,
    MeetFlushThenSeed,
    MeetUpdatedSeedTimeout,
    MeetSeedAtUpdate,
    MeetResponseTakesRequest,
    MeetEnFallInAccess,
    MeetEnPulseKept,
    MeetEnRiseWithWork,
    MeetResetInTransfer,
    MeetResetAtUpdate
  } meet_case_e;

  typedef enum int unsigned {
    EnFall,
    EnRise
  } en_change_e;

  typedef enum int unsigned {
    ResetNetwork,
    ResetCore,
    ResetTap
  } reset_kind_e;

  typedef enum int unsigned {
    WorkPush,
    WorkCommand
  } work_e;

  typedef enum int unsigned {
    FillReserved,
    FillFree
  } fill_e;

  typedef enum int unsigned {
    CreditZero,
    CreditSeedWaits
  } credit_case_e;

  // A source slot on its way to the head of the host
  typedef struct {
    logic [WordWidth-1:0] header;
    logic [WordWidth-1:0] tag;
    logic [DataWidth-1:0] data;
    longint unsigned      complete;
  } source_slot_t;

  // Sampled values
  logic [KindWidth-1:0] request_kind;
  logic [AddrWidth-1:0] request_addr;
  logic [KindWidth-1:0] response_kind;
  logic [AddrWidth-1:0] response_source;
  logic [1:0] result_answer;
  logic [1:0] result_code;
  logic [1:0] signature_code;
  logic [3:0] error_code;
  fill_e fill_case;
  credit_case_e credit_case;
  meet_case_e meet_case;
  en_change_e en_change;
  work_e work;
  reset_kind_e reset_kind;

  covergroup request_cg;
    kind: coverpoint request_kind {
      bins seed = {KindSeed};
      bins write = {KindWrite};
      bins read = {KindRead};
      bins collect = {KindCollect};
      bins configure = {KindConfig};
      bins flush = {KindFlush};
    }
    target: coverpoint request_addr {
      bins node0 = {4'h0};
      bins node1 = {4'h1};
      bins node2 = {4'h2};
      bins node3 = {4'h3};
      bins node4 = {4'h4};
      bins node5 = {4'h5};
      bins node6 = {4'h6};
      bins node7 = {4'h7};
      bins group0 = {4'h8};
      bins group1 = {4'h9};
      bins host = {AddrHost};
    }
  endgroup

  covergroup response_cg;
    kind: coverpoint response_kind {
      bins result = {KindResult}; bins signature = {KindSignature}; bins error = {KindError};
    }
    source: coverpoint response_source {
      bins node0 = {4'h0};
      bins node1 = {4'h1};
      bins node2 = {4'h2};
      bins node3 = {4'h3};
      bins node4 = {4'h4};
      bins node5 = {4'h5};
      bins node6 = {4'h6};
      bins node7 = {4'h7};
      bins host = {AddrHost};
    }
  endgroup

  covergroup result_cg;
    answer: coverpoint result_answer {
      bins write = {AnswerWrite};
      bins read = {AnswerRead};
      bins configure = {AnswerConfig};
      bins flush = {AnswerFlush};
    }
    code: coverpoint result_code {
      bins ok = {CodeOk}; bins slverr = {CodeSlverr}; bins dropped = {CodeDropped}; bins timeout = {CodeTimeout};
    }
  endgroup

  covergroup signature_cg;
    code: coverpoint signature_code {
      bins ok = {CodeOk}; bins slverr = {CodeSlverr}; bins dropped = {CodeDropped}; bins timeout = {CodeTimeout};
    }
  endgroup

  covergroup error_cg;
    code: coverpoint error_code {
      bins unknown_kind = {ErrUnknownKind};
      bins bad_address = {ErrBadAddress};
      bins host_timeout = {ErrHostTimeout};
      bins stray = {ErrStray};
      bins seed_lost = {ErrSeedLost};
      bins seed_timeout = {ErrSeedTimeout};
      bins seed_flushed = {ErrSeedFlushed};
    }
  endgroup

  covergroup empty_cg;
    filled: coverpoint fill_case {bins reserved = {FillReserved}; bins free = {FillFree};}
  endgroup

  covergroup credit_cg;
    state: coverpoint credit_case {bins zero = {CreditZero}; bins seed_waits = {CreditSeedWaits};}
  endgroup

  covergroup meet_cg;
    meet: coverpoint meet_case {
      bins credit_at_decision = {MeetCreditAtDecision};
      bins owed_at_decision = {MeetOwedAtDecision};
      bins wait_limit_goes = {MeetWaitLimitGoes};
      bins fixed_empty_while_waiting = {MeetFixedEmptyWhileWaiting};
      bins take_and_return = {MeetTakeAndReturn};
      bins flush_in_seed_transfer = {MeetFlushInSeedTransfer};
      bins flush_at_chip = {MeetFlushAtChip};
      bins flush_then_seed = {MeetFlushThenSeed};
      bins updated_seed_timeout = {MeetUpdatedSeedTimeout};
      bins seed_at_update = {MeetSeedAtUpdate};
      bins response_takes_request = {MeetResponseTakesRequest};
      bins en_fall_in_access = {MeetEnFallInAccess};
      bins en_pulse_kept = {MeetEnPulseKept};
      bins en_rise_with_work = {MeetEnRiseWithWork};
      bins reset_in_transfer = {MeetResetInTransfer};
      bins reset_at_update = {MeetResetAtUpdate};
    }
  endgroup

  covergroup enable_cg;
    change: coverpoint en_change {bins fall = {EnFall}; bins rise = {EnRise};}
    during: coverpoint work {bins push = {WorkPush}; bins command = {WorkCommand};}
    change_x_during: cross change, during;
  endgroup

  covergroup reset_cg;
    alone: coverpoint reset_kind {
      bins network = {ResetNetwork}; bins core = {ResetCore}; bins tap = {ResetTap};
    }
    during: coverpoint work {bins push = {WorkPush}; bins command = {WorkCommand};}
    alone_x_during: cross alone, during;
  endgroup

  request_cg   request_cov = new;
  response_cg  response_cov = new;
  result_cg    result_cov = new;
  signature_cg signature_cov = new;
  error_cg     error_cov = new;
  empty_cg     empty_cov = new;
  credit_cg    credit_cov = new;
  meet_cg      meet_cov = new;
  enable_cg    enable_cov = new;
  reset_cg     reset_cov = new;

  function automatic void meet_seen(input meet_case_e value);
    meet_case = value;
    meet_cov.sample();
  endfunction

  function automatic void credit_seen(input credit_case_e value);
    credit_case = value;
    credit_cov.sample();
  endfunction

  function automatic void enable_seen(input en_change_e change, input work_e during);
    en_change = change;
    work = during;
    enable_cov.sample();
  endfunction

  function automatic void reset_seen(input reset_kind_e kind, input work_e during);
    reset_kind = kind;
    work = during;
    reset_cov.sample();
  endfunction

  // Nodes that an address reaches
  function automatic logic [NumNodes-1:0] members(input logic [AddrWidth-1:0] addr);
    logic [NumNodes-1:0] nodes = '0;
    if (addr < AddrGroupBase) begin
      if (32'(addr) < NumNodes) nodes[addr[NodeIdxWidth-1:0]] = 1'b1;
    end else if (addr != AddrHost) begin
      for (int unsigned k = 0; k < NumNodes; k++) begin
        if (RefNodeGroups[k] == GroupWidth'(addr - AddrGroupBase)) nodes[k] = 1'b1;
      end
    end
    return nodes;
  endfunction

  function automatic logic [KindWidth-1:0] kind_of(input logic [WordWidth-1:0] header);
    return header[7:4];
  endfunction

  function automatic logic [AddrWidth-1:0] addr_of(input logic [WordWidth-1:0] header);
    return header[3:0];
  endfunction

  function automatic logic [NumNodes-1:0] credit_of(input logic [WordWidth-1:0] header);
    return header[8+:NumNodes];
  endfunction

  function automatic bit is_request(input logic [KindWidth-1:0] kind);
    return kind inside {KindSeed, KindWrite, KindRead, KindCollect, KindConfig, KindFlush};
  endfunction

  function automatic bit is_command(input logic [KindWidth-1:0] kind);
    return kind inside {KindWrite, KindRead, KindCollect, KindConfig, KindFlush};
  endfunction

  function automatic bit is_response(input logic [KindWidth-1:0] kind);
    return kind inside {KindResult, KindSignature, KindError};
  endfunction

  longint unsigned cycle = 0;

  // Slot stream at every hop
  int unsigned word_index[Hops];
  logic [WordWidth-1:0] hop_words[Hops][SlotWords];
  logic [WordWidth-1:0] last_header[Hops];
  bit header_now[Hops];

  // Host view rebuilt from the slots: credits, owed responses, frame and head
  int unsigned credits[NumNodes];
  int unsigned owed[NumNodes];
  int unsigned credits_then[NumNodes];
  int unsigned owed_then[NumNodes];
  bit tail_header_then = 1'b0;
  logic [WordWidth-1:0] tail_word_then = '0;
  longint unsigned slots_sent = 0;
  longint unsigned wait_limit = longint'(HostWaitReset);
  source_slot_t head_queue[$];
  source_slot_t assembling;
  int unsigned source_words = NoSlot;
  bit head_waiting = 1'b0;
  longint unsigned head_wait_start = 0;
  logic [WordWidth-1:0] sent_header_before = '0;

  // Transfers seen at every instance port
  bit in_transfer[NumNodes];
  bit transfer_seed[NumNodes];
  int unsigned shifts[NumNodes];
  bit seed_unconfirmed[NumNodes];
  bit seed_pending_seen[NumNodes];
  bit access_unresulted[NumNodes];

  // ssn_en_i and reset history
  bit en_before = 1'b0;
  bit rst_before = 1'b0;
  logic [NumNodes-1:0] core_before = '1;
  logic [NumNodes-1:0] tap_before = '1;
  logic [NumNodes-1:0] busy_since_fall = '0;
  logic [NumNodes-1:0] rise_watch = '0;
  int unsigned rise_age = 0;

  // Sink slot
  int unsigned sink_index = NoSlot;
  logic [WordWidth-1:0] sink_words[SlotWords];

  function automatic void clear_network();
    for (int unsigned k = 0; k < NumNodes; k++) begin
      credits[k] = SeedCredits;
      owed[k] = 0;
      credits_then[k] = SeedCredits;
      owed_then[k] = 0;
      in_transfer[k] = 1'b0;
      shifts[k] = 0;
      seed_unconfirmed[k] = 1'b0;
      seed_pending_seen[k] = 1'b0;
      access_unresulted[k] = 1'b0;
    end
    for (int unsigned h = 0; h < Hops; h++) begin
      word_index[h] = NoSlot;
      last_header[h] = '0;
      header_now[h] = 1'b0;
    end
    tail_header_then = 1'b0;
    slots_sent = 0;
    wait_limit = longint'(HostWaitReset);
    head_queue.delete();
    source_words = NoSlot;
    head_waiting = 1'b0;
    sent_header_before = '0;
    sink_index = NoSlot;
    busy_since_fall = '0;
    rise_watch = '0;
  endfunction

  initial clear_network();

  // Work of a node: seeds held or in flight, and commands owing
  function automatic bit pushing(input int unsigned k);
    return credits[k] < SeedCredits || (in_transfer[k] && transfer_seed[k]) || seed_unconfirmed[k];
  endfunction

  function automatic bit commanding(input int unsigned k);
    return owed[k] != 0 || (in_transfer[k] && !transfer_seed[k]) || access_unresulted[k];
  endfunction

  function automatic bit in_access(input int unsigned k);
    return in_transfer[k] || seed_unconfirmed[k] || access_unresulted[k];
  endfunction

  // Source assembly as the specification frames it
  function automatic void source_word();
    if (src_first_i) begin
      assembling.header = src_data_i;
      source_words = 1;
    end else if (source_words < SlotWords) begin
      if (source_words == 1) assembling.tag = src_data_i;
      else assembling.data[WordWidth*(source_words-2)+:WordWidth] = src_data_i;
      source_words++;
      if (source_words == SlotWords) begin
        assembling.complete = cycle;
        head_queue.push_back(assembling);
        source_words = NoSlot;
      end
    end
  endfunction

  // The decision of the cycle before a header left the host
  function automatic void decision(input logic [WordWidth-1:0] sent);
    int unsigned position = int'(slots_sent % 64'(FrameSlots));
    logic [NumNodes-1:0] nodes;
    logic [NumNodes-1:0] returned;
    bit any_owed = 1'b0;
    bit present;
    bit head_step;
    bit went;
    bit starved = 1'b0;
    bit only_returned = 1'b1;
    bit last_owed = 1'b0;
    bit others_clear = 1'b1;
    source_slot_t head;

    for (int unsigned k = 0; k < NumNodes; k++) any_owed |= owed_then[k] != 0;
    head_step = position != FrameSlots - 1 && !(position % 4 == 3 && any_owed);
    present = head_queue.size() != 0 && head_queue[0].complete + 2 <= cycle;
    went = kind_of(sent) != KindEmpty;
    returned = tail_header_then ? credit_of(tail_word_then) : '0;

    if (present) begin
      head = head_queue[0];
      nodes = members(addr_of(head.header));

      // Fixed EMPTY slots while a slot waits at the head
      if (!head_step) meet_seen(MeetFixedEmptyWhileWaiting);

      if (head_step && !went && addr_of(head.header) != AddrHost) begin
        // Credit or owed response reaching the tail in the cycle of the decision
        if (kind_of(head.header) == KindSeed) begin
          for (int unsigned k = 0; k < NumNodes; k++) begin
            if (nodes[k] && credits_then[k] == 0) begin
              starved = 1'b1;
              if (!returned[k]) only_returned = 1'b0;
            end
          end
          if (starved) credit_seen(CreditSeedWaits);
          if (starved && only_returned) meet_seen(MeetCreditAtDecision);
        end else if (is_command(kind_of(head.header)) && tail_header_then &&
                     kind_of(tail_word_then) inside {KindResult, KindSignature} &&
                     32'(addr_of(tail_word_then)) < NumNodes) begin
          for (int unsigned k = 0; k < NumNodes; k++) begin
            if (!nodes[k]) continue;
            if (k == 32'(addr_of(tail_word_then)) && owed_then[k] == 1) last_owed = 1'b1;
            else if (owed_then[k] != 0) others_clear = 1'b0;
          end
          if (last_owed && others_clear) meet_seen(MeetOwedAtDecision);
        end

        // Wait count from the first decision that could not send the head
        if (!head_waiting) begin
          head_waiting = 1'b1;
          head_wait_start = cycle - 1;
        end
      end

      // Head slot going once its wait count has reached WAIT_LIMIT
      if (head_step && went && head_waiting && kind_of(sent) == kind_of(head.header) &&
          cycle - 1 - head_wait_start >= wait_limit && cycle - 1 > head_wait_start) begin
        meet_seen(MeetWaitLimitGoes);
      end
    end

    // A SEED taking a credit in the cycle in which one returns
    if (kind_of(sent) == KindSeed && (members(addr_of(sent)) & returned) != '0) begin
      meet_seen(MeetTakeAndReturn);
    end

    // FLUSH followed by a SEED to one of its nodes in the next slot
    if (kind_of(sent) == KindSeed && kind_of(sent_header_before) == KindFlush &&
        (members(addr_of(sent)) & members(addr_of(sent_header_before))) != '0) begin
      meet_seen(MeetFlushThenSeed);
    end

    // Each slot that is not EMPTY stands for the head slot
    if (went) begin
      if (head_queue.size() != 0) begin
        head = head_queue.pop_front();
        if (kind_of(head.header) == KindWrite && addr_of(head.header) == AddrHost &&
            head.tag[11:0] == HostRegWaitLimit) begin
          wait_limit = longint'(head.data[HostWaitWidth-1:0]);
        end
      end
      head_waiting = 1'b0;
    end
    sent_header_before = sent;
    slots_sent++;
  endfunction

  // Credits and owed responses that a request takes as it leaves the host
  function automatic void take(input logic [WordWidth-1:0] header, input logic [WordWidth-1:0] tag);
    logic [NumNodes-1:0] nodes = members(addr_of(header));
    for (int unsigned k = 0; k < NumNodes; k++) begin
      if (!nodes[k]) continue;
      if (kind_of(header) == KindSeed && credits[k] != 0) begin
        credits[k]--;
        if (credits[k] == 0) credit_seen(CreditZero);
      end else if (kind_of(header) == KindCollect) begin
        owed[k] += 32'(tag[11:6]) + 1;
      end else if (is_command(kind_of(header))) begin
        owed[k]++;
      end
    end
  endfunction

  // Requests the host serves, on the ring or by itself
  function automatic void served(input logic [WordWidth-1:0] header, input logic [WordWidth-1:0] tag);
    if (is_request(kind_of(header))) begin
      request_kind = kind_of(header);
      request_addr = addr_of(header);
      request_cov.sample();
    end else if (kind_of(header) == KindResult && addr_of(header) == AddrHost) begin
      request_kind = tag[15:14] == AnswerRead ? KindRead : KindWrite;
      request_addr = AddrHost;
      request_cov.sample();
    end
  endfunction

  // Response slots at the sink
  function automatic void sink_slot();
    logic [WordWidth-1:0] header = sink_words[0];
    logic [WordWidth-1:0] tag = sink_words[1];
    int unsigned k = 32'(addr_of(header));
    response_kind = kind_of(header);
    response_source = addr_of(header);
    response_cov.sample();
    case (kind_of(header))
      KindResult: begin
        result_answer = tag[15:14];
        result_code = tag[13:12];
        result_cov.sample();
        if (tag[13:12] == CodeTimeout && k < NumNodes) access_unresulted[k] = 1'b0;
      end
      KindSignature: begin
        signature_code = tag[13:12];
        signature_cov.sample();
        if (tag[13:12] == CodeTimeout && k < NumNodes) access_unresulted[k] = 1'b0;
      end
      KindError: begin
        error_code = tag[15:12];
        error_cov.sample();
        // A seed given up after its update, while its confirmation showed PENDING
        if (tag[15:12] == ErrSeedTimeout && k < NumNodes && seed_unconfirmed[k] &&
            seed_pending_seen[k]) begin
          meet_seen(MeetUpdatedSeedTimeout);
        end
        if (tag[15:12] inside {ErrSeedTimeout, ErrSeedLost} && k < NumNodes) begin
          seed_unconfirmed[k] = 1'b0;
        end
      end
      default: ;
    endcase
  endfunction

  // Follow the transfers of one instance port
  function automatic void port_edge(input int unsigned k, input bit seed_word_five);
    bit selected = sel_access_i[k] || sel_seed_i[k];
    if (in_transfer[k] && shifts[k] == TdrWidth) begin
      // Update edge, or where it would have been
      in_transfer[k] = 1'b0;
      if (update_dr_i[k] && transfer_seed[k]) begin
        seed_unconfirmed[k] = 1'b1;
        seed_pending_seen[k] = 1'b0;
        if (seed_word_five) meet_seen(MeetSeedAtUpdate);
      end else if (update_dr_i[k]) begin
        access_unresulted[k] = 1'b1;
      end
    end else if (in_transfer[k] && shift_dr_i[k]) begin
      // PENDING of the captured status
      if (transfer_seed[k] && shifts[k] == SeedPendingBit && seed_unconfirmed[k]) begin
        if (tdo_i[k]) seed_pending_seen[k] = 1'b1;
        else seed_unconfirmed[k] = 1'b0;
      end
      if (!transfer_seed[k] && shifts[k] == AccessPendingBit && !tdo_i[k]) begin
        access_unresulted[k] = 1'b0;
      end
      shifts[k]++;
    end else if (in_transfer[k]) begin
      in_transfer[k] = 1'b0;
    end
    if (capture_dr_i[k] && selected) begin
      in_transfer[k] = 1'b1;
      transfer_seed[k] = sel_seed_i[k];
      shifts[k] = 0;
    end
  endfunction

  // Network reset and its meetings, seen at the first sample with rst_ni low
  function automatic void network_reset();
    bit push = 1'b0;
    bit command = 1'b0;
    for (int unsigned k = 0; k < NumNodes; k++) begin
      push |= pushing(k);
      command |= commanding(k);
      if (in_transfer[k]) meet_seen(MeetResetInTransfer);
      if (in_transfer[k] && shifts[k] == TdrWidth && update_dr_i[k]) meet_seen(MeetResetAtUpdate);
    end
    if (core_rst_ni == '1 && trst_ni == '1) begin
      if (push) reset_seen(ResetNetwork, WorkPush);
      if (command) reset_seen(ResetNetwork, WorkCommand);
    end
  endfunction

  // Core and TAP resets of one instance alone
  function automatic void instance_resets();
    for (int unsigned k = 0; k < NumNodes; k++) begin
      if (core_before[k] && !core_rst_ni[k] && trst_ni[k]) begin
        if (pushing(k)) reset_seen(ResetCore, WorkPush);
        if (commanding(k)) reset_seen(ResetCore, WorkCommand);
      end
      if (tap_before[k] && !trst_ni[k] && core_rst_ni[k]) begin
        if (pushing(k)) reset_seen(ResetTap, WorkPush);
        if (commanding(k)) reset_seen(ResetTap, WorkCommand);
      end
    end
  endfunction

  // Changes of ssn_en_i
  function automatic void enable_changes();
    bit push = 1'b0;
    bit command = 1'b0;
    for (int unsigned k = 0; k < NumNodes; k++) begin
      push |= pushing(k);
      command |= commanding(k);
    end

    if (en_before && !ssn_en_i) begin
      if (push) enable_seen(EnFall, WorkPush);
      if (command) enable_seen(EnFall, WorkCommand);
      for (int unsigned k = 0; k < NumNodes; k++) begin
        busy_since_fall[k] = in_access(k);
        if (in_access(k)) meet_seen(MeetEnFallInAccess);
      end
      rise_watch = '0;
    end else if (!en_before && ssn_en_i) begin
      if (push) enable_seen(EnRise, WorkPush);
      if (command) enable_seen(EnRise, WorkCommand);
      for (int unsigned k = 0; k < NumNodes; k++) begin
        if (busy_since_fall[k]) meet_seen(MeetEnPulseKept);
        rise_watch[k] = !in_access(k) && (pushing(k) || commanding(k));
      end
      busy_since_fall = '0;
      rise_age = 0;
    end else if (!ssn_en_i) begin
      for (int unsigned k = 0; k < NumNodes; k++) begin
        if (!in_access(k)) busy_since_fall[k] = 1'b0;
      end
    end

    // First capture after the port came back with work waiting
    if (ssn_en_i && rise_watch != '0) begin
      rise_age++;
      for (int unsigned k = 0; k < NumNodes; k++) begin
        if (rise_watch[k] && capture_dr_i[k] && rise_age <= RiseCaptureEdges) begin
          meet_seen(MeetEnRiseWithWork);
        end
      end
      if (rise_age > RiseCaptureEdges) rise_watch = '0;
    end
  endfunction

  // FLUSH reaching a node
  function automatic void flush_arrives(input int unsigned k);
    if (in_transfer[k] && transfer_seed[k]) meet_seen(MeetFlushInSeedTransfer);
    if (!ssn_en_i && !en_before && !in_access(k)) meet_seen(MeetFlushAtChip);
  endfunction

  // Every value is read as it stood in the cycle that this edge ends
  always @(posedge tck_i) begin
    logic [NumNodes-1:0] seed_word_five;
    logic [NumNodes-1:0] reached;
    cycle++;

    if (!rst_ni) begin
      if (rst_before) network_reset();
      clear_network();
    end else begin
      instance_resets();
      enable_changes();

      // Words of every hop
      for (int unsigned h = 0; h < Hops; h++) begin
        header_now[h] = ring_i[h].first;
        if (ring_i[h].first) word_index[h] = 0;
        else if (word_index[h] < SlotWords - 1) word_index[h]++;
        else word_index[h] = NoSlot;
        if (word_index[h] < SlotWords) hop_words[h][word_index[h]] = ring_i[h].data;
      end

      // Seeds whose last word reaches their node now
      seed_word_five = '0;
      for (int unsigned k = 0; k < NumNodes; k++) begin
        reached = members(addr_of(hop_words[k][0]));
        if (word_index[k] == SlotWords - 1 && kind_of(hop_words[k][0]) == KindSeed && reached[k]) begin
          seed_word_five[k] = 1'b1;
        end
      end
      for (int unsigned k = 0; k < NumNodes; k++) port_edge(k, seed_word_five[k]);

      // Host output: the decision before each header, and what the slot takes
      if (header_now[0]) begin
        decision(ring_i[0].data);
        for (int unsigned k = 0; k < NumNodes; k++) begin
          credits_then[k] = credits[k];
          owed_then[k] = owed[k];
        end
      end else begin
        for (int unsigned k = 0; k < NumNodes; k++) begin
          credits_then[k] = credits[k];
          owed_then[k] = owed[k];
        end
      end
      if (word_index[0] == 1) begin
        take(hop_words[0][0], hop_words[0][1]);
        served(hop_words[0][0], hop_words[0][1]);
      end

      // Nodes: FLUSH arrivals and the slots they fill
      for (int unsigned k = 0; k < NumNodes; k++) begin
        reached = members(addr_of(ring_i[k].data));
        if (header_now[k] && kind_of(ring_i[k].data) == KindFlush && reached[k]) flush_arrives(k);
        if (header_now[k+1] && is_response(kind_of(ring_i[k+1].data)) &&
            32'(addr_of(ring_i[k+1].data)) == k) begin
          if (kind_of(last_header[k]) == KindEmpty && addr_of(last_header[k]) == 4'(k)) begin
            fill_case = FillReserved;
            empty_cov.sample();
          end else if (kind_of(last_header[k]) == KindEmpty && addr_of(last_header[k]) == AddrHost) begin
            fill_case = FillFree;
            empty_cov.sample();
          end else if (is_request(kind_of(last_header[k])) && addr_of(last_header[k]) == 4'(k)) begin
            meet_seen(MeetResponseTakesRequest);
          end
        end
      end
      for (int unsigned h = 0; h < Hops; h++) begin
        if (header_now[h]) last_header[h] = ring_i[h].data;
      end

      // Tail: credits and owed responses come back
      if (header_now[NumNodes]) begin
        logic [WordWidth-1:0] header;
        logic [NumNodes-1:0] returned;
        int unsigned source;
        header = ring_i[NumNodes].data;
        returned = credit_of(header);
        source = 32'(addr_of(header));
        for (int unsigned k = 0; k < NumNodes; k++) begin
          if (returned[k] && credits[k] < SeedCredits) credits[k]++;
        end
        if (kind_of(header) inside {KindResult, KindSignature} && source < NumNodes &&
            owed[source] != 0) begin
          owed[source]--;
        end
      end
      tail_header_then = header_now[NumNodes];
      tail_word_then = ring_i[NumNodes].data;

      // Source words the host takes
      if (src_valid_i && src_ready_i) source_word();

      // Sink slots
      if (sink_valid_i && sink_first_i) begin
        sink_words[0] = sink_data_i;
        sink_index = 1;
      end else if (sink_valid_i && sink_index < SlotWords) begin
        sink_words[sink_index] = sink_data_i;
        sink_index++;
        if (sink_index == SlotWords) begin
          sink_slot();
          sink_index = NoSlot;
        end
      end
    end

    en_before = ssn_en_i;
    rst_before = rst_ni;
    core_before = core_rst_ni;
    tap_before = trst_ni;
  end

endmodule
