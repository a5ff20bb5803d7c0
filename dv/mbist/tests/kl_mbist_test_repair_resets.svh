// Repair register across reset, abort and APB writes

  // Old and new repair of memory 2 for a stuck cell in word 40; they differ in
  // every field, so that a mix of the two shows
  static function repair_t old_repair_2();
    return repair_value(2, 5, -1, 3, 9);
  endfunction

  static function repair_t new_repair_2();
    return repair_value(2, 40, -1, 254, 255);
  endfunction

  // Assert rst_ni alone in cycle x, so that edge x is the last one the block
  // sees, hold it for some cycles and return when APB may start again
  static task reset_in_cycle(input longint unsigned x, input int unsigned hold, input string label);
    wait_cycle(x);
    check(cycle == x, $sformatf("%s: reset wanted in cycle %0d, now %0d", label, x, cycle));
    rst_ni = 1'b0;
    @(posedge clk_i);
    #1ns;
    check(!mem_req_o && !done_o && !pass_o && busy_now == '0, $sformatf(
          "%s: in reset mem_req_o %0d done_o %0d pass_o %0d busy_o %b",
          label,
          mem_req_o,
          done_o,
          pass_o,
          busy_now
          ));
    repeat (hold) @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (3) @(posedge clk_i);
    #1ns;
  endtask

  // Registers after a controller reset read "not tested"
  static task expect_reset_results(input string label);
    logic [31:0] data;
    reg_read(RegStatus, data);
    check(data == 0, $sformatf("%s: STATUS 0x%08h after reset", label, data));
    reg_expect(RegFailCount, 0);
    reg_expect(RegCaptureAddr, 0);
    for (int m = 0; m < RefNumMems; m++) begin
      reg_expect(mem_reg(m, MemResult), 0);
      reg_expect(mem_reg(m, MemSolRow0), 0);
    end
    check(!done_o && !pass_o && !mem_req_o, $sformatf("%s: outputs high after reset", label));
  endtask

  // Results of a run aborted while memory `under` was under test, from the
  // model's prediction of the whole run. With `analysed` the raw analysis of
  // that memory had ended. The abort comes when no record is in flight.
  static function void abort_expectation(input run_result_t full, input int under,
                                         input bit analysed, input int unsigned fail_index,
                                         output run_result_t result);
    int unsigned seen = 0;
    result = full;
    result.pass = 1'b0;
    result.fail_count = 0;
    result.capture_valid = 1'b0;
    for (int m = 0; m < RefNumMems; m++) begin
      if (m < under) continue;
      result.mems[m].verify_records.delete();
      if (m == under) result.mems[m].status = StatusAborted;
      if (m > under || !analysed) begin
        if (m > under) begin
          result.mems[m].status = StatusNotTested;
          result.mems[m].raw_records.delete();
        end
        result.mems[m].repair_analysis.verdict = VerdictNone;
        result.mems[m].repair_analysis.rows_used = 0;
        result.mems[m].repair_analysis.ios_used = 0;
        result.mems[m].repair_analysis.solution = repair_value(m);
        result.mems[m].repair = run_before.repairs[m];
      end
    end
    for (int m = 0; m < RefNumMems; m++) begin
      record_t records[$] = result.mems[m].raw_records;
      foreach (result.mems[m].verify_records[i]) begin
        records.push_back(result.mems[m].verify_records[i]);
      end
      foreach (records[i]) begin
        seen++;
        if (seen == fail_index) begin
          result.capture_valid = 1'b1;
          result.capture = records[i];
        end
      end
    end
    result.fail_count = seen > FailCountMax ? FailCountMax : seen;
  endfunction

  static task check_aborted_run(input run_result_t full, input int under, input bit analysed,
                                input longint unsigned a_edge, input string label);
    run_result_t result;
    bit ok;
    wait_done(run_bound(run_cfg), ok);
    check(ok, $sformatf("%s: run did not end", label));
    abort_expectation(full, under, analysed, run_cfg.fail_index, result);
    check(req_fall_edge == a_edge + 5, $sformatf(
          "%s: abort at edge %0d, mem_req_o fell at edge %0d, expected A + 5",
          label,
          a_edge,
          req_fall_edge
          ));
    check_results(result, 1'b1);
    for (int m = 0; m < RefNumMems; m++) expect_repair(m, result.mems[m].repair, label);
  endtask

  static task test_repair_disabled();
    run_cfg_t cfg;
    run_result_t result;
    repair_t preset = repair_value(0, 3, -1, 32, 33);
    repair_t solution;
    logic [255:0] diff;
    clear_all_faults();
    add_stuck(0, 100, 7, 1'b1);
    add_stuck(2, 40, 100, 1'b1);
    set_repair(0, repair_to_reg(preset));

    note("repairable memories with REPAIR off");
    cfg = repair_cfg(8'b101, ProgMarchCm, 4'b0001, 1'b0, 1'b1);
    model_run(cfg, "repair off", result);
    solution = repair_value(0, 100, -1, 32, 33);
    expect_model(result, 0, StatusNotLoaded, VerdictRepairable, 1, 0, solution, "repair off");
    expect_model(result, 2, StatusNotLoaded, VerdictRepairable, 1, 0, new_repair_2(), "repair off");
    check(!pass_o, "repair off: pass_o high");
    check(result.mems[0].verify_t0 < 0 && result.mems[2].verify_t0 < 0,
          "repair off: the model runs a verify test");
    expect_repair(0, preset, "repair off");
    expect_repair(2, default_repair(2), "repair off");

    // The fault is still there for the functional port
    func_probe(0, 100, '0, diff);
    check(diff == (256'(1) << 7), $sformatf(
          "repair off: word 100 differs in 0x%0h, expected bit 7", diff));

    // The same with VERIFY off too
    note("repair and verify off");
    cfg.verify_en = 1'b0;
    model_run(cfg, "repair and verify off", result);
    expect_model(result, 2, StatusNotLoaded, VerdictRepairable, 1, 0, new_repair_2(),
                 "repair and verify off");
    expect_repair(0, preset, "repair and verify off");
  endtask

  static task test_repair_restore();
    repair_t restored[RefNumMems];
    logic [255:0] diff;
    bit ok;
    run_cfg_t cfg;
    longint unsigned e_edge;
    clear_all_faults();

    // Legal values while idle
    note("repair registers written while idle");
    restored[0] = repair_value(0, 100, 200, 5, 33);
    restored[1] = repair_value(1, 2000, 17);
    restored[2] = repair_value(2, 7, -1, 0, 255);
    for (int m = 0; m < RefNumMems; m++) begin
      set_repair(m, repair_to_reg(restored[m]));
      expect_repair(m, restored[m], "restore");
    end

    // Illegal values have no effect
    note("illegal repair values");
    reg_write(mem_reg(0, MemRepRow0), 32'h8000_0100, 1'b1);
    reg_write(mem_reg(0, MemRepRow1), 32'h0000_012C, 1'b1);
    reg_write(mem_reg(0, MemRepCols), 32'h0005_0005, 1'b1);
    reg_write(mem_reg(0, MemRepCols), 32'h0005_0006, 1'b1);
    reg_write(mem_reg(0, MemRepCols), 32'h0022_0005, 1'b1);
    reg_write(mem_reg(1, MemRepRow1), 32'h8000_0800, 1'b1);
    reg_write(mem_reg(2, MemRepRow0), 32'h8000_0040, 1'b1);
    reg_write(mem_reg(2, MemRepCols), 32'h0100_0000, 1'b1);
    for (int m = 0; m < RefNumMems; m++) expect_repair(m, restored[m], "illegal writes");

    // Spares that a memory lacks read 0 and ignore writes
    note("fields of absent spares");
    reg_write(mem_reg(1, MemRepCols), 32'h0003_0001);
    reg_write(mem_reg(2, MemRepRow1), 32'h8000_0005);
    reg_expect(mem_reg(1, MemRepCols), 0);
    reg_expect(mem_reg(2, MemRepRow1), 0);
    for (int m = 0; m < RefNumMems; m++) expect_repair(m, restored[m], "absent spares");

    // Writes while a run is busy, in the request step and during the raw test
    note("repair writes while busy");
    cfg = repair_cfg(8'b010, ProgMatsPlus, 4'b0001);
    write_config(cfg);
    start_run();
    reg_write(mem_reg(1, MemRepRow0), 32'h8000_0001, 1'b1);
    wait_for_take(1, e_edge);
    reg_write(mem_reg(0, MemRepRow0), 32'h8000_0001, 1'b1);
    reg_write(mem_reg(1, MemRepRow1), 32'h8000_0002, 1'b1);
    reg_write(mem_reg(2, MemRepCols), 32'h00FF_0001, 1'b1);
    reg_write(mem_reg(0, MemRepCols), 32'h0005_0006, 1'b1);
    wait_done(run_bound(cfg), ok);
    check(ok, "busy writes: run did not end");
    for (int m = 0; m < RefNumMems; m++) expect_repair(m, restored[m], "busy writes");

    // Faults that the restored repairs cover, seen before the restore
    note("functional use of restored repairs");
    add_stuck(0, 100, 7, 1'b1);
    add_stuck_column(0, 20, 1'b0);
    add_stuck(1, 2000, 3, 1'b0);
    add_stuck(2, 7, 100, 1'b1);
    add_stuck_column(2, 0, 1'b1);
    for (int m = 0; m < RefNumMems; m++) set_repair(m, repair_to_reg(default_repair(m)));
    func_probe(0, 100, '0, diff);
    check(diff[7], "restore: stuck cell of memory 0 not seen without repair");
    func_probe(1, 2000, '1, diff);
    check(diff[3], "restore: stuck cell of memory 1 not seen without repair");
    func_probe(2, 7, '0, diff);
    check(diff[100] && diff[0], "restore: faults of memory 2 not seen without repair");

    // Both rows of memory 0 on the same word, where row 0 is used
    restored[0] = repair_value(0, 100, 100, 20, 33);
    restored[1] = repair_value(1, -1, 2000);
    restored[2] = repair_value(2, 7, -1, 0, 255);
    for (int m = 0; m < RefNumMems; m++) begin
      set_repair(m, repair_to_reg(restored[m]));
      expect_repair(m, restored[m], "restore");
    end
    sweep_clean(8'b111, "restore");
  endtask

  // rst_ni alone in the raw test, the repair load and the verify test
  static task test_repair_reset_steps();
    string steps[3] = '{"raw test", "repair load", "verify test"};
    run_cfg_t cfg;
    run_result_t result;
    kl_mbist_repair_t value;
    longint unsigned e_edge;
    clear_all_faults();
    add_stuck(2, 40, 100, 1'b1);
    cfg = repair_cfg(8'b100, ProgMarchCm, 4'b0001);

    foreach (steps[step]) begin
      string label = {"reset in the ", steps[step]};
      longint unsigned x;
      longint unsigned raw_end;
      set_repair(2, repair_to_reg(old_repair_2()));
      write_config(cfg);
      start_run();
      wait_for_take(2, e_edge);
      predict(result);
      raw_end = e_edge + result.mems[2].raw_t0 + result.mems[2].raw_slots;
      case (step)
        0: x = raw_end - result.mems[2].raw_slots / 2;
        1: x = raw_end + 6;
        default: x = e_edge + result.mems[2].verify_t0 + result.mems[2].verify_slots / 2;
      endcase
      note($sformatf("%s: rst_ni in cycle E + %0d", label, x - e_edge));
      reset_in_cycle(x, 4, label);
      expect_reset_results(label);
      get_repair(2, value);
      case (step)
        0:
        check(value == repair_to_reg(old_repair_2()), $sformatf(
              "%s: repair %s, expected the old one", label, reg_repair_text(value)));
        1:
        check(value == repair_to_reg(old_repair_2()) || value == repair_to_reg(new_repair_2()),
              $sformatf("%s: repair %s is neither old nor new", label, reg_repair_text(value)));
        default:
        check(value == repair_to_reg(new_repair_2()), $sformatf(
              "%s: repair %s, expected the new one", label, reg_repair_text(value)));
      endcase
      note($sformatf("%s: repair register %s", label, reg_repair_text(value)));
      if (value == repair_to_reg(new_repair_2())) sweep_clean(8'b100, label);
    end

    // A whole run after the resets
    set_repair(2, repair_to_reg(old_repair_2()));
    model_run(cfg, "run after resets", result);
    expect_repaired(result, 2, 1, 0, new_repair_2(), "run after resets");
  endtask

  // Functional traffic on repaired words before, during and after rst_ni
  static task test_repair_reset_traffic();
    run_cfg_t cfg;
    run_result_t result;
    int unsigned in_reset = 0;
    bit traffic_done = 1'b0;
    clear_all_faults();
    add_stuck(0, 100, 7, 1'b1);
    add_stuck_column(2, 77, 1'b1);
    cfg = repair_cfg(8'b101, ProgMatsPlus, 4'b0001);
    model_run(cfg, "traffic", result);
    expect_repaired(result, 0, 1, 0, repair_value(0, 100, -1, 32, 33), "traffic");
    expect_repaired(result, 2, 0, 1, repair_value(2, -1, -1, 77, 255), "traffic");

    note("functional traffic across an rst_ni pulse");
    fork
      begin
        for (int i = 0; i < 40; i++) begin
          int m = i % 2 == 0 ? 0 : 2;
          int addr = m == 0 ? 100 : 5;
          logic [255:0] diff;
          bit during = !rst_ni;
          func_probe(m, addr, random_word(data_bits_in(m)), diff);
          check(diff == '0, $sformatf(
                "traffic %0d: memory %0d word %0d differs in 0x%0h", i, m, addr, diff));
          if (during || !rst_ni) in_reset++;
        end
        traffic_done = 1'b1;
      end
      begin
        wait_cycles(12);
        rst_ni = 1'b0;
        note("rst_ni asserted");
        wait_cycles(40);
        rst_ni = 1'b1;
        note("rst_ni released");
      end
    join
    note($sformatf("traffic: %0d accesses pairs in reset", in_reset));
    check(in_reset >= 8, "traffic: too few accesses while rst_ni was low");
    repeat (3) @(posedge clk_i);
    #1ns;
    expect_reset_results("traffic");
    expect_repair(0, repair_value(0, 100, -1, 32, 33), "traffic");
    expect_repair(2, repair_value(2, -1, -1, 77, 255), "traffic");
    sweep_clean(8'b101, "traffic");
  endtask

  // por_ni after a repaired run clears the repair, the results and pass_o
  static task test_repair_por();
    run_cfg_t cfg;
    run_result_t result;
    logic [255:0] diff;
    clear_all_faults();
    add_stuck(0, 100, 7, 1'b1);
    add_stuck_column(2, 77, 1'b1);
    cfg = repair_cfg(8'b101, ProgMatsPlus, 4'b0001);
    model_run(cfg, "por", result);
    check(pass_o && done_o, "por: the repaired run did not pass");

    note("por_ni after the repaired run");
    @(negedge clk_i);
    por_ni = 1'b0;
    @(posedge clk_i);
    #1ns;
    check(busy_now == '1 && !done_o && !pass_o && !mem_req_o, $sformatf(
          "por: in reset busy_o %b done_o %0d pass_o %0d", busy_now, done_o, pass_o));
    wait_cycles(6);
    por_ni = 1'b1;
    @(posedge clk_i);
    #1ns;
    check(busy_now == '1, "por: busy_o low one edge after the release");
    repeat (2) @(posedge clk_i);
    #1ns;
    check(busy_now == '0, "por: busy_o high three edges after the release");
    #1ns;
    expect_reset_results("por");
    for (int m = 0; m < RefNumMems; m++) expect_repair(m, default_repair(m), "por");

    // The faults are back
    func_probe(0, 100, '0, diff);
    check(diff == (256'(1) << 7), $sformatf("por: word 100 differs in 0x%0h, expected bit 7", diff
          ));
    func_probe(2, 5, '0, diff);
    check(diff == (256'(1) << 77), $sformatf("por: word 5 differs in 0x%0h, expected bit 77", diff
          ));
  endtask

  // rst_ni in each cycle around the commit of a repair load
  static task test_repair_reset_commit();
    run_cfg_t cfg;
    run_result_t result;
    kl_mbist_repair_t value;
    longint unsigned e_edge;
    int unsigned old_count = 0;
    int unsigned new_count = 0;
    clear_all_faults();
    add_stuck(2, 40, 100, 1'b1);
    cfg = repair_cfg(8'b100, ProgMatsPlus, 4'b0001);
    write_config(cfg);

    // The verdict is taken at t0 + S + 4, the commit request rises at
    // t0 + S + 5 and the register changes at t0 + S + 8
    for (int offset = 2; offset <= 10; offset++) begin
      string label = $sformatf("reset at t0 + S + %0d", offset);
      longint unsigned x;
      bit is_old;
      bit is_new;
      string kind;
      set_repair(2, repair_to_reg(old_repair_2()));
      start_run();
      wait_for_take(2, e_edge);
      predict(result);
      x = e_edge + result.mems[2].raw_t0 + result.mems[2].raw_slots + longint'(offset);
      reset_in_cycle(x, 3, label);
      get_repair(2, value);
      is_old = value == repair_to_reg(old_repair_2());
      is_new = value == repair_to_reg(new_repair_2());
      kind   = is_old ? "old" : is_new ? "new" : "mixed";
      note($sformatf("%s: repair %s (%s)", label, reg_repair_text(value), kind));
      check(is_old || is_new, $sformatf(
            "%s: repair %s is neither old nor new", label, reg_repair_text(value)));
      if (offset <= 3) check(is_old, $sformatf("%s: new repair before the verdict", label));
      if (offset >= 8) check(is_new, $sformatf("%s: old repair after the change edge", label));
      if (is_old) old_count++;
      if (is_new) new_count++;
      if (is_new) sweep_clean(8'b100, label);

      // The configuration returns to its reset value
      write_config(cfg);
    end
    note($sformatf("reset at commit: %0d old, %0d new", old_count, new_count));
  endtask

  // Abort in the verify test keeps the new repair
  static task test_repair_abort_verify();
    run_cfg_t cfg;
    run_result_t result;
    longint unsigned e_edge;
    longint unsigned a_edge;
    clear_all_faults();
    add_stuck(0, 100, 7, 1'b1);
    add_stuck(2, 40, 100, 1'b1);
    cfg = repair_cfg(8'b101, ProgMatsPlus, 4'b0001);

    // Abort in the verify test of the last memory
    note("abort in the verify test of memory 2");
    set_repair(2, repair_to_reg(old_repair_2()));
    write_config(cfg);
    start_run();
    wait_for_take(0, e_edge);
    predict(result);
    a_edge = e_edge + result.mems[2].verify_t0 + result.mems[2].verify_slots / 2;
    reg_write_at(a_edge, RegCtrl, CtrlAbort);
    check_aborted_run(result, 2, 1'b1, a_edge, "abort in verify 2");
    sweep_clean(8'b101, "abort in verify 2");

    // Abort in the verify test of memory 0, before memory 2 is reached
    note("abort in the verify test of memory 0");
    set_repair(0, repair_to_reg(default_repair(0)));
    set_repair(2, repair_to_reg(old_repair_2()));
    start_run();
    wait_for_take(0, e_edge);
    predict(result);
    a_edge = e_edge + result.mems[0].verify_t0 + result.mems[0].verify_slots / 2;
    reg_write_at(a_edge, RegCtrl, CtrlAbort);
    check_aborted_run(result, 0, 1'b1, a_edge, "abort in verify 0");
    sweep_clean(8'b001, "abort in verify 0");
  endtask

  // Abort at the edge that ends the raw analysis and at the edges around it
  static task test_repair_abort_analysis();
    run_cfg_t cfg;
    run_result_t result;
    longint unsigned e_edge;
    clear_all_faults();
    add_stuck(2, 40, 100, 1'b1);
    cfg = repair_cfg(8'b100, ProgMatsPlus, 4'b0001);
    write_config(cfg);

    for (int delta = -2; delta <= 3; delta++) begin
      string label = $sformatf("abort at the analysis end %0s%0d", delta < 0 ? "" : "+", delta);
      longint unsigned a_edge;
      note(label);
      set_repair(2, repair_to_reg(old_repair_2()));
      start_run();
      wait_for_take(2, e_edge);
      predict(result);
      a_edge = longint'(e_edge) + result.mems[2].raw_t0 + longint'(result.mems[2].raw_slots) + 4 +
          longint'(delta);
      reg_write_at(a_edge, RegCtrl, CtrlAbort);
      check_aborted_run(result, 2, delta > 0, a_edge, label);
    end
  endtask
