// Streaming-scan network reference model

package kl_ssn_model_pkg;

  import kl_ssn_pkg::*;

  // Slot as the tester sends it and the sink shows it
  typedef struct packed {
    logic [MaxNodes-1:0]  credit;
    logic [KindWidth-1:0] kind;
    logic [AddrWidth-1:0] addr;
    logic [WordWidth-1:0] tag;
    logic [DataWidth-1:0] data;
  } slot_t;

  typedef logic [SlotWords-1:0][WordWidth-1:0] slot_words_t;

  // One response that the sink must show
  typedef struct {
    int unsigned          request;
    logic [AddrWidth-1:0] source;
    logic [KindWidth-1:0] kind;
    logic [WordWidth-1:0] tag;
    logic [WordWidth-1:0] tag_mask;
    logic [DataWidth-1:0] data;
    logic [DataWidth-1:0] data_mask;
    string                label;
  } expect_t;

  // What the LBIST side of a node request should give
  typedef struct {
    logic [1:0]  code;
    logic [31:0] rdata;
    logic [31:0] rdata_mask;
    logic [63:0] signatures[$];
    bit          check_signatures;
    int unsigned flushed;
    bit          check_flushed;
  } answer_t;

  // Slot words

  function automatic slot_words_t encode_slot(input slot_t slot);
    slot_words_t words;
    words[0] = {slot.credit, slot.kind, slot.addr};
    words[1] = slot.tag;
    for (int unsigned w = 0; w < DataWords; w++) begin
      words[2+w] = slot.data[WordWidth*w+:WordWidth];
    end
    return words;
  endfunction

  function automatic slot_t decode_slot(input slot_words_t words);
    slot_t slot;
    slot.credit = words[0][15:8];
    slot.kind = words[0][7:4];
    slot.addr = words[0][3:0];
    slot.tag = words[1];
    for (int unsigned w = 0; w < DataWords; w++) begin
      slot.data[WordWidth*w+:WordWidth] = words[2+w];
    end
    return slot;
  endfunction

  // Request builders

  function automatic slot_t make_slot(input logic [3:0] kind, input logic [3:0] addr,
                                      input logic [15:0] tag, input logic [63:0] data);
    slot_t slot;
    slot.credit = '0;
    slot.kind = kind;
    slot.addr = addr;
    slot.tag = tag;
    slot.data = data;
    return slot;
  endfunction

  function automatic slot_t seed_slot(input logic [3:0] addr, input logic [15:0] sequence_number,
                                      input logic [63:0] seed);
    return make_slot(KindSeed, addr, sequence_number, seed);
  endfunction

  function automatic slot_t write_slot(input logic [3:0] addr, input logic [11:0] reg_addr,
                                       input logic [31:0] value);
    return make_slot(KindWrite, addr, {4'h0, reg_addr}, {32'h0, value});
  endfunction

  function automatic slot_t read_slot(input logic [3:0] addr, input logic [11:0] reg_addr);
    return make_slot(KindRead, addr, {4'h0, reg_addr}, '0);
  endfunction

  function automatic slot_t collect_slot(input logic [3:0] addr, input int unsigned first,
                                         input int unsigned count);
    logic [5:0] last_offset = 6'(count - 1);
    return make_slot(KindCollect, addr, {4'h0, last_offset, 6'(first)}, '0);
  endfunction

  function automatic slot_t config_slot(input logic [3:0] addr, input logic [15:0] setting,
                                        input logic [15:0] value);
    return make_slot(KindConfig, addr, setting, {48'h0, value});
  endfunction

  function automatic slot_t flush_slot(input logic [3:0] addr);
    return make_slot(KindFlush, addr, '0, '0);
  endfunction

  // Response tags

  function automatic logic [15:0] result_tag(input logic [1:0] answer, input logic [1:0] code,
                                             input logic [11:0] addr);
    return {answer, code, addr};
  endfunction

  function automatic logic [15:0] signature_tag(input logic [1:0] code,
                                                input logic [5:0] interval);
    return {2'b00, code, 6'h00, interval};
  endfunction

  function automatic logic [15:0] error_tag(input logic [3:0] code, input logic [3:0] kind,
                                            input logic [3:0] addr);
    return {code, 4'h0, kind, addr};
  endfunction

  // Names for messages

  function automatic string kind_name(input logic [3:0] kind);
    case (kind)
      KindEmpty: return "EMPTY";
      KindSeed: return "SEED";
      KindWrite: return "WRITE";
      KindRead: return "READ";
      KindCollect: return "COLLECT";
      KindConfig: return "CONFIG";
      KindFlush: return "FLUSH";
      KindResult: return "RESULT";
      KindSignature: return "SIGNATURE";
      KindError: return "ERROR";
      default: return $sformatf("KIND%0h", kind);
    endcase
  endfunction

  function automatic string slot_text(input slot_t slot);
    return $sformatf("%s addr %h tag %04h data %016h credit %02h", kind_name(slot.kind), slot.addr,
                     slot.tag, slot.data, slot.credit);
  endfunction

  function automatic answer_t answer_ok();
    answer_t answer;
    answer.code = CodeOk;
    answer.rdata = '0;
    answer.rdata_mask = '0;
    answer.signatures.delete();
    answer.check_signatures = 1'b0;
    answer.flushed = 0;
    answer.check_flushed = 1'b0;
    return answer;
  endfunction

  function automatic answer_t answer_read(input logic [31:0] rdata,
                                          input logic [31:0] mask = '1,
                                          input logic [1:0] code = CodeOk);
    answer_t answer = answer_ok();
    answer.code = code;
    answer.rdata = rdata;
    answer.rdata_mask = mask;
    return answer;
  endfunction

  function automatic answer_t answer_code(input logic [1:0] code);
    answer_t answer = answer_ok();
    answer.code = code;
    return answer;
  endfunction

  // Host registers, node settings, owed responses and the sink checker
  class kl_ssn_model;
    int unsigned num_nodes;
    logic [GroupWidth-1:0] node_group[MaxNodes];

    // Host registers
    logic [NumFlags-1:0] flags;
    int unsigned framing_count;
    logic [HostWaitWidth-1:0] wait_limit;

    // Node settings and seeds whose credit may still be out
    logic [WaitLimitWidth-1:0] node_wait_limit[MaxNodes];
    logic [GapWidth-1:0] node_gap[MaxNodes];
    bit seed_unsettled[MaxNodes];

    // Expected responses, one queue per node and one for the host
    expect_t node_queue[MaxNodes][$];
    expect_t host_queue[$];

    // Matched responses of each request
    int unsigned requests;
    int unsigned owed[int unsigned];
    slot_t seen[int unsigned][$];

    // Results
    int unsigned error_count;
    string first_error;
    int unsigned responses;
    bit verbose;

    function new(input int unsigned nodes = RefNumNodes,
                 input logic [MaxNodes-1:0][GroupWidth-1:0] groups = RefNodeGroups);
      num_nodes = nodes;
      for (int unsigned k = 0; k < MaxNodes; k++) node_group[k] = groups[k];
      verbose = 1'b0;
      requests = 0;
      reset();
    endfunction

    // Return to the state after a network reset
    function void reset();
      flags = '0;
      framing_count = 0;
      wait_limit = HostWaitReset;
      for (int unsigned k = 0; k < MaxNodes; k++) begin
        node_wait_limit[k] = WaitLimitReset;
        node_gap[k] = GapReset;
        seed_unsettled[k] = 1'b0;
        node_queue[k].delete();
      end
      host_queue.delete();
      owed.delete();
      seen.delete();
      error_count = 0;
      first_error = "";
      responses = 0;
    endfunction

    function void report_error(input string message);
      error_count++;
      if (first_error == "") first_error = message;
      $display("ERROR: ssn model: %s (t=%0t)", message, $time);
    endfunction

    // Addressing

    function logic [MaxNodes-1:0] members(input logic [3:0] addr);
      logic [MaxNodes-1:0] nodes = '0;
      if (addr < AddrGroupBase) begin
        if (32'(addr) < num_nodes) nodes[addr[2:0]] = 1'b1;
      end else if (addr != AddrHost) begin
        for (int unsigned k = 0; k < num_nodes; k++) begin
          if (node_group[k] == 3'(addr - AddrGroupBase)) nodes[k] = 1'b1;
        end
      end
      return nodes;
    endfunction

    function logic [31:0] nodes_value();
      logic [31:0] value = 32'(num_nodes);
      for (int unsigned k = 0; k < num_nodes; k++) value[3*k+8+:3] = node_group[k];
      return value;
    endfunction

    // Host reg_addr reads as the host should answer them now
    function void host_read(input logic [11:0] reg_addr, output logic [31:0] value,
                            output logic [31:0] mask, output logic [1:0] code);
      value = '0;
      mask  = '1;
      code  = CodeOk;
      case (reg_addr)
        HostRegId: value = HostId;
        HostRegFlags: value = 32'(flags);
        HostRegFramingCount: value = framing_count > 32'hFFFF ? 32'hFFFF : framing_count;
        HostRegWaitLimit: value = 32'(wait_limit);
        HostRegCredits: begin
          for (int unsigned k = 0; k < num_nodes; k++) begin
            value[2*k+:2] = 2'(SeedCredits);
            if (seed_unsettled[k]) mask[2*k+:2] = 2'b00;
          end
        end
        HostRegOwing: begin
          for (int unsigned k = 0; k < num_nodes; k++) begin
            if (node_queue[k].size() != 0) mask[k] = 1'b0;
          end
        end
        HostRegNodes: value = nodes_value();
        default: code = CodeSlverr;
      endcase
    endfunction

    function logic [1:0] host_write(input logic [11:0] reg_addr, input logic [31:0] value);
      case (reg_addr)
        HostRegFlags: begin
          flags &= ~value[NumFlags-1:0];
          return CodeOk;
        end
        HostRegWaitLimit: begin
          wait_limit = value[HostWaitWidth-1:0];
          return CodeOk;
        end
        default: return CodeSlverr;
      endcase
    endfunction

    // A framing error seen by the host's source assembly
    function void framing_error(input int unsigned count = 1);
      framing_count += count;
      flags[FlagFraming] = 1'b1;
    endfunction

    function bit err_expected();
      return flags != '0;
    endfunction

    // The tester has waited long enough for every seed credit to return
    function void seeds_settled();
      for (int unsigned k = 0; k < MaxNodes; k++) seed_unsettled[k] = 1'b0;
    endfunction

    // Expectations

    function void push(input int unsigned request, input logic [3:0] source,
                       input logic [3:0] kind, input logic [15:0] tag,
                       input logic [15:0] tag_mask, input logic [63:0] data,
                       input logic [63:0] data_mask, input string label);
      expect_t item;
      item.request = request;
      item.source = source;
      item.kind = kind;
      item.tag = tag;
      item.tag_mask = tag_mask;
      item.data = data;
      item.data_mask = data_mask;
      item.label = label;
      if (source == AddrHost) host_queue.push_back(item);
      else node_queue[source[2:0]].push_back(item);
      owed[request] = owed.exists(request) ? owed[request] + 1 : 1;
    endfunction

    function void host_error(input int unsigned request, input slot_t slot,
                             input logic [3:0] code, input string label);
      push(request, AddrHost, KindError, error_tag(code, slot.kind, slot.addr), '1,
           {48'h0, slot.tag}, '1, label);
    endfunction

    // Predict what a request owes, in the order the host takes it, and
    // return its number
    function int unsigned request(input slot_t slot, input string label = "",
                                  input answer_t answer = answer_ok());
      int unsigned id = ++requests;
      logic [MaxNodes-1:0] nodes;
      logic [31:0] value;
      logic [31:0] mask;
      logic [1:0] code;
      logic [11:0] reg_addr = slot.tag[11:0];
      int unsigned count;
      int unsigned first;
      logic [15:0] in_force;
      logic [15:0] in_force_mask;

      if (label == "") label = slot_text(slot);
      owed[id] = 0;

      // Refused by the host
      if (!kl_ssn_is_request(kl_ssn_kind_e'(slot.kind)) ||
          (slot.addr == AddrHost && !(slot.kind inside {KindWrite, KindRead}))) begin
        host_error(id, slot, ErrUnknownKind, label);
        flags[FlagUnknownKind] = 1'b1;
        return id;
      end
      nodes = members(slot.addr);
      if (slot.addr != AddrHost && nodes == '0) begin
        host_error(id, slot, ErrBadAddress, label);
        flags[FlagBadAddress] = 1'b1;
        return id;
      end

      // Host registers
      if (slot.addr == AddrHost) begin
        if (slot.kind == KindRead) begin
          host_read(reg_addr, value, mask, code);
          push(id, AddrHost, KindResult, result_tag(AnswerRead, code, reg_addr), '1,
               {32'h0, value}, {32'hFFFF_FFFF, mask}, label);
        end else begin
          code = host_write(reg_addr, slot.data[31:0]);
          push(id, AddrHost, KindResult, result_tag(AnswerWrite, code, reg_addr), '1, '0, '1,
               label);
        end
        return id;
      end

      // Node requests, one set of responses per addressed node
      for (int unsigned k = 0; k < num_nodes; k++) begin
        if (!nodes[k]) continue;
        case (slot.kind)
          KindSeed: seed_unsettled[k] = 1'b1;
          KindWrite:
          push(id, 4'(k), KindResult, result_tag(AnswerWrite, answer.code, reg_addr), '1, '0, '1,
               label);
          KindRead:
          push(id, 4'(k), KindResult, result_tag(AnswerRead, answer.code, reg_addr), '1, {
               32'h0, answer.rdata}, {32'hFFFF_FFFF, answer.rdata_mask}, label);
          KindCollect: begin
            first = 32'(slot.tag[5:0]);
            count = 32'(slot.tag[11:6]) + 1;
            for (int unsigned i = 0; i < count; i++) begin
              logic [63:0] expected = '0;
              logic [63:0] expected_mask = '0;
              if (answer.check_signatures && i < answer.signatures.size()) begin
                expected = answer.signatures[i];
                expected_mask = '1;
              end
              push(id, 4'(k), KindSignature, signature_tag(answer.code, 6'(first + i)), '1,
                   expected, expected_mask, $sformatf("%s interval %0d", label, (first + i) % 64));
            end
          end
          KindConfig: begin
            code = CodeOk;
            in_force_mask = '1;
            case (slot.tag)
              SettingWaitLimit: begin
                node_wait_limit[k] = slot.data[WaitLimitWidth-1:0];
                in_force = node_wait_limit[k];
              end
              SettingGap: begin
                node_gap[k] = slot.data[GapWidth-1:0];
                in_force = 16'(node_gap[k]);
                // A gap of 0 acts as 1, and either may be reported
                if (node_gap[k] == 0) in_force_mask = 16'hFFFE;
              end
              default: begin
                code = CodeSlverr;
                in_force = '0;
                in_force_mask = '0;
              end
            endcase
            push(id, 4'(k), KindResult, result_tag(AnswerConfig, code, slot.tag[11:0]), '1, {
                 48'h0, in_force}, {48'hFFFF_FFFF_FFFF, in_force_mask}, label);
          end
          KindFlush:
          push(id, 4'(k), KindResult, result_tag(AnswerFlush, CodeOk, 12'h000), 16'hF000, {
               62'h0, 2'(answer.flushed)}, {62'h3FFF_FFFF_FFFF_FFFF, answer.check_flushed ? 2'b11 :
                                                                       2'b00}, label);
          default: ;
        endcase
      end
      return id;
    endfunction

    // Checker

    function bit agrees(input expect_t item, input slot_t slot);
      return slot.kind == item.kind && slot.addr == item.source &&
          ((slot.tag ^ item.tag) & item.tag_mask) == '0 &&
          ((slot.data ^ item.data) & item.data_mask) == '0;
    endfunction

    function string expect_text(input expect_t item);
      return $sformatf("%s addr %h tag %04h/%04h data %016h/%016h", kind_name(item.kind),
                       item.source, item.tag, item.tag_mask, item.data, item.data_mask);
    endfunction

    // Compare one response slot from the sink with the head of its queue
    function void observe(input slot_t slot);
      expect_t item;
      responses++;
      if (verbose) $display("ssn sink: %s (t=%0t)", slot_text(slot), $time);
      if (!kl_ssn_is_response(kl_ssn_kind_e'(slot.kind))) begin
        report_error({"sink shows a slot that is not a response: ", slot_text(slot)});
        return;
      end
      if (slot.addr == AddrHost) begin
        if (host_queue.size() == 0) begin
          report_error({"unexpected host response: ", slot_text(slot)});
          return;
        end
        item = host_queue.pop_front();
      end else if (32'(slot.addr) < num_nodes) begin
        if (node_queue[slot.addr[2:0]].size() == 0) begin
          report_error($sformatf("unexpected response from node %0d: %s", slot.addr, slot_text(slot
                       )));
          return;
        end
        item = node_queue[slot.addr[2:0]].pop_front();
      end else begin
        report_error({"response from an address outside the ring: ", slot_text(slot)});
        return;
      end
      if (!agrees(item, slot)) begin
        report_error($sformatf("%s: sink shows %s, expected %s", item.label, slot_text(slot),
                               expect_text(item)));
      end
      seen[item.request].push_back(slot);
      if (owed[item.request] > 0) owed[item.request]--;
    endfunction

    // Responses still owed, in total or for one request
    function int unsigned outstanding();
      int unsigned total = host_queue.size();
      for (int unsigned k = 0; k < MaxNodes; k++) total += node_queue[k].size();
      return total;
    endfunction

    function int unsigned pending(input int unsigned request);
      return owed.exists(request) ? owed[request] : 0;
    endfunction

    // Last response matched for a request
    function slot_t response_of(input int unsigned request, input int unsigned index = 0);
      slot_t none = '0;
      if (!seen.exists(request) || index >= seen[request].size()) return none;
      return seen[request][index];
    endfunction

    function int unsigned responses_of(input int unsigned request);
      return seen.exists(request) ? seen[request].size() : 0;
    endfunction

    // Nothing may be missing at the end
    function void final_check();
      foreach (host_queue[i]) begin
        report_error({"host response never shown: ", host_queue[i].label});
      end
      for (int unsigned k = 0; k < MaxNodes; k++) begin
        foreach (node_queue[k][i]) begin
          report_error($sformatf("response of node %0d never shown: %s", k, node_queue[k][i].label));
        end
      end
    endfunction
  endclass

endpackage
