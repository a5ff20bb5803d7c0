// Directed fault and repair tests

  // Raw records of memory m that show a failing cell
  static function bit cell_detected(input run_result_t result, input int m, input int addr,
                                    input int col);
    foreach (result.mems[m].raw_records[index]) begin
      record_t record = result.mems[m].raw_records[index];
      if (record.addr == addr && record.mismatch[col]) return 1'b1;
    end
    return 1'b0;
  endfunction

  static function bit word_detected(input run_result_t result, input int m, input int addr);
    foreach (result.mems[m].raw_records[index]) begin
      if (result.mems[m].raw_records[index].addr == addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  static task test_repair_cell_row();
    run_cfg_t cfg;
    run_result_t result;
    clear_all_faults();

    // One stuck cell in each memory
    note("one stuck cell per memory, expected to take a spare row");
    add_stuck(0, 100, 7, 1'b1);
    add_stuck(1, 1500, 20, 1'b0);
    add_stuck(2, 40, 200, 1'b1);
    cfg = repair_cfg(8'b111, ProgMarchCm, 4'b0001);
    model_run(cfg, "cell row", result);
    expect_repaired(result, 0, 1, 0, repair_value(0, 100, -1, 32, 33), "cell row");
    expect_repaired(result, 1, 1, 0, repair_value(1, 1500), "cell row");
    expect_repaired(result, 2, 1, 0, repair_value(2, 40, -1, 254, 255), "cell row");
    check(pass_o, "cell row: pass_o low after a repaired run");

    // Use the repaired memories
    sweep_clean(8'b111, "cell row");
  endtask

  // A word with three or more failing columns takes the only row of memory 2
  // and both rows of memory 0, so the single cell goes to a column
  static task test_repair_cell_column();
    run_cfg_t cfg;
    run_result_t result;
    clear_all_faults();

    note("stuck cell beside bad words, expected to take a column");
    add_stuck_word(0, 20, 0, 5, 1'b1);
    add_stuck(0, 50, 9, 1'b1);
    add_stuck_word(0, 200, 10, 15, 1'b1);
    add_stuck_word(2, 10, 0, 5, 1'b1);
    add_stuck(2, 30, 100, 1'b1);
    cfg = repair_cfg(8'b101, ProgMarchCm, 4'b0001);
    model_run(cfg, "cell column", result);
    expect_repaired(result, 0, 2, 1, repair_value(0, 20, 200, 9, 33), "cell column");
    expect_repaired(result, 2, 1, 1, repair_value(2, 10, -1, 100, 255), "cell column");
    sweep_clean(8'b101, "cell column");
  endtask

  static task test_repair_column();
    run_cfg_t cfg;
    run_result_t result;
    clear_all_faults();

    note("whole stuck column in memories 0 and 2");
    add_stuck_column(0, 5, 1'b0);
    add_stuck_column(2, 77, 1'b1);
    cfg = repair_cfg(8'b101, ProgMarchCm, 4'b0011);
    model_run(cfg, "column", result);
    expect_repaired(result, 0, 0, 1, repair_value(0, -1, -1, 5, 33), "column");
    expect_repaired(result, 2, 0, 1, repair_value(2, -1, -1, 77, 255), "column");
    sweep_clean(8'b101, "column");
  endtask

  static task test_repair_word();
    run_cfg_t cfg;
    run_result_t result;
    clear_all_faults();

    note("whole stuck word in each memory");
    add_stuck_word(0, 77, 0, 33, 1'b0, 1'b1);
    add_stuck_word(1, 1000, 0, 38, 1'b1);
    add_stuck_word(2, 0, 0, 255, 1'b1, 1'b1);
    cfg = repair_cfg(8'b111, ProgMarchCm, 4'b0001);
    model_run(cfg, "word", result);
    expect_repaired(result, 0, 1, 0, repair_value(0, 77, -1, 32, 33), "word");
    expect_repaired(result, 1, 1, 0, repair_value(1, 1000), "word");
    expect_repaired(result, 2, 1, 0, repair_value(2, 0, -1, 254, 255), "word");
    sweep_clean(8'b111, "word");
  endtask

  // The solution removes the spare IOs themselves, which is the default repair
  static task test_repair_spare_io();
    run_cfg_t cfg;
    run_result_t result;
    clear_all_faults();

    note("faults only in the spare IOs");
    add_stuck_column(0, 32, 1'b0);
    add_stuck_column(0, 33, 1'b1);
    add_stuck_column(2, 255, 1'b1);
    add_stuck(2, 3, 254, 1'b0);
    add_stuck(2, 9, 254, 1'b0);
    add_stuck(2, 33, 254, 1'b0);
    cfg = repair_cfg(8'b101, ProgMarchCm, 4'b0001);
    model_run(cfg, "spare IO", result);
    expect_repaired(result, 0, 0, 2, repair_value(0, -1, -1, 32, 33), "spare IO");
    expect_repaired(result, 2, 0, 2, repair_value(2, -1, -1, 254, 255), "spare IO");
    sweep_clean(8'b101, "spare IO");

    // A single spare column fills up with the other spare IO
    note("one whole spare IO column of memory 0");
    clear_all_faults();
    add_stuck_column(0, 33, 1'b1);
    set_repair(0, repair_to_reg(repair_value(0, 4, -1, 1, 2)));
    cfg = repair_cfg(8'b001, ProgMatsPlus, 4'b0001);
    model_run(cfg, "spare IO 33", result);
    expect_repaired(result, 0, 0, 1, repair_value(0, -1, -1, 32, 33), "spare IO 33");
    sweep_clean(8'b001, "spare IO 33");
  endtask

  static task test_repair_wide_word();
    run_cfg_t cfg;
    run_result_t result;
    clear_all_faults();

    note("words with three or more failing columns");
    add_stuck_word(0, 5, 10, 12, 1'b1);
    add_stuck_word(0, 6, 10, 11, 1'b1);
    add_stuck_word(0, 7, 10, 11, 1'b1);
    add_stuck_word(1, 300, 1, 3, 1'b1);
    add_stuck(1, 900, 0, 1'b0);
    add_stuck(1, 900, 38, 1'b0);
    add_stuck_word(2, 50, 100, 110, 1'b1, 1'b1);
    cfg = repair_cfg(8'b111, ProgMarchCm, 4'b0001);
    model_run(cfg, "wide word", result);
    expect_repaired(result, 0, 1, 2, repair_value(0, 5, -1, 10, 11), "wide word");
    expect_repaired(result, 1, 2, 0, repair_value(1, 300, 900), "wide word");
    expect_repaired(result, 2, 1, 0, repair_value(2, 50, -1, 254, 255), "wide word");
    foreach (result.mems[m]) begin
      if (result.mems[m].raw_records.size() != 0) begin
        note($sformatf(
             "wide word: memory %0d first record %s", m, record_text(result.mems[m].raw_records[0])
             ));
      end
    end
    sweep_clean(8'b111, "wide word");
  endtask

  // Program u(w0); u(r0), whose only read of the last word is the last slot
  static function run_cfg_t write_read_cfg(input logic [7:0] mem_select);
    run_cfg_t cfg = repair_cfg(mem_select, ProgUser, 4'b0001);
    program_t march = parse_program("u(w0); u(r0)");
    foreach (march.elems[k]) cfg.user_program[k] = user_value(march.elems[k]);
    cfg.prog_length = march.elems.size();
    return cfg;
  endfunction

  static task test_repair_last_address();
    run_cfg_t cfg;
    run_result_t result;
    clear_all_faults();

    // Fails only in the last slot of each raw test
    note("fault at the last address, seen only by the last read of the last element");
    add_stuck(0, 255, 31, 1'b1);
    add_stuck(1, 2047, 38, 1'b1);
    add_stuck(2, 63, 253, 1'b1);
    cfg = write_read_cfg(8'b111);
    cfg.fail_index = 3;
    model_run(cfg, "last address", result);
    for (int m = 0; m < RefNumMems; m++) begin
      mem_result_t mem = result.mems[m];
      repair_t solution = default_repair(m);
      solution.row_valid[0] = 1'b1;
      solution.row_addr[0]  = words_in(m) - 1;
      expect_repaired(result, m, 1, 0, solution, "last address");
      check(mem.raw_records.size() == 1 && mem.raw_records[0].slot == mem.raw_slots - 1, $sformatf(
            "last address: model gives memory %0d %0d records, the first in slot %0d of %0d",
            m,
            mem.raw_records.size(),
            mem.raw_records.size() != 0 ? mem.raw_records[0].slot : 0,
            mem.raw_slots
            ));
    end
    check(result.capture_valid && result.capture.mem == 2 && result.capture.addr == 63,
          "last address: model capture is not the last record of memory 2");
    sweep_clean(8'b111, "last address");

    // The last slot of March C- on two backgrounds reads the last word
    note("spare IO fault at the last address and column of memory 2 under March C-");
    clear_all_faults();
    add_stuck(2, 63, 255, 1'b1);
    set_repair(2, repair_to_reg(default_repair(2)));
    cfg = repair_cfg(8'b100, ProgMarchCm, 4'b0011);
    model_run(cfg, "last column", result);
    expect_repaired(result, 2, 1, 0, repair_value(2, 63, -1, 254, 255), "last column");
    begin
      record_t records[$] = result.mems[2].raw_records;
      bit last;
      check(records.size() != 0 && records[records.size()-1].slot == result.mems[2].raw_slots - 1,
            "last column: the model's last record is not in the last slot");

      // Capture the last record of the run
      set_repair(2, repair_to_reg(default_repair(2)));
      cfg.fail_index = records.size();
      model_run(cfg, "last column capture", result);
      last = result.capture_valid && result.capture.addr == 63;
      last &= result.capture.element == 5 && result.capture.bg == 1;
      check(last, "last column: model capture is not the last slot");
    end
    sweep_clean(8'b100, "last column");
  endtask

  static task test_unrepairable(input bit early_stop);
    string label = early_stop ? "early stop" : "unrepairable";
    run_cfg_t cfg;
    run_result_t result;
    repair_t preset[RefNumMems];
    clear_all_faults();

    // Three wide words for two rows, a column without spare IOs, wide
    // columns everywhere
    add_stuck_word(0, 10, 0, 3, 1'b1);
    add_stuck_word(0, 20, 0, 3, 1'b1);
    add_stuck_word(0, 30, 0, 3, 1'b1);
    add_stuck_column(1, 20, 1'b0);
    for (int col = 4; col <= 6; col++) add_stuck_column(2, col, 1'b1);
    preset[0] = repair_value(0, 3, -1, 0, 1);
    preset[1] = repair_value(1, -1, 7);
    preset[2] = repair_value(2, 9, -1, 10, 20);
    for (int m = 0; m < RefNumMems; m++) set_repair(m, repair_to_reg(preset[m]));

    // Memory 0 alone, with the counts worked out by hand
    note($sformatf("%s: memory 0 with three wide words", label));
    cfg = repair_cfg(8'b001, ProgMarchCm, 4'b0001, 1'b1, 1'b1, early_stop);
    model_run(cfg, label, result);
    expect_model(result, 0, StatusUnrepairable, VerdictUnrepairable, 0, 0, preset[0], label);
    if (early_stop) begin
      // The record of word 30 in element 1 (slot 316) fails the last sub-analyzer
      reg_expect(RegFailCount, 3);
      check(req_fall_edge == u_sys.ack_high_edge + 2 + 321 + 4, $sformatf(
            "%s: mem_req_o fell %0d edges after E, expected 327",
            label,
            req_fall_edge - u_sys.ack_high_edge
            ));
    end else begin
      reg_expect(RegFailCount, 9);
      check(req_fall_edge == u_sys.ack_high_edge + 2 + 2560 + 4, $sformatf(
            "%s: mem_req_o fell %0d edges after E, expected 2566",
            label,
            req_fall_edge - u_sys.ack_high_edge
            ));
    end
    check(!pass_o, $sformatf("%s: pass_o high", label));
    expect_repair(0, preset[0], label);

    // Every memory
    note($sformatf("%s: every memory", label));
    cfg = repair_cfg(8'b111, ProgMarchCm, 4'b0001, 1'b1, 1'b1, early_stop);
    model_run(cfg, label, result);
    for (int m = 0; m < RefNumMems; m++) begin
      expect_model(result, m, StatusUnrepairable, VerdictUnrepairable, 0, 0, preset[m], label);
      expect_repair(m, preset[m], label);
    end
    if (early_stop) reg_expect(RegFailCount, 3 + 3 + 2);
    check(!pass_o, $sformatf("%s: pass_o high", label));

    // The capture of the last counted record
    cfg.fail_index = result.fail_count;
    note($sformatf("%s: capture of record %0d", label, cfg.fail_index));
    model_run(cfg, label, result);
    check(result.capture_valid && result.capture.mem == 2, $sformatf(
          "%s: model capture of the last record is not in memory 2", label));
    cfg.fail_index = result.fail_count + 1;
    model_run(cfg, label, result);
    check(!result.capture_valid, $sformatf("%s: model captures past the last record", label));
  endtask

  // Retention faults that outlast every gap of March C- but not the pauses
  static task test_fault_retention();
    run_cfg_t cfg;
    run_result_t result;
    clear_all_faults();
    set_watchdog(200_000);
    add_fault(0, fault_retention(40, 12, 1'b1, 1500));
    add_fault(0, fault_retention(41, 13, 1'b0, 1500));
    add_fault(2, fault_retention(20, 100, 1'b1, 600));
    add_fault(2, fault_retention(21, 101, 1'b0, 600));

    note("retention faults under March C-");
    cfg = repair_cfg(8'b101, ProgMarchCm, 4'b0011);
    model_run(cfg, "retention March C-", result);
    check(result.mems[0].status == StatusPassed && result.mems[2].status == StatusPassed,
          "retention: model says March C- sees a retention fault");

    note("retention faults under the retention program");
    cfg = repair_cfg(8'b101, ProgRetention, 4'b0001);
    cfg.pause_cycles = 2000;
    model_run(cfg, "retention program", result);
    expect_repaired(result, 0, 2, 0, repair_value(0, 40, 41, 32, 33), "retention program");
    expect_repaired(result, 2, 1, 1, repair_value(2, 20, -1, 101, 255), "retention program");
    sweep_clean(8'b101, "retention");

    // A pause shorter than the retention time sees nothing
    note("retention program with short pauses");
    set_repair(0, repair_to_reg(default_repair(0)));
    set_repair(2, repair_to_reg(default_repair(2)));
    cfg.pause_cycles = 100;
    cfg.mem_select   = 8'b001;
    model_run(cfg, "short pauses", result);
    check(result.mems[0].status == StatusPassed,
          "retention: model says a 356-cycle hold decays a 1500-cycle cell");
  endtask

  // Victims in one column, so that a spare IO covers them
  static task test_fault_coupling();
    run_cfg_t cfg;
    run_result_t result;
    fault_t faults[RefNumMems][$];
    clear_all_faults();
    faults[0].push_back(fault_coupling(FaultCouplingInv, 11, 3, 1'b1, 10, 7, 1'b0));
    faults[0].push_back(fault_coupling(FaultCouplingIdem, 200, 20, 1'b0, 60, 7, 1'b1));
    faults[0].push_back(fault_coupling(FaultCouplingState, 121, 8, 1'b1, 120, 7, 1'b0));
    faults[0].push_back(fault_coupling(FaultCouplingIdem, 70, 2, 1'b1, 70, 7, 1'b0));
    faults[2].push_back(fault_coupling(FaultCouplingInv, 5, 200, 1'b0, 6, 200, 1'b0));
    faults[2].push_back(fault_coupling(FaultCouplingIdem, 41, 17, 1'b1, 40, 200, 1'b0));
    faults[2].push_back(fault_coupling(FaultCouplingState, 50, 199, 1'b0, 51, 200, 1'b1));
    foreach (faults[m]) foreach (faults[m][i]) add_fault(m, faults[m][i]);

    for (int pass = 0; pass < 2; pass++) begin
      string label = pass == 0 ? "coupling March C-" : "coupling March SS";
      note(label);
      for (int m = 0; m < RefNumMems; m++) set_repair(m, repair_to_reg(default_repair(m)));
      cfg = repair_cfg(8'b101, pass == 0 ? ProgMarchCm : ProgMarchSs, 4'b0001);
      model_run(cfg, label, result);

      // Every victim is seen, and the victim column is removed
      foreach (faults[m]) begin
        foreach (faults[m][i]) begin
          check(cell_detected(result, m, faults[m][i].addr, faults[m][i].col), $sformatf(
                "%s: model misses %s", label, fault_text(faults[m][i])));
        end
      end
      expect_repaired(result, 0, 0, 1, repair_value(0, -1, -1, 7, 33), label);
      expect_repaired(result, 2, 0, 1, repair_value(2, -1, -1, 200, 255), label);
      sweep_clean(8'b101, label);
    end
  endtask

  static task test_fault_decoder();
    run_cfg_t cfg;
    run_result_t result;
    clear_all_faults();
    add_fault(0, fault_decoder_alias(10, 50));
    add_fault(0, fault_decoder_none(90, 1'b0));
    add_fault(2, fault_decoder_none(20, 1'b1));
    add_fault(1, fault_decoder_alias(1900, 100));

    for (int pass = 0; pass < 2; pass++) begin
      string label = pass == 0 ? "decoder March C-" : "decoder March SS";
      note(label);
      for (int m = 0; m < RefNumMems; m++) set_repair(m, repair_to_reg(default_repair(m)));
      cfg = repair_cfg(8'b111, pass == 0 ? ProgMarchCm : ProgMarchSs, 4'b0001);
      model_run(cfg, label, result);
      check(word_detected(result, 0, 10) || word_detected(result, 0, 50), $sformatf(
            "%s: model misses the alias of memory 0", label));
      check(word_detected(result, 0, 90), $sformatf("%s: model misses word 90", label));
      check(word_detected(result, 2, 20), $sformatf("%s: model misses word 20", label));
      check(word_detected(result, 1, 1900) || word_detected(result, 1, 100), $sformatf(
            "%s: model misses the alias of memory 1", label));
      expect_repaired(result, 2, 1, 0, repair_value(2, 20, -1, 254, 255), label);
      foreach (result.mems[m]) begin
        int unsigned words[$];
        foreach (result.mems[m].raw_records[i]) begin
          int unsigned addr = result.mems[m].raw_records[i].addr;
          if (!holds(words, addr)) words.push_back(addr);
        end
        note($sformatf("%s: memory %0d failing words %p", label, m, words));
      end
    end
  endtask

  // Read the whole fail list of a run, one record per run, and compare it with
  // the model's records and FAIL_COUNT
  static task test_fail_capture_list();
    run_cfg_t cfg;
    run_result_t result;
    record_t records[$];
    logic [31:0] capture;
    repair_t solution;
    int unsigned index;
    clear_all_faults();
    set_watchdog(400_000);

    // Raw fails in column 10 and word 9, and two cells that cannot fall,
    // which MATS+ on the solid background sees only through the repair
    for (int addr = 5; addr <= 7; addr++) add_stuck(2, addr, 10, 1'b1);
    add_stuck_word(2, 9, 200, 202, 1'b0);
    add_fault(2, fault_transition(30, 40, 1'b0));
    add_fault(2, fault_transition(31, 41, 1'b0));
    cfg   = repair_cfg(8'b100, ProgMatsPlus, 4'b0001);

    index = 0;
    do begin
      fill(2, '0);
      set_repair(2, repair_to_reg(default_repair(2)));
      cfg.fail_index = index;
      model_run(cfg, $sformatf("capture %0d", index), result);
      if (index == 0) begin
        records = result.mems[2].raw_records;
        foreach (result.mems[2].verify_records[i]) begin
          records.push_back(result.mems[2].verify_records[i]);
        end
        foreach (records[i]) begin
          note($sformatf("model record %0d: %s", i + 1, record_text(records[i])));
        end
        check(records.size() == 6 && result.mems[2].verify_records.size() == 2, $sformatf(
              "capture: model gives %0d records, %0d of them in the verify test, expected 6 and 2",
              records.size(),
              result.mems[2].verify_records.size()
              ));
        solution = repair_value(2, 9, -1, 10, 255);
        expect_model(result, 2, StatusFailedRepair, VerdictRepairable, 1, 1, solution, "capture");
      end
      check(result.fail_count == records.size(), $sformatf(
            "capture %0d: model counts %0d records", index, result.fail_count));
      reg_expect(RegFailCount, records.size());
      reg_read(RegCaptureAddr, capture);
      if (index == 0) begin
        check(!capture[31], "capture 0: FAIL_INDEX 0 captured a record");
      end else if (index <= records.size()) begin
        record_t expected = records[index-1];
        check(capture[31], $sformatf("capture %0d: VALID low", index));
        reg_expect(RegCaptureAddr, capture_addr_value(1'b1, expected));
        reg_expect(RegCaptureCols, capture_cols_value(1'b1, expected));
        reg_expect(RegCaptureTag, capture_tag_value(1'b1, expected));
      end
      index++;
    end while (index == 1 || (capture[31] && index <= records.size() + 1));
    check(!capture[31], "capture: VALID still high past the last record");
    check(index == records.size() + 2, $sformatf(
          "capture: VALID fell at N = %0d, the list has %0d records", index - 1, records.size()));
  endtask
