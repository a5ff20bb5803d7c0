// kl_ssn_top ring testbench

`timescale 1ns / 1ps

// The monitors and scenarios update their state in order inside one
// process, so blocking assignments are intended there.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */

// Reach the TDR model of a node chosen at run time
`define KL_RING_MODEL(k, head, member) \
  case (k) \
    0: head gen_node[0].u_model.member; \
    1: head gen_node[1].u_model.member; \
    2: head gen_node[2].u_model.member; \
    3: head gen_node[3].u_model.member; \
    4: head gen_node[4].u_model.member; \
    5: head gen_node[5].u_model.member; \
    6: head gen_node[6].u_model.member; \
    default: head gen_node[7].u_model.member; \
  endcase

module tb_kl_ssn_ring;
  import kl_ssn_pkg::*;
  import kl_ssn_model_pkg::*;
  import kl_ssn_tdr_model_pkg::*;

  localparam int unsigned NumNodes = RefNumNodes;
  localparam int unsigned HalfPeriod = 10;
  localparam int unsigned Seed = 32'h5EED_2197;
  localparam int unsigned Transfer = TdrWidth + 1;
  localparam int unsigned SlotCycles = SlotWords;
  localparam int unsigned SinkLatency = NumNodes + 1;
  localparam int unsigned ReservedBoundSlots = 48;
  localparam int unsigned ReservedEvery = NumNodes;

  // Declare the clock and the pins
  logic                                   tck;
  wire                                    clk = tck;
  logic                                   rst_n;
  logic                                   test_en = 1'b0;
  logic                                   ssn_en;
  logic                                   src_valid;
  logic                                   src_first;
  logic             [    WordWidth-1:0]   src_data;
  logic                                   src_ready;
  logic                                   sink_valid;
  logic                                   sink_first;
  logic             [    WordWidth-1:0]   sink_data;
  logic                                   err;
  logic                                   chip_tdi;
  logic                                   chip_capture_dr;
  logic                                   chip_shift_dr;
  logic                                   chip_update_dr;
  logic             [     NumNodes-1:0]   chip_sel_access;
  logic             [     NumNodes-1:0]   chip_sel_seed;
  logic             [     NumNodes-1:0]   chip_tdo;
  logic             [     NumNodes-1:0]   inst_tdi;
  logic             [     NumNodes-1:0]   inst_capture_dr;
  logic             [     NumNodes-1:0]   inst_shift_dr;
  logic             [     NumNodes-1:0]   inst_update_dr;
  logic             [     NumNodes-1:0]   inst_sel_access;
  logic             [     NumNodes-1:0]   inst_sel_seed;
  wire              [     NumNodes-1:0]   inst_tdo;
  logic             [     GapWidth-1:0]   model_gap        [NumNodes];
  kl_ssn_tdr_port_t                       inst_port        [NumNodes];

  kl_ssn_top u_dut (
      .tck_i            (tck),
      .rst_ni           (rst_n),
      .test_en_i        (test_en),
      .ssn_en_i         (ssn_en),
      .src_valid_i      (src_valid),
      .src_first_i      (src_first),
      .src_data_i       (src_data),
      .src_ready_o      (src_ready),
      .sink_valid_o     (sink_valid),
      .sink_first_o     (sink_first),
      .sink_data_o      (sink_data),
      .err_o            (err),
      .chip_tdi_i       (chip_tdi),
      .chip_capture_dr_i(chip_capture_dr),
      .chip_shift_dr_i  (chip_shift_dr),
      .chip_update_dr_i (chip_update_dr),
      .chip_sel_access_i(chip_sel_access),
      .chip_sel_seed_i  (chip_sel_seed),
      .chip_tdo_o       (chip_tdo),
      .inst_tdi_o       (inst_tdi),
      .inst_capture_dr_o(inst_capture_dr),
      .inst_shift_dr_o  (inst_shift_dr),
      .inst_update_dr_o (inst_update_dr),
      .inst_sel_access_o(inst_sel_access),
      .inst_sel_seed_o  (inst_sel_seed),
      .inst_tdo_i       (inst_tdo)
  );

  for (genvar k = 0; k < NumNodes; k++) begin : gen_node
    assign inst_port[k] = '{
            tdi: inst_tdi[k],
            capture_dr: inst_capture_dr[k],
            shift_dr: inst_shift_dr[k],
            update_dr: inst_update_dr[k],
            sel_access: inst_sel_access[k],
            sel_seed: inst_sel_seed[k]
        };

    kl_ssn_tdr_model u_model (
        .tck_i (tck),
        .port_i(inst_port[k]),
        .gap_i (model_gap[k]),
        .tdo_o (inst_tdo[k])
    );
  end

  kl_ssn_src_bfm u_src (
      .tck_i      (tck),
      .rst_ni     (rst_n),
      .src_valid_o(src_valid),
      .src_first_o(src_first),
      .src_data_o (src_data),
      .src_ready_i(src_ready)
  );

  kl_ssn_sink_mon u_sink (
      .tck_i       (tck),
      .rst_ni      (rst_n),
      .sink_valid_i(sink_valid),
      .sink_first_i(sink_first),
      .sink_data_i (sink_data)
  );

  initial tck = 1'b0;
  always #(HalfPeriod) tck = ~tck;

  kl_ssn_model ssn = new();

  // Count the cycles and the checks
  longint unsigned cycle = 0;
  int passed = 0;
  int failed = 0;
  int case_failed;
  int monitor_errors = 0;
  int monitor_mark;
  int model_mark;
  int sink_mark;
  int source_mark;
  int tdr_mark;
  longint unsigned case_start;
  int model_errors_saved = 0;
  int unsigned responses_saved = 0;

  always @(posedge tck) cycle <= cycle + 1;

  function automatic void check(input bit ok, input string name);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      case_failed++;
      $display("[cycle %0d] FAIL: %s", cycle, name);
    end
  endfunction

  function automatic void note(input string msg);
    monitor_errors++;
    if (monitor_errors <= 40) $display("[cycle %0d] monitor: %s", cycle, msg);
  endfunction

  function automatic int tdr_errors();
    int total = 0;
    int count;
    for (int unsigned k = 0; k < NumNodes; k++) begin
      `KL_RING_MODEL(k, count =, errors)
      total += count;
    end
    return total;
  endfunction

  task automatic begin_case(input string name);
    $display("ssn_ring: %s", name);
    case_failed  = 0;
    monitor_mark = monitor_errors;
    model_mark   = model_errors_saved + ssn.error_count;
    sink_mark    = u_sink.error_count;
    source_mark  = u_src.error_count;
    tdr_mark     = tdr_errors();
    case_start   = cycle;
  endtask

  task automatic end_case(input string name);
    check(monitor_errors == monitor_mark, $sformatf(
          "%s: %0d ring monitor errors", name, monitor_errors - monitor_mark));
    check(model_errors_saved + ssn.error_count == model_mark && u_sink.error_count == sink_mark,
          $sformatf("%s: %0d sink mismatches", name,
                    model_errors_saved + ssn.error_count - model_mark + u_sink.error_count -
                        sink_mark));
    check(u_src.error_count == source_mark, $sformatf("%s: source errors", name));
    check(tdr_errors() == tdr_mark, $sformatf(
          "%s: %0d TDR protocol errors in the models", name, tdr_errors() - tdr_mark));
    $display("ssn_ring: %s %s after %0d cycles", name, case_failed == 0 ? "passed" : "FAILED",
             cycle - case_start);
  endtask

  // Keep logs of the whole slots at the host output, the tail and the sink
  typedef struct {
    longint unsigned cycle;
    slot_t           slot;
  } logged_t;

  logged_t host_log[$];
  logged_t tail_log[$];
  logged_t sink_log[$];

  // Follow the ring words hop by hop
  slot_words_t hop_words[NumNodes+1];
  int unsigned hop_index[NumNodes+1];
  longint unsigned hop_cycle[NumNodes+1];
  slot_t hop_last[NumNodes+1];
  longint unsigned hop_last_cycle[NumNodes+1];
  bit hop_valid[NumNodes+1];

  // Mirror the host counters from the slots that pass the ring ends
  int credit_mirror[NumNodes];
  int owed_mirror[NumNodes];
  int credit_seen[NumNodes];
  int owed_seen[NumNodes];
  int unsigned rr_pointer;
  longint unsigned slot_number;
  logic [HostWaitWidth-1:0] wait_limit_mirror;
  longint unsigned header_origin;
  bit net_was_off = 1'b1;
  bit ready_due = 1'b0;
  longint unsigned ready_cycle;
  longint unsigned taken_cycle;
  bit taken_after_reset;

  // Mirror the source framing and the whole slots the host holds
  logged_t source_slots[$];
  slot_words_t source_words;
  int unsigned source_index;
  bit source_discard;
  int unsigned framing_mirror;
  longint head_wait_early;
  longint head_wait_late;

  // Track the reserved EMPTY offers
  longint unsigned offer_start[NumNodes];
  bit offer_tracked[NumNodes];
  int unsigned offers_since[NumNodes];
  int unsigned reserved_count;
  int unsigned reserved_by_node[NumNodes];

  // Predict the sink from the tail
  typedef enum int {
    TailNone,
    TailForward,
    TailStray
  } tail_mode_e;
  tail_mode_e tail_mode = TailNone;
  int unsigned tail_word;
  logic [15:0] tail_header;
  logic [15:0] tail_tag;
  bit sink_expect_valid = 1'b0;
  bit sink_expect_first = 1'b0;
  logic [15:0] sink_expect_data = '0;
  slot_words_t sink_words;
  int unsigned sink_index = 0;
  longint unsigned sink_header_cycle;

  // Count what the monitors checked
  longint unsigned host_slots_checked = 0;
  longint unsigned hops_checked = 0;
  longint unsigned sink_words_checked = 0;

  // Follow the port owner of every node
  bit chip_owns[NumNodes];
  longint unsigned owner_change[NumNodes];
  bit chip_manual = 1'b0;

  function automatic void clear_mirrors();
    for (int unsigned k = 0; k < NumNodes; k++) begin
      credit_mirror[k] = SeedCredits;
      owed_mirror[k] = 0;
      offer_tracked[k] = 1'b0;
      offers_since[k] = 0;
    end
    for (int unsigned h = 0; h <= NumNodes; h++) begin
      hop_index[h] = 0;
      hop_valid[h] = 1'b0;
    end
    rr_pointer = 0;
    slot_number = 0;
    wait_limit_mirror = HostWaitReset;
    source_slots.delete();
    source_index = 0;
    source_discard = 1'b0;
    framing_mirror = 0;
    head_wait_early = -1;
    head_wait_late = -1;
    tail_mode = TailNone;
    sink_index = 0;
    sink_expect_valid = 1'b0;
  endfunction

  function automatic bit is_free_empty(input slot_t slot);
    return slot.kind == KindEmpty && slot.addr == AddrHost && slot.tag == '0 && slot.data == '0;
  endfunction

  function automatic bit same_slot(input slot_t a, input slot_t b);
    return a.kind == b.kind && a.addr == b.addr && a.tag == b.tag && a.data == b.data;
  endfunction

  function automatic slot_t host_error_slot(input slot_t request, input kl_ssn_error_e code);
    return make_slot(KindError, AddrHost, error_tag(code, request.kind, request.addr),
                     {48'h0, request.tag});
  endfunction

  // Take one source word on the edge that ends this cycle
  function automatic void source_word(input bit first, input logic [15:0] data);
    if (first) begin
      if (source_index != 0) framing_mirror++;
      source_words[0] = data;
      source_index = 1;
      source_discard = 1'b0;
    end else if (source_index == 0) begin
      if (!source_discard) framing_mirror++;
      source_discard = 1'b1;
    end else begin
      source_words[source_index] = data;
      source_index++;
      if (source_index == SlotWords) begin
        source_slots.push_back('{cycle, decode_slot(source_words)});
        source_index = 0;
      end
    end
  endfunction

  // Apply a header at the tail to the counters
  function automatic void tail_header_seen(input logic [15:0] word);
    kl_ssn_header_t header = word;
    for (int unsigned k = 0; k < NumNodes; k++) begin
      if (!header.credit[k]) continue;
      credit_mirror[k]++;
      if (credit_mirror[k] > int'(SeedCredits)) begin
        note($sformatf("node %0d returned a credit beyond %0d", k, SeedCredits));
        credit_mirror[k] = SeedCredits;
      end
    end
    if ((header.kind == KindResult || header.kind == KindSignature) && 32'(header.addr) < NumNodes)
    begin
      if (owed_mirror[header.addr[2:0]] == 0) begin
        note($sformatf("%s from node %0d that owed nothing", kind_name(header.kind), header.addr));
      end else begin
        owed_mirror[header.addr[2:0]]--;
      end
    end
  endfunction

  function automatic logic [31:0] credits_value(input int counts[NumNodes]);
    logic [31:0] value = '0;
    for (int unsigned k = 0; k < NumNodes; k++) value[2*k+:2] = 2'(counts[k]);
    return value;
  endfunction

  function automatic logic [31:0] owing_value(input int counts[NumNodes]);
    logic [31:0] value = '0;
    for (int unsigned k = 0; k < NumNodes; k++) value[k] = counts[k] != 0;
    return value;
  endfunction

  // Count the cycles the head slot waits
  function automatic void head_waits(input longint unsigned decision, input bit step_three);
    if (head_wait_early < 0) head_wait_early = decision;
    if (step_three && head_wait_late < 0) head_wait_late = decision;
  endfunction

  function automatic void head_leaves();
    void'(source_slots.pop_front());
    head_wait_early = -1;
    head_wait_late  = -1;
  endfunction

  // Track how long each owing node goes without a reserved offer
  function automatic void track_offers(input int offered);
    for (int unsigned k = 0; k < NumNodes; k++) begin
      if (owed_seen[k] == 0) begin
        offer_tracked[k] = 1'b0;
        continue;
      end
      if (!offer_tracked[k] || int'(k) == offered) begin
        offer_tracked[k] = 1'b1;
        offer_start[k] = slot_number;
        offers_since[k] = 0;
        continue;
      end
      if (offered >= 0) offers_since[k]++;
      if (offers_since[k] == ReservedEvery) begin
        note($sformatf("node %0d owes and got no reserved slot in %0d reserved slots", k,
                       ReservedEvery));
      end
      if (slot_number - offer_start[k] == ReservedBoundSlots + 1) begin
        note($sformatf("node %0d owes and got no reserved slot in %0d slots", k,
                       ReservedBoundSlots));
      end
    end
  endfunction

  // Check one slot the host sent against the scheduler rules
  function automatic void host_departure(input slot_t slot, input longint unsigned sent);
    int unsigned position = 32'(slot_number % FrameSlots);
    longint unsigned decision = sent - 1;
    bit whole;
    bit any_owed = 1'b0;
    bit can_go = 1'b1;
    int reserved_for = -1;
    logic [MaxNodes-1:0] nodes;
    slot_t head;
    slot_t expected;
    string where = $sformatf("slot %0d (position %0d) %s", slot_number, position, slot_text(slot));

    host_log.push_back('{sent, slot});
    host_slots_checked++;
    if (slot.credit != '0) note({"host sent CREDIT bits in ", where});
    foreach (owed_seen[k]) any_owed |= owed_seen[k] != 0;
    whole = source_slots.size() != 0 && source_slots[0].cycle + 2 <= sent;

    // Free EMPTY at the end of the frame
    if (position == FrameSlots - 1) begin
      if (!is_free_empty(slot)) note({"expected a free EMPTY at ", where});
      if (whole) head_waits(decision, 1'b0);
      track_offers(-1);
      slot_number++;
      return;
    end

    // Reserved EMPTY while any node owes
    if ((position == 3 || position == 7 || position == 11) && any_owed) begin
      for (int unsigned i = 0; i < NumNodes; i++) begin
        int unsigned k = (rr_pointer + i) % NumNodes;
        if (owed_seen[k] != 0) begin
          reserved_for = k;
          break;
        end
      end
      expected = make_slot(KindEmpty, 4'(reserved_for), '0, '0);
      if (!same_slot(slot, expected)) begin
        note($sformatf("expected an EMPTY reserved for node %0d at %s", reserved_for, where));
      end
      rr_pointer = (reserved_for + 1) % NumNodes;
      reserved_count++;
      reserved_by_node[reserved_for]++;
      if (whole) head_waits(decision, 1'b0);
      track_offers(reserved_for);
      slot_number++;
      return;
    end
    track_offers(-1);
    slot_number++;

    if (!whole) begin
      if (!is_free_empty(slot)) note({"expected a free EMPTY with no whole slot at ", where});
      return;
    end
    head = source_slots[0].slot;

    // Refused at the head
    if (!kl_ssn_is_request(kl_ssn_kind_e'(head.kind)) ||
        (head.addr == AddrHost && !(head.kind inside {KindWrite, KindRead}))) begin
      if (!same_slot(slot, host_error_slot(head, ErrUnknownKind))) begin
        note({"expected ERROR UNKNOWN_KIND for ", slot_text(head), " at ", where});
      end
      head_leaves();
      return;
    end
    nodes = ssn.members(head.addr);
    if (head.addr != AddrHost && nodes == '0) begin
      if (!same_slot(slot, host_error_slot(head, ErrBadAddress))) begin
        note({"expected ERROR BAD_ADDRESS for ", slot_text(head), " at ", where});
      end
      head_leaves();
      return;
    end

    // Host registers, answered in place
    if (head.addr == AddrHost) begin
      if (slot.kind != KindResult || slot.addr != AddrHost ||
          slot.tag[15:14] != (head.kind == KindRead ? AnswerRead : AnswerWrite) ||
          slot.tag[11:0] != head.tag[11:0]) begin
        note({"expected the host RESULT for ", slot_text(head), " at ", where});
      end else if (head.kind == KindRead && head.tag[11:0] == HostRegCredits &&
                   slot.data != {32'h0, credits_value(credit_seen)}) begin
        note($sformatf("CREDITS read %08h, the counters held %08h", slot.data[31:0],
                       credits_value(credit_seen)));
      end else if (head.kind == KindRead && head.tag[11:0] == HostRegOwing &&
                   slot.data != {32'h0, owing_value(owed_seen)}) begin
        note($sformatf("OWING read %08h, the counters held %08h", slot.data[31:0], owing_value(
                       owed_seen)));
      end
      if (head.kind == KindWrite && head.tag[11:0] == HostRegWaitLimit) begin
        wait_limit_mirror = head.data[HostWaitWidth-1:0];
      end
      head_leaves();
      return;
    end

    // Seeds need a credit and commands a node that owes nothing
    for (int unsigned k = 0; k < NumNodes; k++) begin
      if (!nodes[k]) continue;
      if (head.kind == KindSeed && credit_seen[k] == 0) can_go = 1'b0;
      if (head.kind != KindSeed && owed_seen[k] != 0) can_go = 1'b0;
    end
    if (can_go) begin
      if (!same_slot(slot, head)) note({"expected ", slot_text(head), " to go at ", where});
      for (int unsigned k = 0; k < NumNodes; k++) begin
        if (!nodes[k]) continue;
        if (head.kind == KindSeed) credit_mirror[k]--;
        else if (head.kind == KindCollect) owed_mirror[k] += int'(head.tag[11:6]) + 1;
        else owed_mirror[k]++;
      end
      head_leaves();
      return;
    end

    // Blocked head, refused once it has waited WAIT_LIMIT cycles
    head_waits(decision, 1'b1);
    if (same_slot(slot, host_error_slot(head, ErrHostTimeout))) begin
      if (decision - 64'(head_wait_early) < 64'(wait_limit_mirror)) begin
        note($sformatf("%s refused after %0d cycles, WAIT_LIMIT %0d", slot_text(head),
                       decision - 64'(head_wait_early), wait_limit_mirror));
      end
      head_leaves();
    end else begin
      if (!is_free_empty(slot)) note({"expected a free EMPTY while the head waits at ", where});
      if (decision - 64'(head_wait_late) >= 64'(wait_limit_mirror)) begin
        note($sformatf("%s not refused after %0d cycles, WAIT_LIMIT %0d", slot_text(head),
                       decision - 64'(head_wait_late), wait_limit_mirror));
      end
    end
  endfunction

  // Check what node k did to one slot
  function automatic void hop_check(input int unsigned k, input slot_t in_slot,
                                    input slot_t out_slot);
    logic [MaxNodes-1:0] own_bit = MaxNodes'(1) << k;
    logic [MaxNodes-1:0] upstream = own_bit - 1;
    bit mine = kl_ssn_is_request(kl_ssn_kind_e'(in_slot.kind)) && in_slot.addr == 4'(k);
    bit may_fill = in_slot.kind == KindEmpty && (in_slot.addr == AddrHost || in_slot.addr == 4'(k));
    bit filled = kl_ssn_is_response(kl_ssn_kind_e'(out_slot.kind)) && out_slot.addr == 4'(k);
    bit passed_on = same_slot(in_slot, out_slot);
    string text = $sformatf("node %0d turned %s into %s", k, slot_text(in_slot), slot_text(out_slot)
    );
    if ((in_slot.credit & ~upstream) != '0) note($sformatf("node %0d input %s", k, slot_text(in_slot)));
    if ((out_slot.credit & ~own_bit) != in_slot.credit) note({"credit bits changed: ", text});
    if (mine) begin
      if (!filled && !is_free_empty(out_slot)) note(text);
    end else if (may_fill) begin
      if (!filled && !passed_on) note(text);
    end else if (!passed_on) begin
      note(text);
    end
  endfunction

  // A slot is whole at hop h
  function automatic void slot_done(input int unsigned h);
    slot_t slot = decode_slot(hop_words[h]);
    if (h == 0) host_departure(slot, hop_cycle[h]);
    if (h > 0) begin
      if (!hop_valid[h-1] || hop_last_cycle[h-1] + 1 != hop_cycle[h]) begin
        note($sformatf("slot at hop %0d without its slot at hop %0d", h, h - 1));
      end else begin
        hop_check(h - 1, hop_last[h-1], slot);
        hops_checked++;
      end
    end
    if (h == NumNodes) tail_log.push_back('{hop_cycle[h], slot});
    hop_last[h] = slot;
    hop_last_cycle[h] = hop_cycle[h];
    hop_valid[h] = 1'b1;
  endfunction

  // Check the port of every node against its owner
  function automatic void port_check();
    for (int unsigned k = 0; k < NumNodes; k++) begin
      kl_ssn_tdr_port_t chip_side = '{
          tdi: chip_tdi,
          capture_dr: chip_capture_dr,
          shift_dr: chip_shift_dr,
          update_dr: chip_update_dr,
          sel_access: chip_sel_access[k],
          sel_seed: chip_sel_seed[k]
      };
      bit at_chip = inst_sel_access[k] && inst_sel_seed[k];
      if (!u_dut.tdr_rst_n) begin
        if (inst_port[k] != chip_side) note($sformatf("port of node %0d not at the chip TAP in reset", k));
        chip_owns[k] = 1'b1;
        continue;
      end
      if (chip_owns[k] && !ssn_en && !at_chip && !chip_manual) begin
        note($sformatf("node %0d took its port while ssn_en_i was low", k));
      end
      if (at_chip || (chip_owns[k] && !ssn_en)) begin
        if (inst_port[k] != chip_side) note($sformatf("port of node %0d differs from chip_", k));
        if (!chip_owns[k]) owner_change[k] = cycle;
        chip_owns[k] = 1'b1;
      end else begin
        if (chip_owns[k]) owner_change[k] = cycle;
        chip_owns[k] = 1'b0;
      end
    end
    if (chip_tdo !== inst_tdo) note("chip_tdo_o differs from inst_tdo_i");
  endfunction

  // Sample every cycle between the edges
  function automatic void monitor();
    kl_ssn_word_t word;
    kl_ssn_word_t tail;
    port_check();

    if (!u_dut.rst_n) begin
      for (int unsigned h = 0; h <= NumNodes; h++) begin
        if (u_dut.ring[h].first) note($sformatf("first bit at hop %0d in reset", h));
      end
      if (src_ready || sink_valid) note("src_ready_o or sink_valid_o high in reset");
      if (!net_was_off) clear_mirrors();
      net_was_off = 1'b1;
      return;
    end

    // Leave reset, with the source held off for one more cycle
    if (net_was_off) begin
      net_was_off = 1'b0;
      clear_mirrors();
      header_origin = cycle + 1;
      ready_due = 1'b1;
      taken_after_reset = 1'b0;
      if (src_ready) note("src_ready_o high in the cycle the network leaves reset");
    end else if (ready_due) begin
      ready_due = 1'b0;
      ready_cycle = cycle;
      if (!src_ready) note("src_ready_o low in the cycle after the network left reset");
    end

    // Take the snapshot a decision reads
    if (u_dut.ring[0].first) begin
      credit_seen = credit_mirror;
      owed_seen   = owed_mirror;
    end

    // Follow the slots at every hop
    for (int unsigned h = 0; h <= NumNodes; h++) begin
      bit due;
      word = u_dut.ring[h];
      due = cycle >= header_origin + h && (cycle - header_origin - h) % SlotCycles == 0;
      if (word.first != due) begin
        note($sformatf("first bit %0b at hop %0d, expected %0b", word.first, h, due));
      end
      if (word.first) begin
        hop_words[h][0] = word.data;
        hop_index[h] = 1;
        hop_cycle[h] = cycle;
        if (h == NumNodes) tail_header_seen(word.data);
      end else if (hop_index[h] != 0) begin
        hop_words[h][hop_index[h]] = word.data;
        hop_index[h]++;
        if (hop_index[h] == SlotWords) begin
          hop_index[h] = 0;
          slot_done(h);
        end
      end
    end

    // Compare the sink with the tail one cycle before
    if (sink_valid !== sink_expect_valid ||
        (sink_expect_valid && (sink_first !== sink_expect_first || sink_data !== sink_expect_data)))
    begin
      note($sformatf("sink valid %0b first %0b data %04h, expected %0b %0b %04h", sink_valid,
                     sink_first, sink_data, sink_expect_valid, sink_expect_first, sink_expect_data));
    end
    sink_words_checked++;
    if (sink_valid && sink_first) begin
      sink_words[0] = sink_data;
      sink_index = 1;
      sink_header_cycle = cycle;
    end else if (sink_valid && sink_index != 0) begin
      sink_words[sink_index] = sink_data;
      sink_index++;
      if (sink_index == SlotWords) begin
        sink_log.push_back('{sink_header_cycle, decode_slot(sink_words)});
        sink_index = 0;
      end
    end

    // Predict the sink for the next cycle
    tail = u_dut.ring[NumNodes];
    sink_expect_valid = 1'b0;
    sink_expect_first = 1'b0;
    sink_expect_data  = '0;
    if (tail.first) begin
      kl_ssn_header_t header = tail.data;
      tail_word = 0;
      tail_header = tail.data;
      if (kl_ssn_is_response(header.kind)) tail_mode = TailForward;
      else if (kl_ssn_is_request(header.kind) && header.addr < AddrGroupBase) tail_mode = TailStray;
      else tail_mode = TailNone;
    end else if (tail_mode != TailNone) begin
      tail_word++;
    end
    if (tail_mode != TailNone) begin
      sink_expect_valid = 1'b1;
      sink_expect_first = tail_word == 0;
      if (tail_mode == TailForward) begin
        sink_expect_data = tail.data;
      end else begin
        case (tail_word)
          0: sink_expect_data = {tail_header[15:8], 4'(KindError), AddrHost};
          1: sink_expect_data = error_tag(ErrStray, tail_header[7:4], tail_header[3:0]);
          2: sink_expect_data = tail_tag;
          default: sink_expect_data = '0;
        endcase
      end
      if (tail_word == 1) tail_tag = tail.data;
      if (tail_word == SlotWords - 1) tail_mode = TailNone;
    end

    // Take the source word
    if (src_valid && src_ready) begin
      if (!taken_after_reset) taken_cycle = cycle;
      taken_after_reset = 1'b1;
      source_word(src_first, src_data);
    end
  endfunction

  always @(negedge tck) monitor();

  // Drive chip TAP traffic
  // Both selects are high, which no node drives, so every cycle shows who has
  // the port and the models ignore the traffic.
  always @(posedge tck) begin
    #1;
    if (!chip_manual) begin
      chip_tdi        = 1'($urandom);
      chip_capture_dr = 1'($urandom);
      chip_shift_dr   = 1'($urandom);
      chip_update_dr  = 1'($urandom);
      chip_sel_access = '1;
      chip_sel_seed   = '1;
    end
  end

  // Build requests and their expectations
  int unsigned sequence_number = 16'h0100;
  logic [31:0] shadow[logic [14:0]];

  task automatic tick(input int count = 1);
    repeat (count) @(posedge tck);
  endtask

  function automatic logic [11:0] golden_addr(input int unsigned interval, input int unsigned half);
    return 12'(LbistGoldenBase + 8 * (interval % 64) + 4 * half);
  endfunction

  function automatic logic [31:0] shadow_read(input int unsigned k, input logic [11:0] reg_addr);
    logic [14:0] key = {3'(k), reg_addr};
    return shadow.exists(key) ? shadow[key] : default_value(reg_addr);
  endfunction

  function automatic void model_write(input int unsigned k, input logic [11:0] reg_addr,
                                      input logic [31:0] value);
    shadow[{3'(k), reg_addr}] = value;
    `KL_RING_MODEL(k, , regs[reg_addr] = value)
  endfunction

  function automatic logic [63:0] golden_value(input int unsigned k, input int unsigned interval);
    return {shadow_read(k, golden_addr(interval, 1)), shadow_read(k, golden_addr(interval, 0))};
  endfunction

  function automatic int unsigned send(input slot_t slot, input string label = "",
                                       input answer_t answer = answer_ok());
    int unsigned id = ssn.request(slot, label, answer);
    u_src.push_slot(slot);
    return id;
  endfunction

  function automatic int unsigned new_request(output string label, input slot_t slot);
    int unsigned id;
    ssn.requests += 1;
    id = ssn.requests;
    ssn.owed[id] = 0;
    label = slot_text(slot);
    return id;
  endfunction

  // Host-made ERROR for a request the host will refuse
  function automatic int unsigned send_refused(input slot_t slot, input kl_ssn_error_e code);
    string label;
    int unsigned id = new_request(label, slot);
    ssn.host_error(id, slot, code, label);
    if (code == ErrHostTimeout) ssn.flags[FlagHostTimeout] = 1'b1;
    u_src.push_slot(slot);
    return id;
  endfunction

  function automatic void expect_seed_error(input int unsigned id, input int unsigned k,
                                            input kl_ssn_error_e code, input logic [15:0] tag);
    ssn.push(id, 4'(k), KindError, error_tag(code, KindSeed, 4'(k)), '1, {48'h0, tag}, '1,
             $sformatf("seed %04h of node %0d", tag, k));
  endfunction

  function automatic int unsigned send_seed(input logic [3:0] addr, output logic [15:0] tag,
                                            output logic [63:0] value);
    tag   = 16'(sequence_number++);
    value = {$urandom, $urandom};
    return send(seed_slot(addr, tag, value));
  endfunction

  function automatic int unsigned send_write(input logic [3:0] addr, input logic [11:0] reg_addr,
                                             input logic [31:0] value,
                                             input logic [1:0] code = CodeOk);
    logic [MaxNodes-1:0] nodes = ssn.members(addr);
    for (int unsigned k = 0; k < NumNodes; k++) begin
      if (nodes[k] && code == CodeOk) shadow[{3'(k), reg_addr}] = value;
    end
    return send(write_slot(addr, reg_addr, value), "", answer_code(code));
  endfunction

  // READ with the value each addressed model holds
  function automatic int unsigned send_read(input logic [3:0] addr, input logic [11:0] reg_addr,
                                            input logic [1:0] code = CodeOk);
    slot_t slot = read_slot(addr, reg_addr);
    logic [MaxNodes-1:0] nodes = ssn.members(addr);
    string label;
    int unsigned id = new_request(label, slot);
    for (int unsigned k = 0; k < NumNodes; k++) begin
      logic [31:0] value = code inside {CodeOk} ? shadow_read(k, reg_addr) : '0;
      if (!nodes[k]) continue;
      ssn.push(id, 4'(k), KindResult, result_tag(AnswerRead, code, reg_addr), '1, {32'h0, value},
               '1, label);
    end
    u_src.push_slot(slot);
    return id;
  endfunction

  // COLLECT with the golden words of each addressed model
  function automatic int unsigned send_collect(input logic [3:0] addr, input int unsigned first,
                                               input int unsigned count,
                                               input int unsigned slverr_interval = 64);
    slot_t slot = collect_slot(addr, first, count);
    logic [MaxNodes-1:0] nodes = ssn.members(addr);
    string label;
    int unsigned id = new_request(label, slot);
    for (int unsigned k = 0; k < NumNodes; k++) begin
      if (!nodes[k]) continue;
      for (int unsigned i = 0; i < count; i++) begin
        int unsigned interval = (first + i) % 64;
        logic [63:0] value = golden_value(k, interval);
        logic [1:0] code = CodeOk;
        if (interval == slverr_interval) begin
          code  = CodeSlverr;
          value = {32'h0, value[31:0]};
        end
        ssn.push(id, 4'(k), KindSignature, signature_tag(code, 6'(interval)), '1, value, '1,
                 $sformatf("%s interval %0d", label, interval));
      end
    end
    u_src.push_slot(slot);
    return id;
  endfunction

  // CONFIG of GAP, with the models checking the lower of the two values until it answers
  int unsigned gap_pending[NumNodes];

  function automatic int unsigned send_gap(input logic [3:0] addr, input int unsigned value);
    logic [MaxNodes-1:0] nodes = ssn.members(addr);
    for (int unsigned k = 0; k < NumNodes; k++) begin
      if (!nodes[k]) continue;
      if (value < model_gap[k]) model_gap[k] = GapWidth'(value);
      gap_pending[k] = value;
    end
    return send(config_slot(addr, SettingGap, 16'(value)));
  endfunction

  function automatic void gap_settled();
    for (int unsigned k = 0; k < NumNodes; k++) model_gap[k] = GapWidth'(gap_pending[k]);
  endfunction

  function automatic int unsigned send_flush(input logic [3:0] addr, input int unsigned dropped);
    slot_t slot = flush_slot(addr);
    logic [MaxNodes-1:0] nodes = ssn.members(addr);
    string label;
    int unsigned id = new_request(label, slot);
    for (int unsigned k = 0; k < NumNodes; k++) begin
      if (!nodes[k]) continue;
      ssn.push(id, 4'(k), KindResult, result_tag(AnswerFlush, CodeOk, 12'h000), '1, {
               62'h0, 2'(dropped)}, '1, label);
    end
    u_src.push_slot(slot);
    return id;
  endfunction

  function automatic int unsigned host_read(input logic [11:0] reg_addr);
    return send(read_slot(AddrHost, reg_addr));
  endfunction

  function automatic int unsigned host_write(input logic [11:0] reg_addr, input logic [31:0] value);
    return send(write_slot(AddrHost, reg_addr, value));
  endfunction

  // Wait for the responses
  task automatic wait_quiet(input string name, input longint unsigned limit = 20_000);
    longint unsigned start = cycle;
    while (ssn.outstanding() != 0 || u_src.backlog() != 0 || source_slots.size() != 0) begin
      tick();
      if (cycle - start > limit) begin
        check(1'b0, $sformatf("%s: %0d responses owed after %0d cycles", name, ssn.outstanding(),
                              limit));
        return;
      end
    end
    tick(2);
  endtask

  task automatic wait_request(input int unsigned id, input string name,
                              input longint unsigned limit = 20_000);
    longint unsigned start = cycle;
    while (ssn.pending(id) != 0) begin
      tick();
      if (cycle - start > limit) begin
        check(1'b0, $sformatf("%s: no answer after %0d cycles", name, limit));
        return;
      end
    end
  endtask

  // Wait until every seed credit is back
  task automatic wait_settled(input string name, input longint unsigned limit = 20_000);
    longint unsigned start = cycle;
    bit settled = 1'b0;
    wait_quiet(name, limit);
    while (!settled) begin
      settled = 1'b1;
      foreach (credit_mirror[k]) settled &= credit_mirror[k] == int'(SeedCredits);
      if (!settled) tick();
      if (cycle - start > limit) begin
        check(1'b0, $sformatf("%s: seed credits not back after %0d cycles", name, limit));
        break;
      end
    end
    tick(SlotCycles * 2);
    ssn.seeds_settled();
  endtask

  function automatic logic [63:0] result_data(input int unsigned id, input int unsigned index = 0);
    slot_t slot = ssn.response_of(id, index);
    return slot.data;
  endfunction

  task automatic check_err(input string name);
    tick(2);
    check(err === ssn.err_expected(), $sformatf("%s: err_o %b with FLAGS %02h", name, err,
                                                ssn.flags));
  endtask

  // Read the update log of a model
  function automatic int update_count(input int unsigned k);
    int count;
    `KL_RING_MODEL(k, count =, updates.size())
    return count;
  endfunction

  function automatic tdr_update_t update_at(input int unsigned k, input int index);
    tdr_update_t entry;
    `KL_RING_MODEL(k, entry =, updates[index])
    return entry;
  endfunction

  typedef int marks_t[NumNodes];

  function automatic marks_t update_marks();
    marks_t marks;
    for (int unsigned k = 0; k < NumNodes; k++) marks[k] = update_count(k);
    return marks;
  endfunction

  // Compare the seed updates since the marks, in order, with the seeds sent
  typedef struct {
    logic [63:0] value;
    bit          taken;
  } seed_seen_t;

  seed_seen_t expected_seeds[NumNodes][$];

  function automatic void expect_seed(input int unsigned k, input logic [63:0] value,
                                      input bit taken = 1'b1);
    expected_seeds[k].push_back('{value, taken});
  endfunction

  function automatic void check_updates(input string name, input marks_t marks,
                                        input bit access_too = 1'b0);
    for (int unsigned k = 0; k < NumNodes; k++) begin
      seed_seen_t seen[$];
      bit same;
      for (int i = marks[k]; i < update_count(k); i++) begin
        tdr_update_t entry = update_at(k, i);
        if (entry.seed) seen.push_back('{entry.value, entry.taken});
        else if (!access_too) check(1'b0, $sformatf("%s: access update at node %0d", name, k));
      end
      same = seen.size() == expected_seeds[k].size();
      for (int i = 0; same && i < seen.size(); i++) begin
        same = seen[i].value == expected_seeds[k][i].value &&
            seen[i].taken == expected_seeds[k][i].taken;
      end
      check(same, $sformatf("%s: node %0d model saw %0d seed updates, expected %0d in order", name,
                            k, seen.size(), expected_seeds[k].size()));
      expected_seeds[k].delete();
    end
  endfunction

  // Find a slot in a log
  function automatic longint find_slot(input logged_t log[$], input logic [3:0] kind,
                                       input logic [3:0] addr, input logic [15:0] tag,
                                       input logic [15:0] tag_mask = '1,
                                       input longint unsigned after = 0);
    foreach (log[i]) begin
      if (log[i].cycle >= after && log[i].slot.kind == kind && log[i].slot.addr == addr &&
          ((log[i].slot.tag ^ tag) & tag_mask) == '0) begin
        return longint'(log[i].cycle);
      end
    end
    return -1;
  endfunction

  function automatic bit is_reserved(input longint unsigned sent);
    logged_t entry[$] = host_log.find_first() with (item.cycle == sent);
    return entry.size() != 0 && entry[0].slot.kind == KindEmpty;
  endfunction

  // Scenarios
  `include "tb_kl_ssn_ring_cases.svh"

  initial begin
    void'($urandom(Seed));
    u_sink.model = ssn;
    rst_n = 1'b0;
    ssn_en = 1'b1;
    chip_tdi = 1'b0;
    chip_capture_dr = 1'b0;
    chip_shift_dr = 1'b0;
    chip_update_dr = 1'b0;
    chip_sel_access = '1;
    chip_sel_seed = '1;
    for (int unsigned k = 0; k < NumNodes; k++) begin
      model_gap[k] = GapReset;
      gap_pending[k] = GapReset;
      chip_owns[k] = 1'b1;
    end
    clear_mirrors();

    case_power_on();
    case_host_registers();
    case_host_errors();
    case_framing();
    case_node_access();
    case_groups();
    case_collect();
    case_command_order();
    case_seed_stream();
    case_credits();
    case_flush();
    case_node_errors();
    case_host_wait_limit();
    case_schedule();
    case_network_off();
    case_network_reset();
    case_end();

    $display("ssn_ring: %0d host slots checked against the schedule, %0d node hops, %0d sink cycles",
             host_slots_checked, hops_checked, sink_words_checked);
    $display("ssn_ring: %0d cycles simulated", cycle);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Stop a hung bench
  localparam longint unsigned WatchdogCycles = 400_000;
  `include "kl_watchdog.svh"

endmodule
