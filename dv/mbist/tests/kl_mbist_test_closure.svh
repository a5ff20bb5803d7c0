// Memory BIST step, count and limit tests

class closure_tests extends repair_tests;

  // STATUS.STEP over a whole run

  typedef struct {
    int unsigned step;
    int          mem;
    longint      first;
    longint      last;
  } step_run_t;

  // Expected step with the edges, after S, at which it may first be read
  typedef struct {
    int unsigned step;
    int          mem;
    longint      low;
    longint      high;
  } step_span_t;

  static logic [31:0] status_trace[longint];
  static step_span_t planned_steps[$];

  static function string step_text(input int unsigned step);
    case (step)
      StepIdle: return "idle";
      StepRequest: return "request";
      StepRaw: return "raw test";
      StepAnalysis: return "analysis";
      StepLoad: return "repair load";
      StepVerify: return "verify test";
      StepRelease: return "release";
      default: return "undefined";
    endcase
  endfunction

  static function void plan_step(input int unsigned step, input int mem, input longint low,
                                 input longint high);
    step_span_t span;
    span.step = step;
    span.mem  = mem;
    span.low  = low;
    span.high = high;
    planned_steps.push_back(span);
  endfunction

  // Steps of a run from its prediction. A step that begins at edge X of the
  // run timeline may first be read by the setup phase ending at X or at
  // X + 1, since a read may sample the value before or after that edge. The
  // analysis has no edge of its own. It may show once the last slot is at
  // the macro and must show before the verdict is taken.
  static function void plan_run_steps(input run_cfg_t cfg, input run_result_t result,
                                      input longint e_off, input longint g_off);
    int last = -1;
    planned_steps.delete();
    plan_step(StepRequest, -1, 0, 1);
    for (int m = 0; m < RefNumMems; m++) begin
      mem_result_t mem = result.mems[m];
      longint t0 = e_off + mem.raw_t0;
      longint slots = longint'(mem.raw_slots);
      if (!mem.selected) continue;
      plan_step(StepRaw, m, t0 - 2, t0 - 1);
      plan_step(StepAnalysis, m, t0 + slots - 1, t0 + slots + 4);
      if (mem.repair_analysis.verdict == VerdictRepairable && cfg.repair_en) begin
        plan_step(StepLoad, m, t0 + slots + 4, t0 + slots + 5);
      end
      if (mem.verified) begin
        t0 = e_off + mem.verify_t0;
        plan_step(StepVerify, m, t0 - 2, t0 - 1);
      end
      last = m;
    end
    plan_step(StepRelease, last, e_off + result.release_edge, e_off + result.release_edge + 1);
    plan_step(StepIdle, last, g_off, g_off + 1);
  endfunction

  // Read STATUS back to back, two cycles a read, until done_o has been high
  // for four edges. A skew of 1 waits for a falling edge first, which moves
  // every sample one edge later. The MEM field of the request step is left
  // out of the comparison, because it still shows the previous run.
  static task poll_status(input int unsigned skew);
    logic [31:0] value;
    int unsigned idle = u_apb.idle_max;
    int unsigned reads = 0;
    u_apb.idle_max = 0;
    repeat (skew) @(negedge clk_i);
    while (!(done_o && cycle >= done_rise_edge + 4)) begin
      longint offset;
      logic [31:0] mask;
      reg_read(RegStatus, value);
      offset = longint'(apb_setup_edge) - longint'(run_start_edge);
      mask   = value[10:8] == 3'(StepRequest) ? 32'hFFFF_FF8F : 32'hFFFF_FFFF;
      if (status_trace.exists(offset) && (status_trace[offset] & mask) !== (value & mask)) begin
        check(1'b0, $sformatf(
              "STATUS reads 0x%08h at S + %0d, another run read 0x%08h there",
              value,
              offset,
              status_trace[offset]
              ));
      end
      status_trace[offset] = value;
      reads++;
    end
    u_apb.idle_max = idle;
    note($sformatf("%0d STATUS reads with skew %0d", reads, skew));
  endtask

  // Compare the merged trace with the planned steps
  static function void check_step_trace(input longint g_off, input bit pass, input string label);
    step_run_t runs[$];
    longint first;
    longint last;
    int unsigned errors = 0;
    void'(status_trace.first(first));
    void'(status_trace.last(last));

    // Collapse the samples into runs of one step
    for (longint k = first; k <= last; k++) begin
      logic [31:0] value;
      int unsigned step;
      if (!status_trace.exists(k)) begin
        if (errors < 4) check(1'b0, $sformatf("%s: STATUS not sampled at S + %0d", label, k));
        errors++;
        continue;
      end
      value = status_trace[k];
      step  = int'(value[10:8]);
      check(step <= StepRelease, $sformatf(
            "%s: STATUS.STEP reads the undefined value %0d at S + %0d", label, step, k));
      if (runs.size() == 0 || runs[$].step != step) begin
        step_run_t run;
        run.step  = step;
        run.mem   = int'(value[6:4]);
        run.first = k;
        run.last  = k;
        runs.push_back(run);
      end else begin
        runs[$].last = k;
      end

      // Run state bits
      if (k < g_off) begin
        if (errors < 4 && !(value[0] && !value[1] && !value[2])) begin
          check(1'b0, $sformatf(
                "%s: STATUS 0x%08h at S + %0d, expected busy before G = S + %0d",
                label,
                value,
                k,
                g_off
                ));
          errors++;
        end
      end else if (k > g_off) begin
        if (errors < 4 && !(!value[0] && value[1] && value[2] == pass)) begin
          check(1'b0, $sformatf(
                "%s: STATUS 0x%08h at S + %0d, expected done and pass %0d after G = S + %0d",
                label,
                value,
                k,
                pass,
                g_off
                ));
          errors++;
        end
      end
    end

    foreach (runs[i]) begin
      note($sformatf(
           "%s: step %0d (%s) from S + %0d to S + %0d, memory %0d",
           label,
           runs[i].step,
           step_text(
               runs[i].step
           ),
           runs[i].first,
           runs[i].last,
           runs[i].mem
           ));
    end

    // Order and first edge of every step
    check(runs.size() == planned_steps.size(), $sformatf(
          "%s: %0d steps read, %0d planned", label, runs.size(), planned_steps.size()));
    foreach (planned_steps[i]) begin
      step_span_t span = planned_steps[i];
      if (i >= runs.size()) begin
        check(1'b0, $sformatf(
              "%s: step %0d (%s) of memory %0d never read",
              label,
              span.step,
              step_text(
                  span.step
              ),
              span.mem
              ));
        break;
      end
      if (runs[i].step != span.step) begin
        check(1'b0, $sformatf(
              "%s: step %0d reads %0d (%s) from S + %0d, expected %0d (%s) of memory %0d",
              label,
              i,
              runs[i].step,
              step_text(
                  runs[i].step
              ),
              runs[i].first,
              span.step,
              step_text(
                  span.step
              ),
              span.mem
              ));
        break;
      end
      if (i > 0 && (runs[i].first < span.low || runs[i].first > span.high)) begin
        check(1'b0, $sformatf(
              "%s: step %0d (%s) first read at S + %0d, expected S + %0d to S + %0d",
              label,
              span.step,
              step_text(
                  span.step
              ),
              runs[i].first,
              span.low,
              span.high
              ));
      end

      // The memory may change one sample late at the start of a raw test
      if (span.mem >= 0) begin
        for (longint k = runs[i].first; k <= runs[i].last; k++) begin
          int mem = int'(status_trace[k][6:4]);
          bit late = span.step == StepRaw && k == runs[i].first;
          if (mem != span.mem && !late) begin
            check(1'b0, $sformatf(
                  "%s: STATUS.MEM %0d at S + %0d in the %s step, expected %0d",
                  label,
                  mem,
                  k,
                  step_text(
                      span.step
                  ),
                  span.mem
                  ));
            break;
          end
        end
      end
    end
  endfunction

  // Run a configuration twice, polling STATUS on even and then on odd edges,
  // from the default repairs, and check the merged trace and the results
  static task step_trace_run(input run_cfg_t cfg, input string label);
    run_result_t result;
    longint e_offset[2];
    longint f_offset[2];
    longint g_offset[2];
    status_trace.delete();
    write_config(cfg);
    for (int skew = 0; skew < 2; skew++) begin
      for (int m = 0; m < RefNumMems; m++) set_repair(m, repair_to_reg(default_repair(m)));
      start_run();
      poll_status(skew);
      e_offset[skew] = longint'(u_sys.ack_high_edge) - longint'(run_start_edge);
      f_offset[skew] = longint'(req_fall_edge) - longint'(run_start_edge);
      g_offset[skew] = longint'(done_rise_edge) - longint'(run_start_edge);
      note($sformatf(
           "%s: E = S + %0d, F = S + %0d, G = S + %0d",
           label,
           e_offset[skew],
           f_offset[skew],
           g_offset[skew]
           ));
      predict(result);
      report_prediction(result, label);
      check_results(result);
      check_run_repairs(result, label);
      reg_write(RegIrqStatus, IrqDone);
    end
    check(e_offset[0] == e_offset[1] && f_offset[0] == f_offset[1] && g_offset[0] == g_offset[1],
          $sformatf("%s: the two runs have different edges", label));

    plan_run_steps(cfg, result, e_offset[0], g_offset[0]);
    check_step_trace(g_offset[0], result.pass, label);
  endtask

  static task test_status_steps();
    run_cfg_t cfg;
    clear_all_faults();

    // Memories 0 and 2 take a spare row each, memory 1 is clean
    add_stuck(0, 17, 5, 1'b1);
    add_stuck(2, 9, 100, 1'b0);
    u_sys.rise_latency = 12;
    u_sys.fall_latency = 12;

    note("STATUS.STEP of a run with two repairs and their verify tests");
    cfg = repair_cfg(8'b111, ProgMatsPlus, 4'b0001);
    step_trace_run(cfg, "repair and verify");

    note("STATUS.STEP of a run with two repairs and VERIFY off");
    cfg = repair_cfg(8'b111, ProgMatsPlus, 4'b0001, 1'b1, 1'b0);
    step_trace_run(cfg, "repair without verify");

    note("STATUS.STEP of a run with REPAIR off");
    cfg = repair_cfg(8'b101, ProgMatsPlus, 4'b0001, 1'b0, 1'b1);
    step_trace_run(cfg, "repair off");
    u_sys.defaults();
    clear_all_faults();
  endtask

  // FAIL_COUNT saturation

  // Capture registers of a raw read of data 1 from a word written with data 0
  // on the solid background, a read that fails in every column
  static function logic [31:0] full_fail_addr(input int m, input int addr);
    return 32'h8000_0000 | (32'(m) << 16) | 32'(addr);
  endfunction

  localparam logic [31:0] FullFailCols = 32'h3001_0000;

  static function logic [31:0] solid_tag(input int element, input int op);
    return (32'(element) << 4) | 32'(op);
  endfunction

  // Run a program of reads that fail and compare FAIL_COUNT and the capture
  // with the hand-worked record count and Nth record, and with the model
  static task count_run(input run_cfg_t cfg, input longint unsigned records,
                        input logic [31:0] capture_addr, input logic [31:0] capture_tag,
                        input string label);
    run_result_t result;
    int unsigned saturated = records > longint'(FailCountMax) ? FailCountMax : 32'(records);
    note($sformatf("%s: %0d failing reads expected, FAIL_INDEX %0d", label, records, cfg.fail_index
         ));
    write_config(cfg);
    run_and_wait(run_bound(cfg));
    predict(result);
    begin
      longint unsigned seen = 0;
      foreach (result.mems[m]) begin
        seen += longint'(result.mems[m].raw_records.size());
        seen += longint'(result.mems[m].verify_records.size());
      end
      check(seen == records, $sformatf(
            "%s: the model gives %0d records, worked out %0d", label, seen, records));
    end
    check(result.fail_count == saturated, $sformatf(
          "%s: the model counts %0d, expected %0d", label, result.fail_count, saturated));
    reg_expect(RegFailCount, saturated);
    reg_expect(RegCaptureAddr, capture_addr);
    reg_expect(RegCaptureCols, FullFailCols);
    reg_expect(RegCaptureTag, capture_tag);
    check_results(result);
    check_run_repairs(result, label);
    $display("MEASURE %s: %0d fail records, FAIL_COUNT %0d", label, records, saturated);
    reg_expect(RegError, 0);
    reg_write(RegIrqStatus, IrqDone);
  endtask

  static task test_fail_count_saturation();
    run_cfg_t cfg;
    logic [31:0] read_ones = ctrl_tests::element(1'b0, "r1r1r1r1r1r1r1r1");
    clear_all_faults();
    set_watchdog(1_500_000);

    // Memory 1 alone, solid background. The first element writes data 0, so
    // every read of data 1 fails; after u(w1) every read of data 0 fails,
    // except on a word that reaches no cell and reads 0.
    cfg = make_cfg(8'h02, int'(ProgUser), 4'b0001);
    foreach (cfg.user_program[k]) cfg.user_program[k] = '0;
    cfg.user_program[0] = ctrl_tests::element(1'b0, "w0");
    cfg.user_program[1] = read_ones;
    cfg.user_program[2] = read_ones;
    cfg.user_program[3] = read_ones;
    cfg.user_program[4] = ctrl_tests::element(1'b0, "r1r1r1r1r1r1r1");
    cfg.user_program[5] = ctrl_tests::element(1'b0, "w1");
    cfg.user_program[6] = ctrl_tests::element(1'b0, "r0");
    cfg.prog_length = 7;

    // 2048 x 31 reads of data 1, and the reads of data 0 of 2046 words
    add_fault(1, fault_decoder_none(1000, 1'b0));
    add_fault(1, fault_decoder_none(1001, 1'b0));
    cfg.fail_index = 65_534;
    count_run(cfg, 65_534, full_fail_addr(1, 2047), solid_tag(6, 0), "one below the limit");

    // With one word that reaches no cell the count is exactly the limit
    clear_faults(1);
    add_fault(1, fault_decoder_none(1000, 1'b0));
    cfg.fail_index = 65_535;
    count_run(cfg, 65_535, full_fail_addr(1, 2047), solid_tag(6, 0), "at the limit");

    // Four elements of eight reads of data 1: 2048 x 32 = 65,536 records, so
    // a wrapping counter would read 0; record 65,535 is the seventh read of
    // word 2047 in element 4
    clear_faults(1);
    cfg.user_program[4] = read_ones;
    cfg.prog_length = 5;
    count_run(cfg, 65_536, full_fail_addr(1, 2047), solid_tag(4, 6), "one past the limit");

    // Every memory, fifteen elements of eight reads: 120 fails a word over
    // 256 + 2048 + 64 words. Record 65,535 is the 34,815th of memory 1:
    // element 3, word 255, read 6.
    cfg = make_cfg(8'h07, int'(ProgUser), 4'b0001);
    cfg.user_program[0] = ctrl_tests::element(1'b0, "w0");
    for (int k = 1; k < MaxElements; k++) cfg.user_program[k] = read_ones;
    cfg.prog_length = MaxElements;
    cfg.fail_index  = 65_535;
    count_run(cfg, 120 * (256 + 2048 + 64), full_fail_addr(1, 255), solid_tag(3, 6),
              "every memory, over four times the limit");

    // The next run starts the count again
    note("clean run after the saturated ones");
    cfg = make_cfg(8'h04, int'(ProgMatsPlus), 4'b0001);
    write_config(cfg);
    run_and_wait(run_bound(cfg));
    check_clean_run();
  endtask

  // TIMEOUT at its largest value

  localparam int unsigned LargestTimeout = 65_535;

  static task test_timeout_largest();
    run_cfg_t cfg;
    run_result_t result;
    bit ok;
    longint unsigned s_edge;
    longint unsigned limit = longint'(LargestTimeout);
    set_watchdog(1_500_000);
    clear_all_faults();
    cfg = make_cfg(8'h04, int'(ProgMatsPlus), 4'b0001);
    write_config(cfg, LargestTimeout);
    reg_expect(RegTimeout, LargestTimeout);

    note("acknowledge never seen low");
    u_sys.stick_high();
    start_run();
    wait_done(limit + 100, ok);
    check(done_rise_edge == run_start_edge + limit + 1, $sformatf(
          "done_o rose at edge %0d, expected S + TIMEOUT + 1 = %0d",
          done_rise_edge,
          run_start_edge + limit + 1
          ));
    check(req_rise_count == run_req_rises, "mem_req_o rose while mem_ack_i was seen high");
    $display("MEASURE TIMEOUT %0d, acknowledge never low: G - S = %0d cycles", limit,
             done_rise_edge - run_start_edge);
    ctrl_tests::check_nothing_tested(ErrAckRise);

    note("acknowledge first seen low at S + TIMEOUT");
    prepare_run();
    s_edge = cycle + 10;
    fork
      reg_write_at(s_edge, RegCtrl, CtrlStart);
      begin
        wait_cycle(s_edge + limit - 2);
        u_sys.release_hang();
      end
    join
    run_start_edge = s_edge;
    wait_done(run_bound(cfg), ok);
    check(req_rise_edge == s_edge + limit, $sformatf(
          "mem_req_o rose at edge %0d, expected S + TIMEOUT = %0d", req_rise_edge, s_edge + limit));
    $display("MEASURE TIMEOUT %0d, acknowledge low at the last edge: R - S = %0d cycles", limit,
             req_rise_edge - s_edge);
    check_clean_run();

    note("acknowledge never rises");
    u_sys.hang_mode = u_sys.HangNoRise;
    start_run();
    wait_done(limit + 100, ok);
    check(req_rise_edge == run_start_edge + 1, "mem_req_o did not rise at S + 1");
    check(req_fall_edge == req_rise_edge + limit + 1, $sformatf(
          "mem_req_o fell at edge %0d, expected R + TIMEOUT + 1 = %0d",
          req_fall_edge,
          req_rise_edge + limit + 1
          ));
    check(done_rise_edge == req_fall_edge + 1, "done_o did not rise at F + 1");
    $display("MEASURE TIMEOUT %0d, acknowledge never high: F - R = %0d cycles", limit,
             req_fall_edge - req_rise_edge);
    ctrl_tests::check_nothing_tested(ErrAckRise);

    note("acknowledge seen high at R + TIMEOUT");
    u_sys.defaults();
    u_sys.rise_latency = LargestTimeout;
    start_run();
    wait_done(run_bound(cfg), ok);
    check(u_sys.ack_high_edge == req_rise_edge + limit, "acknowledge latency not as set");
    $display("MEASURE TIMEOUT %0d, acknowledge high at the last edge: E - R = %0d cycles", limit,
             u_sys.ack_high_edge - req_rise_edge);
    check_clean_run();

    note("acknowledge seen high at R + TIMEOUT + 1");
    u_sys.rise_latency = LargestTimeout + 1;
    start_run();
    wait_done(limit + 100, ok);
    check(req_fall_edge == req_rise_edge + limit + 1, $sformatf(
          "mem_req_o fell at edge %0d, expected R + TIMEOUT + 1 = %0d",
          req_fall_edge,
          req_rise_edge + limit + 1
          ));
    ctrl_tests::check_nothing_tested(ErrAckRise);

    note("acknowledge never falls");
    u_sys.defaults();
    u_sys.hang_mode = u_sys.HangNoFall;
    start_run();
    wait_done(run_bound(cfg), ok);
    check(done_rise_edge == req_fall_edge + limit + 1, $sformatf(
          "done_o rose at edge %0d, expected F + TIMEOUT + 1 = %0d",
          done_rise_edge,
          req_fall_edge + limit + 1
          ));
    $display("MEASURE TIMEOUT %0d, acknowledge never falls: G - F = %0d cycles", limit,
             done_rise_edge - req_fall_edge);
    predict(result);
    check_results(result, 1'b1);
    reg_expect(RegError, ErrAckFall);
    reg_expect(RegIrqStatus, IrqDone | IrqError);
    clear_flags();
    u_sys.release_hang();
    wait_cycles(3);

    note("acknowledge seen low at F + TIMEOUT");
    u_sys.defaults();
    u_sys.fall_latency = LargestTimeout;
    start_run();
    wait_done(run_bound(cfg), ok);
    check_clean_run(LargestTimeout);
    $display("MEASURE TIMEOUT %0d, acknowledge low at the last edge: G - F = %0d cycles", limit,
             done_rise_edge - req_fall_edge);

    note("acknowledge seen low at F + TIMEOUT + 1");
    u_sys.fall_latency = LargestTimeout + 1;
    start_run();
    wait_done(run_bound(cfg), ok);
    check(done_rise_edge == req_fall_edge + limit + 1, $sformatf(
          "done_o rose at edge %0d, expected F + TIMEOUT + 1 = %0d",
          done_rise_edge,
          req_fall_edge + limit + 1
          ));
    predict(result);
    check_results(result, 1'b1);
    reg_expect(RegError, ErrAckFall);
    clear_flags();
    u_sys.defaults();
    wait_cycles(3);

    // A key-on run keeps its own limit of 1,024 edges
    note("key-on run with TIMEOUT at its largest value and no acknowledge");
    u_sys.hang_mode = u_sys.HangNoRise;
    start_keyon();
    wait_done(3000, ok);
    check(ok, "key-on run without an acknowledge did not end");
    check(req_fall_edge == req_rise_edge + 1025, $sformatf(
          "mem_req_o fell at edge %0d, expected R + 1025 = %0d", req_fall_edge, req_rise_edge + 1025
          ));
    ctrl_tests::check_nothing_tested(ErrAckRise);
    u_sys.defaults();
    reg_expect(RegTimeout, LargestTimeout);
  endtask

  // Long pauses

  // Check F - E of a clean run against the hand-worked slots of its passes,
  // 2 + 4 cycles for the run and 6 more for each pass after the first
  static task pause_run(input run_cfg_t cfg, input longint unsigned slots,
                        input int unsigned passes, input string label);
    longint unsigned span;
    longint unsigned expected = 2 + slots + 6 * (longint'(passes) - 1) + 4;
    note($sformatf(
         "%s: PAUSE_CYCLES %0d, %0d passes of %0d slots in all",
         label,
         cfg.pause_cycles,
         passes,
         slots
         ));
    write_config(cfg);
    reg_expect(RegPauseCycles, 32'(cfg.pause_cycles));
    run_and_wait(run_bound(cfg));
    check_clean_run();
    span = req_fall_edge - u_sys.ack_high_edge;
    check(span == expected, $sformatf("%s: F - E = %0d cycles, expected %0d", label, span, expected
          ));
  endtask

  static task test_pause_largest();
    run_cfg_t cfg;
    bit ok;
    longint unsigned e_edge;
    longint unsigned a_edge;
    logic [31:0] status;
    longint unsigned pause;
    clear_all_faults();
    set_watchdog(3_000_000);

    // Retention on memories 0 and 2: 4 operations a word and two pauses
    pause = 65_537;
    cfg   = make_cfg(8'h05, int'(ProgRetention), 4'b0001, pause);
    pause_run(cfg, 4 * 256 + 2 * pause + 4 * 64 + 2 * pause, 2, "retention, pause past 16 bits");

    // A user program with one pause on the checkerboard
    pause = 1_048_577;
    cfg   = make_cfg(8'h04, int'(ProgUser), 4'b0010, pause);
    foreach (cfg.user_program[k]) cfg.user_program[k] = '0;
    cfg.user_program[0] = ctrl_tests::element(1'b0, "w1");
    cfg.user_program[1] = ctrl_tests::PauseElement;
    cfg.user_program[2] = ctrl_tests::element(1'b1, "r1w0r0");
    cfg.prog_length = 3;
    pause_run(cfg, 4 * 64 + pause, 1, "user program, pause past 20 bits");

    // The largest pause cannot end in a simulation. Watch it for 1,100,000
    // cycles, longer than any pause counter of 20 bits or fewer, then abort it.
    pause = 64'hFFFF_FFFF;
    cfg   = make_cfg(8'h04, int'(ProgRetention), 4'b0001, pause);
    note($sformatf("retention with PAUSE_CYCLES %0d, aborted in the pause", pause));
    write_config(cfg);
    reg_expect(RegPauseCycles, 32'hFFFF_FFFF);
    start_run();
    ctrl_tests::wait_for_e(e_edge);
    a_edge = e_edge + 2 + 64 + 1_100_000;
    wait_cycle(a_edge - 100);
    check(
        log_size(2) == 64, $sformatf(
        "%0d accesses of memory 2 before the end of the pause, expected the 64 writes", log_size(2)
        ));
    if (log_size(2) > 0) begin
      access_t entry = log_entry(2, log_size(2) - 1);
      check(entry.cycle == e_edge + 2 + 64, $sformatf(
            "last access of memory 2 at edge %0d, expected E + 66 = %0d", entry.cycle, e_edge + 66
            ));
    end
    reg_read(RegStatus, status);
    check(status[0] && status[6:4] == 3'd2 && status[10:8] == 3'(StepRaw), $sformatf(
          "STATUS 0x%08h in the pause, expected busy, memory 2, raw test", status));
    reg_write_at(a_edge, RegCtrl, CtrlAbort);
    wait_done(longint'(run_timeout) + 16, ok);
    check(ok, "run did not end after the abort in the pause");
    check(log_size(2) == 64, $sformatf(
          "%0d accesses of memory 2 after the abort in the pause, expected 64", log_size(2)));
    ctrl_tests::check_abort(a_edge, 2);
    $display("MEASURE PAUSE_CYCLES %0d: no access for %0d cycles of the pause", pause,
             a_edge - (e_edge + 66));

    // A clean run after the abort
    cfg = make_cfg(8'h04, int'(ProgMatsPlus), 4'b0001);
    write_config(cfg);
    run_and_wait(run_bound(cfg));
    check_clean_run();
  endtask

  static task run_closure_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "status_steps": test_status_steps();
      "fail_count_saturation": test_fail_count_saturation();
      "timeout_largest": test_timeout_largest();
      "pause_largest": test_pause_largest();
      default: found = 1'b0;
    endcase
  endtask

endclass

task automatic run_closure_test(input string name, output bit found);
  closure_tests::run_closure_test(name, found);
endtask
