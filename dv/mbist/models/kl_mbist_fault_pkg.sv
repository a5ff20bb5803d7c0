// Memory BIST macro contents and faults

package kl_mbist_fault_pkg;

  import kl_mbist_pkg::*;

  localparam int unsigned WordBits = 256;

  typedef logic [WordBits-1:0] word_t;

  typedef enum int {
    FaultStuckAt,
    FaultTransition,
    FaultCouplingInv,
    FaultCouplingIdem,
    FaultCouplingState,
    FaultDecoderAlias,
    FaultDecoderNone,
    FaultRetention
  } fault_kind_e;

  // Fault semantics, for a memory of `bits` physical columns. Columns D to P - 1
  // are the spare IOs, so a fault there is a fault on a spare IO. Every access
  // first lets the retention faults act, so the stored contents are current.
  //
  // FaultStuckAt        cell (addr, col) holds and reads `value` whatever is
  //                     written to it.
  // FaultTransition     a write of `value` to cell (addr, col) while it holds
  //                     !value leaves it at !value. The other transition works.
  // FaultCouplingInv    a write that changes the aggressor (aggr_addr, aggr_col)
  //                     from !aggr_value to aggr_value inverts the stored victim
  //                     (addr, col), after the write itself has been stored.
  // FaultCouplingIdem   the same write forces the stored victim to `value`.
  // FaultCouplingState  while the aggressor holds aggr_value, a read of the
  //                     victim returns `value`. The stored victim is unchanged.
  // FaultDecoderAlias   an access to addr also reaches word aggr_addr. A write
  //                     writes both words, and a read returns the bitwise AND
  //                     of both words as read. An access to aggr_addr does not
  //                     reach addr.
  // FaultDecoderNone    addr reaches no word. A write is lost and a read returns
  //                     `value` in every column. It takes precedence over an
  //                     alias of the same address.
  // FaultRetention      a cell (addr, col) that holds !value becomes `value`,
  //                     and reads `value`, once `cycles` or more edges have
  //                     passed since its word was last written (read at edge r
  //                     after a write at edge w decays when r - w >= cycles).
  //
  // Stuck-at cells win over every other fault. Coupling does not count as a
  // write, so it does not restart the retention time of the victim.
  typedef struct {
    fault_kind_e     kind;
    int unsigned     addr;
    int unsigned     col;
    bit              value;
    int unsigned     aggr_addr;
    int unsigned     aggr_col;
    bit              aggr_value;
    longint unsigned cycles;
  } fault_t;

  // Contents of one macro with its faults, live or private to a predictor
  // The faults are indexed by the word of their cell and of their aggressor,
  // so that a long fault list, such as a whole failing column, stays fast.
  typedef struct {
    int unsigned words;
    int unsigned bits;
    word_t       data[];
    longint      written[];
    fault_t      faults[$];
    int unsigned at_word[int unsigned][$];
    int unsigned by_aggressor[int unsigned][$];
    int unsigned retention[$];
  } mem_state_t;

  // One macro access: the data written, or the data returned by the read
  typedef struct {
    longint unsigned cycle;
    bit              write;
    int unsigned     addr;
    word_t           data;
  } access_t;

  mem_state_t live[MaxMems];
  bit configured[MaxMems];
  access_t access_log[MaxMems][$];
  bit log_enabled[MaxMems];

  // Rising edges of the macro clock
  longint unsigned edge_count = 0;
  longint unsigned last_edge_time = 0;
  bit edge_seen = 1'b0;

  // Fault constructors

  function automatic fault_t fault_blank(input fault_kind_e kind);
    fault_t fault;
    fault.kind = kind;
    fault.addr = 0;
    fault.col = 0;
    fault.value = 1'b0;
    fault.aggr_addr = 0;
    fault.aggr_col = 0;
    fault.aggr_value = 1'b0;
    fault.cycles = 0;
    return fault;
  endfunction

  function automatic fault_t fault_stuck_at(input int unsigned addr, input int unsigned col,
                                            input bit value);
    fault_t fault = fault_blank(FaultStuckAt);
    fault.addr  = addr;
    fault.col   = col;
    fault.value = value;
    return fault;
  endfunction

  function automatic fault_t fault_transition(input int unsigned addr, input int unsigned col,
                                              input bit value);
    fault_t fault = fault_blank(FaultTransition);
    fault.addr  = addr;
    fault.col   = col;
    fault.value = value;
    return fault;
  endfunction

  function automatic fault_t fault_coupling(
      input fault_kind_e kind, input int unsigned aggr_addr, input int unsigned aggr_col,
      input bit aggr_value, input int unsigned addr, input int unsigned col, input bit value);
    fault_t fault = fault_blank(kind);
    fault.aggr_addr = aggr_addr;
    fault.aggr_col = aggr_col;
    fault.aggr_value = aggr_value;
    fault.addr = addr;
    fault.col = col;
    fault.value = value;
    return fault;
  endfunction

  function automatic fault_t fault_decoder_alias(input int unsigned addr,
                                                 input int unsigned aggr_addr);
    fault_t fault = fault_blank(FaultDecoderAlias);
    fault.addr = addr;
    fault.aggr_addr = aggr_addr;
    return fault;
  endfunction

  function automatic fault_t fault_decoder_none(input int unsigned addr, input bit value);
    fault_t fault = fault_blank(FaultDecoderNone);
    fault.addr  = addr;
    fault.value = value;
    return fault;
  endfunction

  function automatic fault_t fault_retention(input int unsigned addr, input int unsigned col,
                                             input bit value, input longint unsigned cycles);
    fault_t fault = fault_blank(FaultRetention);
    fault.addr = addr;
    fault.col = col;
    fault.value = value;
    fault.cycles = cycles;
    return fault;
  endfunction

  function automatic string fault_text(input fault_t fault);
    case (fault.kind)
      FaultStuckAt: return $sformatf("stuck-at-%0d (%0d, %0d)", fault.value, fault.addr, fault.col);
      FaultTransition:
      return $sformatf("transition to %0d (%0d, %0d)", fault.value, fault.addr, fault.col);
      FaultCouplingInv:
      return $sformatf(
          "inversion coupling (%0d, %0d) to %0d -> (%0d, %0d)",
          fault.aggr_addr,
          fault.aggr_col,
          fault.aggr_value,
          fault.addr,
          fault.col
      );
      FaultCouplingIdem:
      return $sformatf(
          "idempotent coupling (%0d, %0d) to %0d -> (%0d, %0d) = %0d",
          fault.aggr_addr,
          fault.aggr_col,
          fault.aggr_value,
          fault.addr,
          fault.col,
          fault.value
      );
      FaultCouplingState:
      return $sformatf(
          "state coupling (%0d, %0d) at %0d -> (%0d, %0d) reads %0d",
          fault.aggr_addr,
          fault.aggr_col,
          fault.aggr_value,
          fault.addr,
          fault.col,
          fault.value
      );
      FaultDecoderAlias: return $sformatf("decoder alias %0d -> %0d", fault.addr, fault.aggr_addr);
      FaultDecoderNone: return $sformatf("decoder none %0d reads %0d", fault.addr, fault.value);
      default:
      return $sformatf(
          "retention to %0d (%0d, %0d) after %0d", fault.value, fault.addr, fault.col, fault.cycles
      );
    endcase
  endfunction

  // Word helpers

  function automatic word_t width_mask(input int unsigned bits);
    if (bits >= WordBits) return '1;
    return (word_t'(1) << bits) - word_t'(1);
  endfunction

  function automatic word_t random_word(input int unsigned bits);
    word_t word;
    for (int unsigned chunk = 0; chunk < WordBits / 32; chunk++) begin
      word[chunk*32+:32] = $urandom;
    end
    return word & width_mask(bits);
  endfunction

  // Fault semantics on a memory state

  function automatic void state_clear_faults(ref mem_state_t state);
    state.faults.delete();
    state.at_word.delete();
    state.by_aggressor.delete();
    state.retention.delete();
  endfunction

  function automatic void state_init(ref mem_state_t state, input int unsigned words,
                                     input int unsigned bits, input word_t data,
                                     input longint cycle);
    state.words = words;
    state.bits = bits;
    state.data = new[words];
    state.written = new[words];
    foreach (state.data[addr]) begin
      state.data[addr] = data & width_mask(bits);
      state.written[addr] = cycle;
    end
    state_clear_faults(state);
  endfunction

  function automatic bit fault_in_range(const ref mem_state_t state, input fault_t fault);
    case (fault.kind)
      FaultDecoderAlias: return fault.addr < state.words && fault.aggr_addr < state.words;
      FaultDecoderNone: return fault.addr < state.words;
      FaultCouplingInv, FaultCouplingIdem, FaultCouplingState:
      return fault.addr < state.words && fault.col < state.bits &&
          fault.aggr_addr < state.words && fault.aggr_col < state.bits;
      default: return fault.addr < state.words && fault.col < state.bits;
    endcase
  endfunction

  // Force the stuck-at cells of one word
  function automatic void state_apply_stuck(ref mem_state_t state, input int unsigned addr);
    if (!state.at_word.exists(addr)) return;
    foreach (state.at_word[addr][slot]) begin
      fault_t fault = state.faults[state.at_word[addr][slot]];
      if (fault.kind == FaultStuckAt) state.data[addr][fault.col] = fault.value;
    end
  endfunction

  function automatic void state_add_fault(ref mem_state_t state, input fault_t fault);
    int unsigned index = state.faults.size();
    if (!fault_in_range(state, fault)) begin
      $fatal(1, "fault out of range: %s", fault_text(fault));
    end
    state.faults.push_back(fault);
    state.at_word[fault.addr].push_back(index);
    if (fault.kind == FaultCouplingInv || fault.kind == FaultCouplingIdem) begin
      state.by_aggressor[fault.aggr_addr].push_back(index);
    end
    if (fault.kind == FaultRetention) state.retention.push_back(index);
    state_apply_stuck(state, fault.addr);
  endfunction

  // Let every retention fault whose time has passed act
  function automatic void state_settle(ref mem_state_t state, input longint cycle);
    foreach (state.retention[slot]) begin
      fault_t fault = state.faults[state.retention[slot]];
      if (state.data[fault.addr][fault.col] != fault.value &&
          cycle - state.written[fault.addr] >= longint'(fault.cycles)) begin
        state.data[fault.addr][fault.col] = fault.value;
        state_apply_stuck(state, fault.addr);
      end
    end
  endfunction

  // Words reached by an access, and the read data of an address that reaches none
  function automatic bit state_decode(const ref mem_state_t state, input int unsigned addr,
                                      ref int unsigned targets[$]);
    targets.delete();
    if (state.at_word.exists(addr)) begin
      foreach (state.at_word[addr][slot]) begin
        fault_t fault = state.faults[state.at_word[addr][slot]];
        if (fault.kind == FaultDecoderNone) return fault.value;
      end
    end
    targets.push_back(addr);
    if (state.at_word.exists(addr)) begin
      foreach (state.at_word[addr][slot]) begin
        fault_t fault = state.faults[state.at_word[addr][slot]];
        if (fault.kind == FaultDecoderAlias) begin
          bit known = 1'b0;
          foreach (targets[target]) known |= targets[target] == fault.aggr_addr;
          if (!known) targets.push_back(fault.aggr_addr);
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic void state_write(ref mem_state_t state, input int unsigned addr,
                                      input word_t data, input longint cycle);
    int unsigned targets[$];
    word_t previous[$];
    word_t mask = width_mask(state.bits);
    if (addr >= state.words) return;
    state_settle(state, cycle);
    void'(state_decode(state, addr, targets));

    // Store the word in every reached word, minus failed transitions
    foreach (targets[position]) begin
      int unsigned target = targets[position];
      word_t next = data & mask;
      previous.push_back(state.data[target]);
      if (state.at_word.exists(target)) begin
        foreach (state.at_word[target][slot]) begin
          fault_t fault = state.faults[state.at_word[target][slot]];
          if (fault.kind == FaultTransition && state.data[target][fault.col] == !fault.value &&
              next[fault.col] == fault.value) begin
            next[fault.col] = !fault.value;
          end
        end
      end
      state.data[target] = next;
      state.written[target] = cycle;
      state_apply_stuck(state, target);
    end

    // Disturb the victims of aggressors that made their transition
    foreach (targets[position]) begin
      int unsigned target = targets[position];
      if (!state.by_aggressor.exists(target)) continue;
      foreach (state.by_aggressor[target][slot]) begin
        fault_t fault = state.faults[state.by_aggressor[target][slot]];
        if (previous[position][fault.aggr_col] == !fault.aggr_value &&
            state.data[target][fault.aggr_col] == fault.aggr_value) begin
          if (fault.kind == FaultCouplingInv) begin
            state.data[fault.addr][fault.col] = !state.data[fault.addr][fault.col];
          end else begin
            state.data[fault.addr][fault.col] = fault.value;
          end
          state_apply_stuck(state, fault.addr);
        end
      end
    end
  endfunction

  function automatic word_t state_read(ref mem_state_t state, input int unsigned addr,
                                       input longint cycle);
    int unsigned targets[$];
    bit none_value;
    word_t mask = width_mask(state.bits);
    word_t result = mask;
    if (addr >= state.words) return '0;
    state_settle(state, cycle);
    none_value = state_decode(state, addr, targets);
    if (targets.size() == 0) return none_value ? mask : '0;

    // AND the reached words, each with its state coupling
    foreach (targets[position]) begin
      int unsigned target = targets[position];
      word_t word = state.data[target];
      if (state.at_word.exists(target)) begin
        foreach (state.at_word[target][slot]) begin
          fault_t fault = state.faults[state.at_word[target][slot]];
          if (fault.kind == FaultCouplingState &&
              state.data[fault.aggr_addr][fault.aggr_col] == fault.aggr_value) begin
            word[fault.col] = fault.value;
          end
        end
      end
      result &= word;
    end
    return result;
  endfunction

  // Live macros

  function automatic void check_mem(input int unsigned mem);
    if (mem >= MaxMems) $fatal(1, "no memory %0d", mem);
  endfunction

  function automatic void configure(input int unsigned mem, input int unsigned words,
                                    input int unsigned bits);
    if (mem >= MaxMems || words == 0 || bits == 0 || bits > WordBits) begin
      $fatal(1, "bad macro geometry: memory %0d, %0d x %0d", mem, words, bits);
    end
    if (configured[mem] && live[mem].words == words && live[mem].bits == bits) return;
    state_init(live[mem], words, bits, '0, longint'(edge_count));
    foreach (live[mem].data[addr]) live[mem].data[addr] = random_word(bits);
    configured[mem] = 1'b1;
  endfunction

  // Take the reference geometry when no macro has configured the memory yet
  function automatic void ensure(input int unsigned mem);
    check_mem(mem);
    if (!configured[mem]) begin
      if (mem >= RefNumMems) $fatal(1, "memory %0d has no macro", mem);
      configure(mem, int'(RefGeometry[mem].last_addr) + 1, int'(RefGeometry[mem].last_col) + 1);
    end
  endfunction

  function automatic int unsigned mem_words(input int unsigned mem);
    ensure(mem);
    return live[mem].words;
  endfunction

  function automatic int unsigned mem_bits(input int unsigned mem);
    ensure(mem);
    return live[mem].bits;
  endfunction

  function automatic void clear_faults(input int unsigned mem);
    ensure(mem);
    state_clear_faults(live[mem]);
  endfunction

  function automatic void add_fault(input int unsigned mem, input fault_t fault);
    ensure(mem);
    state_add_fault(live[mem], fault);
  endfunction

  function automatic int unsigned fault_count(input int unsigned mem);
    ensure(mem);
    return live[mem].faults.size();
  endfunction

  function automatic fault_t get_fault(input int unsigned mem, input int unsigned index);
    ensure(mem);
    return live[mem].faults[index];
  endfunction

  // Stored word, after retention, without decoder or state-coupling effects
  function automatic word_t peek(input int unsigned mem, input int unsigned addr);
    ensure(mem);
    state_settle(live[mem], longint'(edge_count));
    return live[mem].data[addr];
  endfunction

  // Store a word directly; stuck-at cells keep their value
  function automatic void poke(input int unsigned mem, input int unsigned addr, input word_t data);
    ensure(mem);
    live[mem].data[addr] = data & width_mask(live[mem].bits);
    live[mem].written[addr] = longint'(edge_count);
    state_apply_stuck(live[mem], addr);
  endfunction

  function automatic void fill(input int unsigned mem, input word_t data);
    ensure(mem);
    for (int unsigned addr = 0; addr < live[mem].words; addr++) poke(mem, addr, data);
  endfunction

  // Copy of the live macro, for a predictor
  function automatic mem_state_t snapshot(input int unsigned mem);
    ensure(mem);
    state_settle(live[mem], longint'(edge_count));
    return live[mem];
  endfunction

  // Clock and access log

  // Count an edge once, whichever macro sees it first. Read at the rising
  // edge itself, cycle_now() may not include that edge yet, so sample it away
  // from the edge.
  function automatic void note_edge(input longint unsigned now);
    if (!edge_seen || now != last_edge_time) begin
      edge_count++;
      last_edge_time = now;
      edge_seen = 1'b1;
    end
  endfunction

  function automatic longint unsigned cycle_now();
    return edge_count;
  endfunction

  function automatic void log_on(input int unsigned mem, input bit enable);
    check_mem(mem);
    log_enabled[mem] = enable;
  endfunction

  function automatic void clear_log(input int unsigned mem);
    check_mem(mem);
    access_log[mem].delete();
  endfunction

  function automatic int unsigned log_size(input int unsigned mem);
    check_mem(mem);
    return access_log[mem].size();
  endfunction

  function automatic access_t log_entry(input int unsigned mem, input int unsigned index);
    check_mem(mem);
    return access_log[mem][index];
  endfunction

  // Access of a macro at the current edge
  function automatic word_t macro_access(input int unsigned mem, input bit write,
                                         input int unsigned addr, input word_t data);
    access_t entry;
    word_t   result = '0;
    ensure(mem);
    if (write) begin
      state_write(live[mem], addr, data, longint'(edge_count));
    end else begin
      result = state_read(live[mem], addr, longint'(edge_count));
    end
    if (log_enabled[mem]) begin
      entry.cycle = edge_count;
      entry.write = write;
      entry.addr  = addr;
      entry.data  = write ? data & width_mask(live[mem].bits) : result;
      access_log[mem].push_back(entry);
    end
    return result;
  endfunction

endpackage
