// Memory BIST reference model

package kl_mbist_model_pkg;

  import kl_mbist_pkg::*;
  import kl_mbist_fault_pkg::*;

  localparam int unsigned NumSubAnalyzers = 6;
  localparam int unsigned FailCountMax = 65535;

  // Geometry

  typedef struct {
    int unsigned words;
    int unsigned data_bits;
    int unsigned rows;
    int unsigned ios;
    int unsigned cols;
  } geom_t;

  function automatic geom_t make_geom(input int unsigned words, input int unsigned data_bits,
                                      input int unsigned rows, input int unsigned ios);
    geom_t geom;
    geom.words = words;
    geom.data_bits = data_bits;
    geom.rows = rows;
    geom.ios = ios;
    geom.cols = data_bits + ios;
    return geom;
  endfunction

  function automatic geom_t ref_geom(input int unsigned mem);
    case (mem)
      0: return make_geom(256, 32, 2, 2);
      1: return make_geom(2048, 39, 2, 0);
      2: return make_geom(64, 254, 1, 2);
      default: $fatal(1, "no memory %0d in the reference configuration", mem);
    endcase
    return make_geom(0, 0, 0, 0);
  endfunction

  function automatic int unsigned geom_words(input int unsigned mem);
    return ref_geom(mem).words;
  endfunction

  function automatic int unsigned geom_data_bits(input int unsigned mem);
    return ref_geom(mem).data_bits;
  endfunction

  function automatic int unsigned geom_rows(input int unsigned mem);
    return ref_geom(mem).rows;
  endfunction

  function automatic int unsigned geom_ios(input int unsigned mem);
    return ref_geom(mem).ios;
  endfunction

  function automatic int unsigned geom_cols(input int unsigned mem);
    return ref_geom(mem).cols;
  endfunction

  // Backgrounds

  function automatic bit background_bit(input int unsigned bg, input int unsigned addr,
                                        input int unsigned col);
    case (bg)
      0: return 1'b0;
      1: return (addr % 2) != (col % 2);
      2: return addr % 2 == 1;
      default: return col % 2 == 1;
    endcase
  endfunction

  // Word that an operation with data d writes or expects in columns 0 to width - 1
  function automatic word_t pattern_word(input int unsigned bg, input int unsigned addr,
                                         input int unsigned width, input bit data);
    word_t word;
    for (int unsigned col = 0; col < WordBits; col++) begin
      word[col] = background_bit(bg, addr, col) ^ data;
    end
    return word & width_mask(width);
  endfunction

  // Programs

  typedef struct {
    bit          pause;
    bit          down;
    int unsigned count;
    bit          write[MaxOps];
    bit          data[MaxOps];
  } elem_t;

  typedef struct {elem_t elems[$];} program_t;

  // PROG register values of a user program
  typedef logic [31:0] prog_regs_t[MaxElements];

  // Parse the element notation of the program table, for example "u(w0); d(r1,w0); P"
  function automatic program_t parse_program(input string text);
    program_t march;
    elem_t element;
    bit in_element = 1'b0;
    int unsigned pos = 0;
    while (pos < text.len()) begin
      byte symbol = text.getc(pos);
      if (!in_element && (symbol == "u" || symbol == "d" || symbol == "P")) begin
        element.pause = symbol == "P";
        element.down  = symbol == "d";
        element.count = 0;
        foreach (element.write[j]) begin
          element.write[j] = 1'b0;
          element.data[j]  = 1'b0;
        end
        if (element.pause) march.elems.push_back(element);
        else in_element = 1'b1;
      end else if (in_element && (symbol == "w" || symbol == "r")) begin
        element.write[element.count] = symbol == "w";
        element.data[element.count]  = text.getc(pos + 1) == "1";
        element.count++;
        pos++;
      end else if (in_element && symbol == ")") begin
        march.elems.push_back(element);
        in_element = 1'b0;
      end
      pos++;
    end
    return march;
  endfunction

  function automatic string builtin_text(input int unsigned prog);
    case (prog)
      0: return "u(w0); u(r0,w1); d(r1,w0)";
      1: return "u(w0); u(r0,w1); u(r1,w0); d(r0,w1); d(r1,w0); u(r0)";
      2:
      return {
        "u(w0); u(r0,r0,w0,r0,w1); u(r1,r1,w1,r1,w0); ",
        "d(r0,r0,w0,r0,w1); d(r1,r1,w1,r1,w0); u(r0)"
      };
      3: return "u(w0); P; u(r0,w1); P; u(r1)";
      default: return "";
    endcase
  endfunction

  // User program element from a PROG register value
  function automatic elem_t user_element(input logic [31:0] value);
    elem_t element;
    element.pause = value[21];
    element.down  = value[20];
    element.count = int'(value[19:16]);
    for (int unsigned j = 0; j < MaxOps; j++) begin
      element.write[j] = value[2*j+1];
      element.data[j]  = value[2*j];
    end
    return element;
  endfunction

  // PROG register value of an element
  function automatic logic [31:0] user_value(input elem_t element);
    logic [31:0] value = '0;
    value[21] = element.pause;
    value[20] = element.down;
    value[19:16] = 4'(element.count);
    for (int unsigned j = 0; j < MaxOps; j++) begin
      value[2*j+1] = element.write[j];
      value[2*j]   = element.data[j];
    end
    return value;
  endfunction

  function automatic program_t program_of(input int unsigned prog, input prog_regs_t user_program,
                                          input int unsigned prog_length);
    program_t march;
    if (prog < 4) return parse_program(builtin_text(prog));
    for (int unsigned index = 0; index < prog_length && index < MaxElements; index++) begin
      march.elems.push_back(user_element(user_program[index]));
    end
    return march;
  endfunction

  function automatic int unsigned ops_per_word(input program_t march);
    int unsigned ops = 0;
    foreach (march.elems[index]) begin
      if (!march.elems[index].pause) ops += march.elems[index].count;
    end
    return ops;
  endfunction

  function automatic int unsigned pause_elements(input program_t march);
    int unsigned pauses = 0;
    foreach (march.elems[index]) pauses += int'(march.elems[index].pause);
    return pauses;
  endfunction

  function automatic int unsigned background_count(input logic [3:0] bg_mask);
    return $countones(bg_mask);
  endfunction

  // Slots of a whole pass, before any early stop
  function automatic longint unsigned pass_slots(input program_t march, input int unsigned words,
                                                 input logic [3:0] bg_mask,
                                                 input longint unsigned pause_cycles);
    return longint'(background_count(bg_mask)) * (longint'(ops_per_word(march)) * longint'(words) +
                                                  longint'(pause_elements(march)) * pause_cycles);
  endfunction

  // Pass timing, relative to E
  localparam longint unsigned FirstSlot = 2;
  localparam longint unsigned NextPassGap = 6;
  localparam longint unsigned VerifyGap = 10;
  localparam longint unsigned ReleaseGap = 4;

  // Access log cycle of slot k of a pass with slot 0 in cycle E + t0. The
  // slot is at the macro pins in cycle E + t0 + k, so the macro takes it at
  // the edge that ends that cycle.
  function automatic longint slot_edge(input longint e_edge, input longint t0,
                                       input longint unsigned slot);
    return e_edge + t0 + longint'(slot) + 1;
  endfunction

  // Repair and steering

  typedef struct {
    bit          row_valid[MaxSpareRows];
    int unsigned row_addr[MaxSpareRows];
    int unsigned col[MaxSpareIos];
  } repair_t;

  // All fields zero, as the SOL registers read without a repairable verdict
  function automatic repair_t empty_repair();
    repair_t repair;
    foreach (repair.row_valid[row]) begin
      repair.row_valid[row] = 1'b0;
      repair.row_addr[row]  = 0;
    end
    foreach (repair.col[index]) repair.col[index] = 0;
    return repair;
  endfunction

  // Repair register after por_ni: no row, the spare IOs removed
  function automatic repair_t reset_repair(input geom_t geom);
    repair_t repair = empty_repair();
    for (int unsigned index = 0; index < geom.ios; index++) begin
      repair.col[index] = geom.cols - geom.ios + index;
    end
    return repair;
  endfunction

  function automatic kl_mbist_repair_t repair_to_reg(input repair_t repair);
    kl_mbist_repair_t value = '0;
    for (int unsigned row = 0; row < MaxSpareRows; row++) begin
      value.rows[row].valid = repair.row_valid[row];
      value.rows[row].addr  = AddrWidth'(repair.row_addr[row]);
    end
    for (int unsigned index = 0; index < MaxSpareIos; index++) begin
      value.cols[index] = ColWidth'(repair.col[index]);
    end
    return value;
  endfunction

  function automatic repair_t repair_from_reg(input kl_mbist_repair_t value);
    repair_t repair;
    for (int unsigned row = 0; row < MaxSpareRows; row++) begin
      repair.row_valid[row] = value.rows[row].valid;
      repair.row_addr[row]  = int'(value.rows[row].addr);
    end
    for (int unsigned index = 0; index < MaxSpareIos; index++) begin
      repair.col[index] = int'(value.cols[index]);
    end
    return repair;
  endfunction

  function automatic bit repair_equal(input repair_t left, input repair_t right);
    foreach (left.row_valid[row]) begin
      if (left.row_valid[row] != right.row_valid[row]) return 1'b0;
      if (left.row_addr[row] != right.row_addr[row]) return 1'b0;
    end
    foreach (left.col[index]) if (left.col[index] != right.col[index]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic string repair_text(input repair_t repair);
    return $sformatf(
        "rows %0s%0d %0s%0d cols %0d %0d",
        repair.row_valid[0] ? "" : "-",
        repair.row_addr[0],
        repair.row_valid[1] ? "" : "-",
        repair.row_addr[1],
        repair.col[0],
        repair.col[1]
    );
  endfunction

  // Physical column of data bit i
  function automatic int unsigned steer_column(input int unsigned bit_index, input int unsigned ios,
                                               input repair_t repair);
    int unsigned col = bit_index;
    if (ios >= 1 && bit_index >= repair.col[0]) col++;
    if (ios >= 2 && bit_index + 1 >= repair.col[1]) col++;
    return col;
  endfunction

  // Data bit driven on physical column c by a write, or -1 for a constant 0
  function automatic int write_source(input int unsigned col, input geom_t geom,
                                      input repair_t repair);
    int unsigned bit_index = col;
    if (geom.ios >= 1 && col > repair.col[0]) bit_index--;
    if (geom.ios >= 2 && col > repair.col[1]) bit_index--;
    if (bit_index >= geom.data_bits) return -1;
    return int'(bit_index);
  endfunction

  function automatic word_t steer_read(input word_t physical, input geom_t geom,
                                       input repair_t repair);
    word_t data = '0;
    for (int unsigned bit_index = 0; bit_index < geom.data_bits; bit_index++) begin
      data[bit_index] = physical[steer_column(bit_index, geom.ios, repair)];
    end
    return data;
  endfunction

  function automatic word_t steer_write(input word_t data, input geom_t geom,
                                        input repair_t repair);
    word_t physical = '0;
    for (int unsigned col = 0; col < geom.cols; col++) begin
      int source = write_source(col, geom, repair);
      if (source >= 0) physical[col] = data[source];
    end
    return physical;
  endfunction

  // Fail records

  typedef struct {
    int unsigned     mem;
    bit              repaired;
    int unsigned     addr;
    int unsigned     count;
    int unsigned     col0;
    int unsigned     col1;
    int unsigned     bg;
    int unsigned     element;
    int unsigned     op;
    longint unsigned slot;
    word_t           mismatch;
  } record_t;

  function automatic kl_mbist_fail_t record_fail(input record_t record);
    kl_mbist_fail_t fail = '0;
    fail.valid = 1'b1;
    fail.mem = MemIdxWidth'(record.mem);
    fail.repaired = record.repaired;
    fail.addr = AddrWidth'(record.addr);
    fail.count = 2'(record.count);
    fail.col0 = ColWidth'(record.col0);
    fail.col1 = ColWidth'(record.col1);
    fail.tag.bg = kl_mbist_bg_e'(record.bg);
    fail.tag.element = ElemIdxWidth'(record.element);
    fail.tag.op = OpIdxWidth'(record.op);
    return fail;
  endfunction

  function automatic string record_text(input record_t record);
    return $sformatf(
        "mem %0d %0s addr %0d count %0d cols %0d %0d bg %0d element %0d op %0d slot %0d",
        record.mem,
        record.repaired ? "verify" : "raw",
        record.addr,
        record.count,
        record.col0,
        record.col1,
        record.bg,
        record.element,
        record.op,
        record.slot
    );
  endfunction

  // Record of a read with mismatching columns
  function automatic record_t make_record(input int unsigned mem, input bit repaired,
                                          input int unsigned addr, input word_t mismatch);
    record_t record;
    int unsigned found = 0;
    record.mem = mem;
    record.repaired = repaired;
    record.addr = addr;
    record.mismatch = mismatch;
    record.col0 = 0;
    record.col1 = 0;
    for (int unsigned col = 0; col < WordBits; col++) begin
      if (mismatch[col]) begin
        if (found == 0) record.col0 = col;
        if (found == 1) record.col1 = col;
        found++;
      end
    end
    if (found == 1) record.col1 = record.col0;
    record.count = found > 3 ? 3 : found;
    record.bg = 0;
    record.element = 0;
    record.op = 0;
    record.slot = 0;
    return record;
  endfunction

  // Analysis

  typedef struct {
    int unsigned rows[$];
    int unsigned cols[$];
    int unsigned decisions;
    bit          alive;
  } analyzer_t;

  // Decision k of sub-analyzer n: 1 for a row
  function automatic bit order_row(input int unsigned analyzer, input int unsigned decision);
    string order;
    case (analyzer)
      0: order = "RRCC";
      1: order = "RCRC";
      2: order = "RCCR";
      3: order = "CRRC";
      4: order = "CRCR";
      default: order = "CCRR";
    endcase
    return order.getc(decision) == "R";
  endfunction

  function automatic bit holds(const ref int unsigned items[$], input int unsigned item);
    foreach (items[index]) if (items[index] == item) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void analyzer_reset(ref analyzer_t analyzer);
    analyzer.rows.delete();
    analyzer.cols.delete();
    analyzer.decisions = 0;
    analyzer.alive = 1'b1;
  endfunction

  // Follow one record; returns 1 when the record fails the sub-analyzer
  function automatic bit analyzer_step(ref analyzer_t analyzer, input int unsigned index,
                                       input record_t record, input int unsigned rows,
                                       input int unsigned ios);
    int unsigned wanted[$];
    if (!analyzer.alive) return 1'b0;
    if (holds(analyzer.rows, record.addr)) return 1'b0;
    if (record.count <= 2 && holds(
            analyzer.cols, record.col0
        ) && holds(
            analyzer.cols, record.col1
        )) begin
      return 1'b0;
    end
    if (analyzer.decisions == 4) begin
      analyzer.alive = 1'b0;
      return 1'b1;
    end
    if (order_row(index, analyzer.decisions)) begin
      if (analyzer.rows.size() < rows) analyzer.rows.push_back(record.addr);
      else analyzer.alive = 1'b0;
    end else if (record.count > 2) begin
      analyzer.alive = 1'b0;
    end else begin
      wanted = analyzer.cols;
      if (!holds(wanted, record.col0)) wanted.push_back(record.col0);
      if (!holds(wanted, record.col1)) wanted.push_back(record.col1);
      if (wanted.size() <= ios) analyzer.cols = wanted;
      else analyzer.alive = 1'b0;
    end
    analyzer.decisions++;
    return !analyzer.alive;
  endfunction

  typedef struct {
    kl_mbist_verdict_e verdict;
    repair_t           solution;
    int unsigned       rows_used;
    int unsigned       ios_used;
    int                chosen;
    int                kill_index;
    bit                alive[NumSubAnalyzers];
  } analysis_t;

  // Columns of a solution, filled up to exactly C with the highest free columns
  function automatic void fill_columns(input int unsigned held[$], input int unsigned ios,
                                       input int unsigned cols, ref repair_t solution);
    int unsigned chosen[$] = held;
    int unsigned col = cols;
    while (chosen.size() < ios && col > 0) begin
      col--;
      if (!holds(chosen, col)) chosen.push_back(col);
    end
    chosen.sort();
    foreach (solution.col[index]) solution.col[index] = 0;
    foreach (chosen[index]) solution.col[index] = chosen[index];
  endfunction

  function automatic analysis_t analysis_end(ref analyzer_t analyzers[NumSubAnalyzers],
                                             input int unsigned record_count, input int kill_index,
                                             input geom_t geom);
    analysis_t   result;
    int unsigned best = 0;
    result.chosen = -1;
    result.kill_index = kill_index;
    result.rows_used = 0;
    result.ios_used = 0;
    result.solution = empty_repair();

    // Take the alive sub-analyzer with the fewest spares
    foreach (analyzers[index]) begin
      int unsigned used = analyzers[index].rows.size() + analyzers[index].cols.size();
      result.alive[index] = analyzers[index].alive;
      if (analyzers[index].alive && (result.chosen < 0 || used < best)) begin
        result.chosen = index;
        best = used;
      end
    end

    if (record_count == 0) begin
      result.verdict = VerdictNoFail;
    end else if (result.chosen < 0) begin
      result.verdict = VerdictUnrepairable;
    end else begin
      result.verdict   = VerdictRepairable;
      result.rows_used = analyzers[result.chosen].rows.size();
      result.ios_used  = analyzers[result.chosen].cols.size();
      foreach (analyzers[result.chosen].rows[row]) begin
        result.solution.row_valid[row] = 1'b1;
        result.solution.row_addr[row]  = analyzers[result.chosen].rows[row];
      end
      fill_columns(analyzers[result.chosen].cols, geom.ios, geom.cols, result.solution);
    end
    return result;
  endfunction

  function automatic analysis_t analyze(const ref record_t records[$], input geom_t geom);
    // The lint counts a variable that is only passed by reference as unused
    /* verilator lint_off UNUSEDSIGNAL */
    analyzer_t analyzers[NumSubAnalyzers];
    /* verilator lint_on UNUSEDSIGNAL */
    int kill_index = -1;
    int unsigned alive = NumSubAnalyzers;
    foreach (analyzers[index]) analyzer_reset(analyzers[index]);
    foreach (records[position]) begin
      foreach (analyzers[index]) begin
        if (analyzer_step(analyzers[index], index, records[position], geom.rows, geom.ios)) begin
          alive--;
          if (alive == 0) kill_index = position;
        end
      end
    end
    return analysis_end(analyzers, records.size(), kill_index, geom);
  endfunction

  // Pass simulator

  typedef struct {
    word_t data[MaxSpareRows];
    bit    written[MaxSpareRows];
  } spare_t;

  typedef struct {
    int unsigned     mem;
    geom_t           geom;
    program_t        march;
    logic [3:0]      bg_mask;
    longint unsigned pause_cycles;
    bit              repaired;
    repair_t         repair;
    bit              early_stop;
    longint          first_edge;
    bit              keep_accesses;
  } pass_cfg_t;

  typedef struct {
    record_t         records[$];
    longint unsigned slots;
    bit              stopped;
    int              kill_index;
    bit              uncertain;
    access_t         accesses[$];
  } pass_out_t;

  // Run one pass on a private state. The macro takes slot k at edge
  // first_edge + k. With early stop the sub-analyzers follow the records, and
  // the pass ends four slots after the record that fails the last of them.
  function automatic void run_pass(const ref pass_cfg_t cfg, ref mem_state_t state,
                                   ref spare_t spare, ref pass_out_t out);
    // The lint counts a variable that is only passed by reference as unused
    /* verilator lint_off UNUSEDSIGNAL */
    analyzer_t analyzers[NumSubAnalyzers];
    /* verilator lint_on UNUSEDSIGNAL */
    int unsigned alive = NumSubAnalyzers;
    longint unsigned total;
    longint unsigned slot = 0;
    longint unsigned stop_slot = 0;
    int unsigned width = cfg.repaired ? cfg.geom.data_bits : cfg.geom.cols;
    out.records.delete();
    out.accesses.delete();
    out.stopped = 1'b0;
    out.kill_index = -1;
    out.uncertain = 1'b0;
    total = pass_slots(cfg.march, cfg.geom.words, cfg.bg_mask, cfg.pause_cycles);
    foreach (analyzers[index]) analyzer_reset(analyzers[index]);

    for (int unsigned bg = 0; bg < NumBackgrounds; bg++) begin
      if (!cfg.bg_mask[bg]) continue;
      foreach (cfg.march.elems[element]) begin
        elem_t current = cfg.march.elems[element];
        if (current.pause) begin
          slot += cfg.pause_cycles;
          continue;
        end
        for (int unsigned step = 0; step < cfg.geom.words; step++) begin
          int unsigned addr = current.down ? cfg.geom.words - 1 - step : step;
          for (int unsigned op = 0; op < current.count; op++) begin
            longint access_edge = cfg.first_edge + longint'(slot);
            word_t  expected = pattern_word(bg, addr, width, current.data[op]);
            word_t  physical;
            word_t  seen;
            if (out.stopped && slot >= stop_slot) break;

            // Write the macro, and a matching spare row in the verify test
            if (current.write[op]) begin
              physical = cfg.repaired ? steer_write(expected, cfg.geom, cfg.repair) : expected;
              state_write(state, addr, physical, access_edge);
              if (cfg.repaired) begin
                foreach (spare.data[row]) begin
                  if (row < cfg.geom.rows && cfg.repair.row_valid[row] &&
                      cfg.repair.row_addr[row] == addr) begin
                    spare.data[row] = expected;
                    spare.written[row] = 1'b1;
                  end
                end
              end
            end else begin
              int spare_row = -1;
              physical = state_read(state, addr, access_edge);
              seen = physical;
              if (cfg.repaired) begin
                for (int row = int'(cfg.geom.rows) - 1; row >= 0; row--) begin
                  if (cfg.repair.row_valid[row] && cfg.repair.row_addr[row] == addr)
                    spare_row = row;
                end
                if (spare_row >= 0) begin
                  seen = spare.data[spare_row];
                  out.uncertain |= !spare.written[spare_row];
                end else begin
                  seen = steer_read(physical, cfg.geom, cfg.repair);
                end
              end

              // Compare, and follow the record with the sub-analyzers
              if ((seen ^ expected) != '0 && !out.stopped) begin
                record_t record = make_record(cfg.mem, cfg.repaired, addr, seen ^ expected);
                record.bg = bg;
                record.element = element;
                record.op = op;
                record.slot = slot;
                out.records.push_back(record);
                if (cfg.early_stop && !cfg.repaired) begin
                  foreach (analyzers[index]) begin
                    if (analyzer_step(
                            analyzers[index], index, record, cfg.geom.rows, cfg.geom.ios
                        )) begin
                      alive--;
                    end
                  end
                  if (alive == 0) begin
                    out.stopped = 1'b1;
                    out.kill_index = out.records.size() - 1;
                    stop_slot = slot + 5;
                  end
                end
              end
            end

            if (cfg.keep_accesses) begin
              access_t entry;
              entry.cycle = access_edge;
              entry.write = current.write[op];
              entry.addr  = addr;
              entry.data  = physical;
              out.accesses.push_back(entry);
            end
            slot++;
          end
          if (out.stopped && slot >= stop_slot) break;
        end
        if (out.stopped && slot >= stop_slot) break;
      end
      if (out.stopped && slot >= stop_slot) break;
    end

    out.slots = out.stopped && stop_slot < total ? stop_slot : total;
  endfunction

  // Whole run

  typedef struct {
    logic [MaxMems-1:0] mem_select;
    int unsigned        prog;
    prog_regs_t         user_program;
    int unsigned        prog_length;
    logic [3:0]         bg_mask;
    bit                 repair_en;
    bit                 verify_en;
    bit                 early_stop;
    longint unsigned    pause_cycles;
    int unsigned        fail_index;
  } run_cfg_t;

  function automatic run_cfg_t key_on_cfg();
    run_cfg_t cfg;
    cfg.mem_select = '1;
    cfg.prog = 1;
    foreach (cfg.user_program[index]) cfg.user_program[index] = '0;
    cfg.prog_length = 0;
    cfg.bg_mask = 4'b0011;
    cfg.repair_en = 1'b1;
    cfg.verify_en = 1'b1;
    cfg.early_stop = 1'b0;
    cfg.pause_cycles = 4096;
    cfg.fail_index = 1;
    return cfg;
  endfunction

  // Macro contents, repair registers and spare rows of every memory
  typedef struct {
    mem_state_t mems[RefNumMems];
    repair_t    repairs[RefNumMems];
    spare_t     spares[RefNumMems];
  } run_state_t;

  // Live macro contents and faults, with the given repair registers
  function automatic void state_from_live(ref run_state_t state,
                                          input repair_t repairs[RefNumMems]);
    for (int unsigned mem = 0; mem < RefNumMems; mem++) begin
      state.mems[mem] = snapshot(mem);
      state.repairs[mem] = repairs[mem];
      foreach (state.spares[mem].data[row]) begin
        state.spares[mem].data[row] = '0;
        state.spares[mem].written[row] = 1'b0;
      end
    end
  endfunction

  function automatic void state_por_repairs(ref run_state_t state);
    for (int unsigned mem = 0; mem < RefNumMems; mem++) begin
      state.repairs[mem] = reset_repair(ref_geom(mem));
    end
  endfunction

  typedef struct {
    bit               selected;
    kl_mbist_status_e status;
    analysis_t        repair_analysis;
    repair_t          repair;
    record_t          raw_records[$];
    record_t          verify_records[$];
    longint unsigned  raw_slots;
    longint unsigned  verify_slots;
    longint           raw_t0;
    longint           verify_t0;
    bit               verified;
  } mem_result_t;

  typedef struct {
    mem_result_t mems[RefNumMems];
    bit          pass;
    int unsigned fail_count;
    bit          capture_valid;
    record_t     capture;
    longint      slot0[$];
    longint      release_edge;
    bit          uncertain;
  } run_result_t;

  function automatic int unsigned count_records(const ref record_t records[$],
                                                input int unsigned index, ref run_result_t result,
                                                input int unsigned seen);
    foreach (records[position]) begin
      seen++;
      if (seen == index) begin
        result.capture_valid = 1'b1;
        result.capture = records[position];
      end
    end
    result.fail_count = seen > FailCountMax ? FailCountMax : seen;
    return seen;
  endfunction

  // Predict a run from E. e_edge is the cycle_now() value of edge E, so that
  // retention faults see the true times. The state is left as the run leaves
  // it, and release_edge is F relative to E.
  function automatic void predict_run(const ref run_cfg_t cfg, ref run_state_t state,
                                      input longint e_edge, ref run_result_t result);
    program_t march = program_of(cfg.prog, cfg.user_program, cfg.prog_length);
    longint t0 = FirstSlot;
    longint gap = 0;
    bit first = 1'b1;
    int unsigned seen = 0;
    result.pass = 1'b1;
    result.fail_count = 0;
    result.capture_valid = 1'b0;
    result.capture = make_record(0, 1'b0, 0, '0);
    result.slot0.delete();
    result.uncertain = 1'b0;

    for (int unsigned mem = 0; mem < RefNumMems; mem++) begin
      geom_t geom = ref_geom(mem);
      pass_cfg_t pass;
      pass_out_t out;
      mem_result_t current;
      current.selected = cfg.mem_select[mem];
      current.status = StatusNotTested;
      current.repair_analysis.verdict = VerdictNone;
      current.repair_analysis.chosen = -1;
      current.repair_analysis.kill_index = -1;
      current.repair_analysis.rows_used = 0;
      current.repair_analysis.ios_used = 0;
      current.repair_analysis.solution = empty_repair();
      foreach (current.repair_analysis.alive[index]) current.repair_analysis.alive[index] = 1'b0;
      current.repair = state.repairs[mem];
      current.raw_slots = 0;
      current.verify_slots = 0;
      current.raw_t0 = -1;
      current.verify_t0 = -1;
      current.verified = 1'b0;
      if (!current.selected) begin
        result.mems[mem] = current;
        continue;
      end

      // Raw test
      if (!first) t0 += gap;
      first = 1'b0;
      pass.mem = mem;
      pass.geom = geom;
      pass.march = march;
      pass.bg_mask = cfg.bg_mask;
      pass.pause_cycles = cfg.pause_cycles;
      pass.repaired = 1'b0;
      pass.repair = state.repairs[mem];
      pass.early_stop = cfg.early_stop;
      pass.first_edge = slot_edge(e_edge, t0, 0);
      pass.keep_accesses = 1'b0;
      run_pass(pass, state.mems[mem], state.spares[mem], out);
      current.raw_records = out.records;
      current.raw_slots = out.slots;
      current.raw_t0 = t0;
      result.slot0.push_back(t0);
      seen = count_records(out.records, cfg.fail_index, result, seen);
      current.repair_analysis = analyze(out.records, geom);
      gap = longint'(out.slots) + NextPassGap;

      // Verdict, repair load and verify test
      case (current.repair_analysis.verdict)
        VerdictNoFail: current.status = StatusPassed;
        VerdictUnrepairable: current.status = StatusUnrepairable;
        default: begin
          if (!cfg.repair_en) begin
            current.status = StatusNotLoaded;
          end else begin
            state.repairs[mem] = current.repair_analysis.solution;
            current.repair = current.repair_analysis.solution;
            current.status = StatusRepaired;

            // Wait for the load, which adds four cycles to the gap
            gap = longint'(out.slots) + VerifyGap;
            if (cfg.verify_en) begin
              t0 += longint'(out.slots) + VerifyGap;
              pass.repaired = 1'b1;
              pass.repair = current.repair;
              pass.early_stop = 1'b0;
              pass.first_edge = slot_edge(e_edge, t0, 0);
              run_pass(pass, state.mems[mem], state.spares[mem], out);
              current.verify_records = out.records;
              current.verify_slots = out.slots;
              current.verify_t0 = t0;
              current.verified = 1'b1;
              result.slot0.push_back(t0);
              result.uncertain |= out.uncertain;
              seen = count_records(out.records, cfg.fail_index, result, seen);
              gap  = longint'(out.slots) + NextPassGap;
              if (out.records.size() != 0) current.status = StatusFailedRepair;
            end
          end
        end
      endcase
      if (current.status != StatusPassed && current.status != StatusRepaired) result.pass = 1'b0;
      result.mems[mem] = current;
    end

    // F comes two cycles before the next slot 0 would
    result.release_edge = first ? -1 : t0 + gap - NextPassGap + ReleaseGap;
  endfunction

  // Register images

  function automatic logic [31:0] result_value(input mem_result_t result);
    logic [31:0] value = '0;
    value[2:0]   = result.status;
    value[5:4]   = result.repair_analysis.verdict;
    value[9:8]   = 2'(result.repair_analysis.rows_used);
    value[13:12] = 2'(result.repair_analysis.ios_used);
    return value;
  endfunction

  function automatic logic [31:0] row_value(input repair_t repair, input int unsigned row);
    logic [31:0] value = '0;
    if (row >= MaxSpareRows) return value;
    value[31]   = repair.row_valid[row];
    value[15:0] = 16'(repair.row_addr[row]);
    return value;
  endfunction

  function automatic logic [31:0] cols_value(input repair_t repair);
    logic [31:0] value = '0;
    value[8:0]   = 9'(repair.col[0]);
    value[24:16] = 9'(repair.col[1]);
    return value;
  endfunction

  function automatic logic [31:0] capture_addr_value(input bit valid, input record_t record);
    logic [31:0] value = '0;
    if (!valid) return value;
    value[31] = 1'b1;
    value[19] = record.repaired;
    value[18:16] = 3'(record.mem);
    value[15:0] = 16'(record.addr);
    return value;
  endfunction

  function automatic logic [31:0] capture_cols_value(input bit valid, input record_t record);
    logic [31:0] value = '0;
    if (!valid) return value;
    value[29:28] = 2'(record.count);
    value[24:16] = 9'(record.col1);
    value[8:0]   = 9'(record.col0);
    return value;
  endfunction

  function automatic logic [31:0] capture_tag_value(input bit valid, input record_t record);
    logic [31:0] value = '0;
    if (!valid) return value;
    value[9:8] = 2'(record.bg);
    value[7:4] = 4'(record.element);
    value[2:0] = 3'(record.op);
    return value;
  endfunction

endpackage
