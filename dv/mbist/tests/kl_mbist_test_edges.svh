// Memory BIST edge-case tests

class edge_tests extends repair_tests;

  // Model replay

  // Accesses that the model expects of memory m in a whole run, from the
  // macros and repairs before it
  static function void expected_accesses(input run_cfg_t cfg, input run_result_t result,
                                         input longint e_edge, input int m, ref access_t list[$]);
    pass_cfg_t pass;
    pass_out_t out;
    mem_state_t state;
    spare_t spare;
    mem_result_t mem = result.mems[m];
    list.delete();
    if (!mem.selected) return;
    state = run_before.mems[m];
    foreach (spare.data[row]) begin
      spare.data[row] = '0;
      spare.written[row] = 1'b0;
    end
    pass.mem = m;
    pass.geom = ref_geom(m);
    pass.march = march_of(cfg);
    pass.bg_mask = cfg.bg_mask;
    pass.pause_cycles = cfg.pause_cycles;
    pass.repaired = 1'b0;
    pass.repair = run_before.repairs[m];
    pass.early_stop = cfg.early_stop;
    pass.first_edge = slot_edge(e_edge, mem.raw_t0, 0);
    pass.keep_accesses = 1'b1;
    run_pass(pass, state, spare, out);
    list = out.accesses;
    if (!mem.verified) return;
    pass.repaired = 1'b1;
    pass.repair = mem.repair;
    pass.early_stop = 1'b0;
    pass.first_edge = slot_edge(e_edge, mem.verify_t0, 0);
    run_pass(pass, state, spare, out);
    foreach (out.accesses[i]) list.push_back(out.accesses[i]);
  endfunction

  // The log of memory m must hold exactly the expected accesses taken up to
  // edge `last`, in order
  static function void compare_log(input int m, const ref access_t expected[$],
                                   input longint unsigned last, input string label);
    int unsigned count = 0;
    int unsigned errors = 0;
    foreach (expected[i]) if (expected[i].cycle <= last) count++;
    check(log_size(m) == count, $sformatf(
          "%s: memory %0d took %0d BIST accesses, expected %0d", label, m, log_size(m), count));
    for (int unsigned i = 0; i < count && i < log_size(m) && errors < 3; i++) begin
      access_t seen = log_entry(m, i);
      access_t want = expected[i];
      if (seen.cycle != want.cycle || seen.write != want.write || seen.addr != want.addr ||
          (want.write && seen.data != want.data)) begin
        check(1'b0, $sformatf(
              "%s: memory %0d access %0d %s addr %0d at edge %0d, expected %s addr %0d at edge %0d",
              label,
              m,
              i,
              seen.write ? "write" : "read",
              seen.addr,
              seen.cycle,
              want.write ? "write" : "read",
              want.addr,
              want.cycle
              ));
        errors++;
      end
    end
  endfunction

  static function void compare_run_logs(input run_cfg_t cfg, input run_result_t result,
                                        input longint e_edge, input longint unsigned last,
                                        input string label);
    access_t list[$];
    for (int m = 0; m < RefNumMems; m++) begin
      expected_accesses(cfg, result, e_edge, m, list);
      compare_log(m, list, last, label);
    end
  endfunction

  static function logic [31:0] user_word(input program_t march, input int k);
    if (k >= march.elems.size()) return '0;
    return user_value(march.elems[k]);
  endfunction

  // Early stop that meets a pause

  typedef struct {
    string           label;
    int              mem;
    logic [7:0]      select;
    string           text;          // user program, empty for the retention program
    logic [3:0]      bg_mask;
    longint unsigned pause;
    int              read_element;  // read element just before the pause
    int              from_end;      // kill word, counted back from the element's last word
    bit              trailing;      // one more failing word after the kill word
  } stop_case_t;

  // Slot of operation `op` on the word at `step` of element e in the first
  // background
  static function longint unsigned slot_of(input program_t march, input int unsigned words,
                                           input longint unsigned pause, input int e,
                                           input int unsigned step, input int unsigned op);
    longint unsigned slot = 0;
    for (int i = 0; i < e; i++) begin
      slot += march.elems[i].pause ? pause : longint'(march.elems[i].count) * words;
    end
    return slot + longint'(step) * march.elems[e].count + longint'(op);
  endfunction

  static function int unsigned addr_at(input program_t march, input int e, input int unsigned words,
                                       input int unsigned step);
    return march.elems[e].down ? words - 1 - step : step;
  endfunction

  // Put the faults of a case in place: failing words at a quarter and half of
  // the read element, then the kill word, which fails the last sub-analyzer.
  // Wide words defeat the spare IOs and one word too many defeats the rows.
  // Return the number of records up to the kill record.
  static function int unsigned stop_faults(input stop_case_t c, input program_t march,
                                           output int unsigned kill_addr,
                                           output int unsigned trail_addr);
    int unsigned words = words_in(c.mem);
    int unsigned kill_step = words - 1 - c.from_end;
    bit stuck = !march.elems[c.read_element].data[0];
    int unsigned early = spare_rows_in(c.mem);
    clear_all_faults();
    for (int i = 0; i < int'(early); i++) begin
      int unsigned addr = addr_at(march, c.read_element, words, (i + 1) * words / 4);
      if (spare_ios_in(c.mem) == 0) add_stuck(c.mem, addr, 3, stuck);
      else add_stuck_word(c.mem, addr, 0, 2, stuck);
    end
    kill_addr = addr_at(march, c.read_element, words, kill_step);
    if (spare_ios_in(c.mem) == 0) add_stuck(c.mem, kill_addr, 3, stuck);
    else add_stuck_word(c.mem, kill_addr, 0, 2, stuck);
    trail_addr = 0;
    if (c.trailing) begin
      trail_addr = addr_at(march, c.read_element, words, kill_step + 1);
      add_stuck(c.mem, trail_addr, 5, stuck);
    end
    return early + 1;
  endfunction

  static task stop_case(input stop_case_t c, inout int unsigned in_pause);
    run_cfg_t cfg;
    run_result_t result;
    program_t march;
    int unsigned words = words_in(c.mem);
    int unsigned count;
    int unsigned kill_addr;
    int unsigned trail_addr;
    longint unsigned kill_slot;
    longint unsigned total;
    longint unsigned slots;
    longint unsigned pause_start;
    longint unsigned stop_slot;
    longint unsigned t0;
    longint e_edge;
    int next = -1;
    string where;
    logic [31:0] capture_addr;
    logic [31:0] capture_cols;
    logic [31:0] capture_tag;
    logic [31:0] result_word;
    access_t list[$];

    // Configuration
    cfg =
        repair_cfg(c.select, c.text == "" ? ProgRetention : ProgUser, c.bg_mask, 1'b1, 1'b1, 1'b1);
    cfg.pause_cycles = c.pause;
    if (c.text != "") begin
      march = parse_program(c.text);
      cfg.prog_length = march.elems.size();
      foreach (cfg.user_program[k]) cfg.user_program[k] = user_word(march, k);
    end
    march = march_of(cfg);
    count = stop_faults(c, march, kill_addr, trail_addr);
    cfg.fail_index = count;

    // Slots by the slot rule
    kill_slot = slot_of(march, words, c.pause, c.read_element, words - 1 - c.from_end, 0);
    pause_start = slot_of(march, words, c.pause, c.read_element + 1, 0, 0);
    total = pass_slots(march, words, c.bg_mask, c.pause);
    slots = kill_slot + 5 < total ? kill_slot + 5 : total;
    stop_slot = kill_slot + 4;
    if (stop_slot > total) where = "after the pass-end marker";
    else if (stop_slot == total) where = "with the pass-end marker";
    else if (stop_slot < pause_start) where = "before the pause";
    else if (stop_slot < pause_start + c.pause) begin
      where = $sformatf("in the pause, at pause slot %0d of %0d", stop_slot - pause_start, c.pause);
      in_pause++;
    end else
      where = $sformatf(
          "after the pause, at slot %0d of the next element", stop_slot - pause_start - c.pause
      );
    note($sformatf(
         "%s: memory %0d word %0d kills at slot %0d of %0d, pause at %0d, early stop lands %s",
         c.label,
         c.mem,
         kill_addr,
         kill_slot,
         total,
         pause_start,
         where
         ));

    // Run and compare every register with the model
    model_run(cfg, c.label, result);
    e_edge = longint'(u_sys.ack_high_edge);
    compare_run_logs(cfg, result, e_edge, '1, c.label);

    // Outcome worked out by hand
    check(result.mems[c.mem].raw_slots == slots, $sformatf(
          "%s: model raw test of %0d slots, expected %0d",
          c.label,
          result.mems[c.mem].raw_slots,
          slots
          ));
    reg_read(mem_reg(c.mem, MemResult), result_word);
    check(result_word[2:0] == 3'(StatusUnrepairable) && result_word[5:4] == 2'(VerdictUnrepairable),
          $sformatf("%s: RESULT 0x%08h, expected unrepairable", c.label, result_word));
    reg_expect(RegFailCount, count);
    capture_addr = 32'h8000_0000 | (32'(c.mem) << 16) | kill_addr;
    capture_cols = spare_ios_in(c.mem) == 0 ?
        (32'h1 << 28) | (32'd3 << 16) | 32'd3 : (32'h3 << 28) | (32'd1 << 16);
    capture_tag = 32'(c.read_element) << 4;
    reg_expect(RegCaptureAddr, capture_addr);
    reg_expect(RegCaptureCols, capture_cols);
    reg_expect(RegCaptureTag, capture_tag);
    check(!pass_o, $sformatf("%s: pass_o high", c.label));

    // Pass timing: no access after the last slot, the next pass six cycles on
    t0 = u_sys.ack_high_edge + 2;
    for (int m = 0; m < c.mem; m++) begin
      if (c.select[m]) t0 += result.mems[m].raw_slots + 6;
    end
    for (int m = c.mem + 1; m < RefNumMems && next < 0; m++) if (c.select[m]) next = m;
    if (log_size(c.mem) != 0) begin
      access_t last = log_entry(c.mem, log_size(c.mem) - 1);
      check(last.cycle <= t0 + slots, $sformatf(
            "%s: memory %0d accessed at edge %0d, after the last slot at %0d",
            c.label,
            c.mem,
            last.cycle,
            t0 + slots
            ));
    end
    if (next >= 0) begin
      check(log_size(next) != 0 && log_entry(next, 0).cycle == t0 + slots + 6 + 1, $sformatf(
            "%s: memory %0d slot 0 not taken at edge %0d", c.label, next, t0 + slots + 7));
    end else begin
      check(req_fall_edge == t0 + slots + 4, $sformatf(
            "%s: mem_req_o fell at edge %0d, expected t0 + S + 4 = %0d",
            c.label,
            req_fall_edge,
            t0 + slots + 4
            ));
    end
    $display("MEASURE %s: stop at slot %0d of %0d, lands %s", c.label, slots, total, where);

    // The record after the kill record is neither counted nor captured
    if (c.trailing) begin
      cfg.fail_index = count + 1;
      note($sformatf(
           "%s: capture of record %0d, word %0d after the kill", c.label, count + 1, trail_addr));
      model_run(cfg, c.label, result);
      reg_expect(RegFailCount, count);
      reg_expect(RegCaptureAddr, 0);
    end
    reg_write(RegIrqStatus, IrqDone);
  endtask

  static task test_early_stop_pause();
    stop_case_t c;
    int unsigned in_pause = 0;
    longint unsigned pauses[4] = '{1, 2, 3, 4096};
    longint unsigned tails[4] = '{2, 3, 4, 100};
    set_watchdog(3_000_000);

    // Retention on memory 0, the last word of u(r0,w1), a pause of 1 to 4096
    foreach (pauses[i]) begin
      c.label = $sformatf("retention, last word, pause %0d", pauses[i]);
      c.mem = 0;
      c.select = pauses[i] == 4096 ? 8'b101 : 8'b001;
      c.text = "";
      c.bg_mask = pauses[i] == 4096 ? 4'b0011 : 4'b0001;
      c.pause = pauses[i];
      c.read_element = 2;
      c.from_end = 0;
      c.trailing = 1'b0;
      stop_case(c, in_pause);
    end

    // The second last word, with a fault on the last word after the kill
    c.label = "retention, second last word";
    c.pause = 4096;
    c.bg_mask = 4'b0001;
    c.from_end = 1;
    c.trailing = 1'b1;
    stop_case(c, in_pause);

    // Memory 2 with R = 1: the second last word with a pause of one cycle,
    // and the third last word, which stops before the pause
    c.label = "retention, memory 2, second last word, pause 1";
    c.mem = 2;
    c.select = 8'b100;
    c.pause = 1;
    c.from_end = 1;
    c.trailing = 1'b0;
    stop_case(c, in_pause);
    c.label = "retention, memory 2, third last word";
    c.pause = 300;
    c.from_end = 2;
    stop_case(c, in_pause);

    // A user program that ends in its pause, so that the stop arrives around
    // the pass end
    foreach (tails[i]) begin
      c.label = $sformatf("user program ending in a pause of %0d", tails[i]);
      c.mem = 2;
      c.select = 8'b100;
      c.text = "u(w0); u(r0); P";
      c.pause = tails[i];
      c.read_element = 1;
      c.from_end = 0;
      stop_case(c, in_pause);
    end

    // Memory 1 without spare IOs, a down element, so that the kill word is
    // address 0, between two clean memories
    c.label = "user program, memory 1, down element";
    c.mem = 1;
    c.select = 8'b111;
    c.text = "u(w1); d(r1,w0); P; u(r0)";
    c.pause = 50;
    c.read_element = 1;
    c.from_end = 0;
    stop_case(c, in_pause);

    note($sformatf("%0d cases stopped inside a pause", in_pause));
    check(in_pause >= 1, "no case stopped inside a pause");
    clear_all_faults();
  endtask

  // Aborts around the start of each pass

  // Registers, edges and accesses of a run cut at edge A, against the whole
  // run that the model predicts with E = S + 2
  static task check_cut(input run_cfg_t cfg, input run_result_t full, input longint unsigned s_edge,
                        input longint unsigned a_edge, input string label);
    longint unsigned r_edge = s_edge + 1;
    longint unsigned e_edge = s_edge + 2;
    longint unsigned previous_end = e_edge;
    bit cut_early = a_edge <= r_edge;
    int under = -1;
    int unsigned sure = 0;
    int unsigned maybe = 0;
    int unsigned seen = 0;
    bit capture_sure = 1'b0;
    record_t capture;
    logic [31:0] count;
    logic [31:0] status;
    logic [31:0] capture_word;

    // Expected result of each memory
    for (int m = 0; m < RefNumMems; m++) begin
      mem_result_t want = full.mems[m];
      longint unsigned analysis_end;
      longint unsigned last_end;
      bit reached;
      if (!want.selected) continue;
      analysis_end = e_edge + want.raw_t0 + want.raw_slots + 4;
      last_end = want.verified ? e_edge + want.verify_t0 + want.verify_slots + 4 : analysis_end;
      reached = !cut_early && a_edge > previous_end;
      if (!reached || a_edge <= last_end) begin
        if (reached) begin
          want.status = StatusAborted;
          under = m;
        end else begin
          want.status = StatusNotTested;
        end
        if (!reached || a_edge <= analysis_end) begin
          want.repair_analysis.verdict = VerdictNone;
          want.repair_analysis.rows_used = 0;
          want.repair_analysis.ios_used = 0;
          want.repair = run_before.repairs[m];
        end
      end
      reg_expect(mem_reg(m, MemResult), result_value(want));
      if (want.repair_analysis.verdict == VerdictRepairable) begin
        reg_expect(mem_reg(m, MemSolRow0), row_value(want.repair_analysis.solution, 0));
        reg_expect(mem_reg(m, MemSolRow1), row_value(want.repair_analysis.solution, 1));
        reg_expect(mem_reg(m, MemSolCols), cols_value(want.repair_analysis.solution));
      end else begin
        reg_expect(mem_reg(m, MemSolRow0), 0);
        reg_expect(mem_reg(m, MemSolRow1), 0);
        reg_expect(mem_reg(m, MemSolCols), 0);
      end
      expect_repair(m, want.repair, label);
      previous_end = last_end;
    end

    // Records on the bus four or more cycles before A are counted, later ones may be
    for (int m = 0; m < RefNumMems && !cut_early; m++) begin
      mem_result_t mem = full.mems[m];
      for (int pass = 0; pass < 2; pass++) begin
        longint unsigned t0 = e_edge + (pass == 0 ? mem.raw_t0 : mem.verify_t0);
        int unsigned size = pass == 0 ? mem.raw_records.size() : mem.verify_records.size();
        if (!mem.selected || (pass == 1 && !mem.verified)) continue;
        for (int unsigned i = 0; i < size; i++) begin
          record_t record = pass == 0 ? mem.raw_records[i] : mem.verify_records[i];
          longint unsigned bus = t0 + record.slot - 1;
          if (bus > a_edge) continue;
          maybe++;
          if (bus + 4 <= a_edge) sure++;
          seen++;
          if (seen == cfg.fail_index && bus + 4 <= a_edge) begin
            capture_sure = 1'b1;
            capture = record;
          end
        end
      end
    end
    reg_read(RegFailCount, count);
    check(count >= sure && count <= maybe, $sformatf(
          "%s: FAIL_COUNT %0d, expected %0d to %0d", label, count, sure, maybe));
    reg_read(RegCaptureAddr, capture_word);
    if (capture_sure) begin
      check(capture_word == capture_addr_value(1'b1, capture), $sformatf(
            "%s: CAPTURE_ADDR 0x%08h, expected 0x%08h",
            label,
            capture_word,
            capture_addr_value(
                1'b1, capture
            )
            ));
    end else if (maybe < cfg.fail_index) begin
      check(capture_word == 0, $sformatf(
            "%s: CAPTURE_ADDR 0x%08h without a record to capture", label, capture_word));
    end

    // Edges
    if (cut_early) begin
      check(req_rise_count == run_req_rises, $sformatf(
            "%s: mem_req_o rose after an abort at or before R", label));
      check(done_rise_edge == a_edge + 1, $sformatf(
            "%s: done_o rose at edge %0d, expected A + 1 = %0d", label, done_rise_edge, a_edge + 1
            ));
      for (int m = 0; m < RefNumMems; m++) begin
        check(busy_rise_count[m] == run_busy_rises[m], $sformatf(
              "%s: memory %0d busy_o rose", label, m));
      end
    end else begin
      check(req_rise_edge == r_edge && u_sys.ack_high_edge == e_edge, $sformatf(
            "%s: mem_req_o rose at edge %0d and E is %0d, planned %0d and %0d",
            label,
            req_rise_edge,
            u_sys.ack_high_edge,
            r_edge,
            e_edge
            ));
      check(req_fall_edge == a_edge + 5, $sformatf(
            "%s: mem_req_o fell at edge %0d, expected A + 5 = %0d", label, req_fall_edge, a_edge + 5
            ));
      check(done_rise_edge == a_edge + 6, $sformatf(
            "%s: done_o rose at edge %0d, expected F + 1 = %0d", label, done_rise_edge, a_edge + 6
            ));
      for (int m = 0; m < RefNumMems; m++) begin
        if (!cfg.mem_select[m]) continue;
        check(
            busy_rise_count[m] == run_busy_rises[m] + 1 && busy_rise_edge[m] == e_edge &&
                  busy_fall_edge[m] == a_edge + 5 && !busy_now[m],
            $sformatf(
            "%s: memory %0d busy_o rose at edge %0d and fell at %0d, expected %0d and %0d",
            label,
            m,
            busy_rise_edge[m],
            busy_fall_edge[m],
            e_edge,
            a_edge + 5
            ));
      end
    end
    compare_run_logs(cfg, full, longint'(e_edge), cut_early ? 0 : a_edge + 2, label);

    // Run state and flags
    reg_read(RegStatus, status);
    check(status[2:0] == 3'b010 && status[10:8] == 3'(StepIdle), $sformatf(
          "%s: STATUS 0x%08h, expected done, no pass, step idle", label, status));
    if (under >= 0) begin
      check(status[6:4] == 3'(under), $sformatf(
            "%s: STATUS.MEM %0d, expected the aborted memory %0d", label, status[6:4], under));
    end
    check(done_o && !pass_o, $sformatf(
          "%s: done_o %0d pass_o %0d after an abort", label, done_o, pass_o));
    reg_expect(RegError, 0);
    reg_expect(RegIrqStatus, IrqDone);
    reg_write(RegIrqStatus, IrqDone);
    if (under >= 0) note($sformatf("%s: memory %0d aborted, FAIL_COUNT %0d", label, under, count));
    else note($sformatf("%s: no memory tested", label));
  endtask

  // Put the spare IOs back in every repair register
  static task restore_repairs();
    for (int m = 0; m < RefNumMems; m++) set_repair(m, repair_to_reg(default_repair(m)));
  endtask

  // Start a run at S, by START or by start_i, and abort it at the start of
  // pass p plus delta
  static task abort_around_pass(input run_cfg_t cfg, input bit key_on, input int p, input int delta,
                                input string pass_name);
    run_result_t full;
    run_state_t state;
    longint unsigned s_edge;
    longint unsigned a_edge;
    string label;
    bit ok;
    restore_repairs();
    if (key_on) cfg = key_on_cfg();
    else write_config(cfg);
    prepare_run();
    s_edge  = cycle + 10;
    run_cfg = cfg;
    state   = run_before;
    predict_run(cfg, state, longint'(s_edge + 2), full);
    a_edge = s_edge + longint'(full.slot0[p]) + longint'(delta);
    label = $sformatf("ABORT at %s start %s%0d", pass_name, delta < 0 ? "- " : "+ ",
                      delta < 0 ? -delta : delta);
    note($sformatf("%s: S %0d, pass start %0d, A %0d", label, s_edge, s_edge + full.slot0[p], a_edge
         ));
    if (key_on) begin
      fork
        begin
          wait_cycle(s_edge - 3);
          start_keyon(1'b0);
        end
        reg_write_at(a_edge, RegCtrl, CtrlAbort);
      join
    end else begin
      reg_write_at(s_edge, RegCtrl, CtrlStart);
      reg_write_at(a_edge, RegCtrl, CtrlAbort);
    end
    run_start_edge = s_edge;
    wait_done(run_bound(cfg), ok);
    check(ok, $sformatf("%s: run did not end", label));

    // An ABORT at the start edge itself meets an idle block and is ignored
    if (a_edge <= s_edge) begin
      check(u_sys.ack_high_edge == s_edge + 2, $sformatf(
            "%s: E at edge %0d, planned %0d", label, u_sys.ack_high_edge, s_edge + 2));
      check_results(full);
      check_run_repairs(full, label);
      compare_run_logs(cfg, full, longint'(s_edge + 2), '1, label);
      reg_expect(RegError, 0);
      reg_write(RegIrqStatus, IrqDone);
      note($sformatf("%s: ignored, the run ended at edge %0d", label, done_rise_edge));
      return;
    end
    check_cut(cfg, full, s_edge, a_edge, label);
  endtask

  // Sweep the abort edge over every pass start of a MATS+ run of the three
  // memories; the first pass is reached through a start_i run, because two
  // APB writes cannot end their setup phases at S and S + 2
  static task test_abort_pass_start(input bit faults);
    run_cfg_t cfg;
    run_result_t full;
    run_state_t state;
    string names[$];
    bit verify[$];
    set_watchdog(6_000_000);
    clear_all_faults();
    if (faults) begin
      add_stuck(0, 100, 5, 1'b1);
      add_stuck(1, 500, 7, 1'b0);
      add_stuck(2, 30, 100, 1'b1);
    end
    cfg = repair_cfg(8'b111, ProgMatsPlus, 4'b0001);

    // Name the passes
    prepare_run();
    state = run_before;
    predict_run(cfg, state, 100, full);
    for (int m = 0; m < RefNumMems; m++) begin
      names.push_back($sformatf("memory %0d raw test", m));
      verify.push_back(1'b0);
      if (full.mems[m].verified) begin
        names.push_back($sformatf("memory %0d verify test", m));
        verify.push_back(1'b1);
      end
    end
    check(names.size() == full.slot0.size(), "pass names do not match the model passes");
    note($sformatf("%0d passes, faults %0d", names.size(), faults));

    // The first pass, from S to E + 3
    for (int delta = -2; delta <= 3; delta++) begin
      abort_around_pass(cfg, 1'b1, 0, delta, {names[0], " (start_i run)"});
    end

    // The later passes, from the end of the analysis before a repair load
    for (int p = 1; p < names.size(); p++) begin
      int first = verify[p] ? -4 : -3;
      for (int delta = first; delta <= 3; delta++) abort_around_pass(cfg, 1'b0, p, delta, names[p]);
    end
    clear_all_faults();
    restore_repairs();
  endtask

  // Starts that meet a reset release

  // Assert a reset pin for four cycles and release it in cycle k
  static task reset_release(input bit power, output longint unsigned k);
    @(negedge clk_i);
    if (power) por_ni = 1'b0;
    else rst_ni = 1'b0;
    wait_cycles(4);
    if (power) por_ni = 1'b1;
    else rst_ni = 1'b1;
    k = cycle;
  endtask

  // Remember the macros, reset, and expect a key-on configuration run
  static task reset_for_run(input bit power, output longint unsigned k);
    prepare_run();
    reset_release(power, k);
    if (power) state_por_repairs(run_before);
    run_done_before = 1'b0;
    for (int m = 0; m < RefNumMems; m++) run_busy_rises[m] = busy_rise_count[m];
    run_req_rises = req_rise_count;
    run_cfg = key_on_cfg();
    run_timeout = 1024;
  endtask

  // Drive start_i so that it is first seen high at edge `seen` for `width` edges
  static task pulse_start(input longint unsigned seen, input int unsigned width);
    wait_cycle(seen - 2);
    @(posedge clk_i);
    #200ps;
    start_i = 1'b1;
    repeat (width) @(posedge clk_i);
    #200ps;
    start_i = 1'b0;
  endtask

  static task finish_run(input string label, input logic [31:0] errors);
    bit ok;
    wait_done(run_bound(run_cfg), ok);
    check(ok, $sformatf("%s: run did not end", label));
    check(req_rise_count == run_req_rises + 1, $sformatf(
          "%s: mem_req_o rose %0d times, expected once", label, req_rise_count - run_req_rises));
    check_clean_run(1, errors);
  endtask

  // Watch for a run that the spec leaves open and return its start edge, or
  // 0 when none starts
  static task observe_start(input string label, input longint unsigned k,
                            output longint unsigned s_edge);
    wait_cycle(k + 40);
    s_edge = 0;
    if (req_rise_count == run_req_rises) begin
      check(!done_o && !mem_req_o && busy_now == '0, $sformatf(
            "%s: no run, but done_o, mem_req_o or busy_o is high", label));
      reg_expect(RegStatus, 0);
      reg_expect(RegError, 0);
      note($sformatf("%s: no run started", label));
      $display("MEASURE %s: no run", label);
      return;
    end
    s_edge = req_rise_edge - 1;
    note($sformatf("%s: a run started at edge %0d, release + %0d", label, s_edge, s_edge - k));
    $display("MEASURE %s: run started at release + %0d", label, s_edge - k);
    check(s_edge >= k + 3 && s_edge <= k + 5, $sformatf(
          "%s: run started at edge %0d, not in the first cycles after the reset", label, s_edge));
    run_start_edge = s_edge;
    finish_run(label, 0);
  endtask

  static task test_reset_first_start();
    longint unsigned k;
    longint unsigned s_edge;
    string name;
    set_watchdog(4_000_000);
    clear_all_faults();
    for (int kind = 0; kind < 2; kind++) begin
      bit power = kind == 1;
      name = power ? "por_ni" : "rst_ni";

      // START in the first APB access after the release
      note($sformatf("START in the first access after %s", name));
      reset_for_run(power, k);
      reg_write_at(k + 4, RegCtrl, CtrlStart);
      run_start_edge = k + 4;
      finish_run($sformatf("START at release + 4 after %s", name), 0);

      // start_i seen low at k + 3 and high at k + 4 for one edge
      note($sformatf("start_i pulse first seen at release + 4 after %s", name));
      reset_for_run(power, k);
      pulse_start(k + 4, 1);
      run_start_edge = k + 5;
      finish_run($sformatf("start_i at release + 4 after %s", name), 0);

      // Both: the START run starts first and start_i meets a busy block
      note($sformatf("START and start_i both at release + 4 after %s", name));
      reset_for_run(power, k);
      fork
        reg_write_at(k + 4, RegCtrl, CtrlStart);
        pulse_start(k + 4, 3);
      join
      run_start_edge = k + 4;
      finish_run($sformatf("START and start_i at release + 4 after %s", name), ErrStartBusy);

      // start_i seen rising at k + 3, after a low seen in the reset
      note($sformatf("start_i first seen at release + 3 after %s", name));
      reset_for_run(power, k);
      pulse_start(k + 3, 3);
      observe_start($sformatf("start_i at release + 3 after %s", name), k, s_edge);

      // The same start_i with START in the first access: the START run
      // starts at k + 4, and start_i sets START_BUSY exactly when it starts a
      // run of its own above
      note($sformatf("START at release + 4 and start_i at release + 3 after %s", name));
      reset_for_run(power, k);
      fork
        reg_write_at(k + 4, RegCtrl, CtrlStart);
        pulse_start(k + 3, 3);
      join
      run_start_edge = k + 4;
      finish_run($sformatf("START at release + 4, start_i at release + 3 after %s", name),
                 s_edge != 0 ? ErrStartBusy : 0);

      // start_i rising in the reset and held over the release
      note($sformatf("start_i rising in %s and held over the release", name));
      prepare_run();
      @(negedge clk_i);
      if (power) por_ni = 1'b0;
      else rst_ni = 1'b0;
      wait_cycles(1);
      @(posedge clk_i);
      #200ps;
      start_i = 1'b1;
      wait_cycles(3);
      if (power) por_ni = 1'b1;
      else rst_ni = 1'b1;
      k = cycle;
      if (power) state_por_repairs(run_before);
      run_done_before = 1'b0;
      for (int m = 0; m < RefNumMems; m++) run_busy_rises[m] = busy_rise_count[m];
      run_req_rises = req_rise_count;
      run_cfg = key_on_cfg();
      run_timeout = 1024;
      fork
        begin
          wait_cycle(k + 8);
          start_i = 1'b0;
        end
        observe_start($sformatf("start_i held over the %s release", name), k, s_edge);
      join
    end
  endtask

  static task run_edge_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "early_stop_pause": test_early_stop_pause();
      "abort_pass_start": test_abort_pass_start(1'b0);
      "abort_pass_start_repair": test_abort_pass_start(1'b1);
      "reset_first_start": test_reset_first_start();
      default: found = 1'b0;
    endcase
  endtask

endclass

task automatic run_edge_test(input string name, output bit found);
  edge_tests::run_edge_test(name, found);
endtask
