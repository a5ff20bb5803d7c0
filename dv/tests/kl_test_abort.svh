// Aborts, partition reset and handshake timeouts

function automatic longint unsigned abort_bound();
  return cc_timeout + (quiesce_timeout > reset_timeout ? quiesce_timeout : reset_timeout) + 16;
endfunction

// Stop checking the scan_en rise of step 4 once an abort is on its way. After
// an abort no further shift follows, and whether scan_en must still rise with
// the fall of cc_req is left open by the capture window rules.
function automatic void abort_window();
  u_cc.check_window = 1'b0;
endfunction

// An abort from part_reset_i is accepted three edges after the input rises
localparam int unsigned PartResetAcceptEdges = 3;

// Write CTRL.ABORT and return the cycle of the accepting edge
task automatic apb_abort(output longint unsigned accept_cycle);
  int unsigned idle = u_apb.idle_max;
  abort_window();
  u_apb.idle_max = 0;
  u_apb.write_check(RegCtrl, CtrlAbort);
  accept_cycle   = cycle;
  u_apb.idle_max = idle;
endtask

// Wait for the end and check the abort bound and the shift stop
task automatic do_check_abort_end(input longint unsigned accept_cycle, input string label);
  longint unsigned cycles;
  wait_run_end(cycles, abort_bound() + 1000);
  $display("%s: abort at cycle %0d, done after %0d cycles, last shift at %0d", label, accept_cycle,
           cycle - accept_cycle, u_cc.last_shift_cycle);
  check(cycle - accept_cycle <= abort_bound() + 2, $sformatf(
        "%s: %0d cycles from abort to done, bound %0d", label, cycle - accept_cycle, abort_bound()
        ));
  check(u_cc.shift_count == 0 || u_cc.last_shift_cycle <= accept_cycle + 2, $sformatf(
        "%s: shift edge %0d cycles after the abort", label, u_cc.last_shift_cycle - accept_cycle));
  check(u_cc.timeout_count == 0, $sformatf("%s: capture request cut short", label));
  check(u_cc.request_count == 0 || u_cc.last_request_cycle <= accept_cycle + 1, $sformatf(
        "%s: capture request raised %0d cycles after the abort",
        label,
        u_cc.last_request_cycle - accept_cycle
        ));
  u_cc.check_window = 1'b1;
  check(u_sb.error_count() == 0, $sformatf("%s: scoreboard errors", label));
endtask

task automatic test_abort_apb();
  run_cfg_t cfg;
  signature_t sigs[$];
  longint unsigned accept_cycle;
  int unsigned resets_before;
  int unsigned modes_before;
  longint unsigned start_cycle;

  set_watchdog(1_000_000);
  cc_timeout = 64;
  quiesce_timeout = 300;
  reset_timeout = 300;
  cfg = base_cfg(16, 48, 8);
  model::predict(cfg, sigs);
  program_config(cfg);
  program_tables(cfg);
  write_goldens(sigs);

  // Entry: quiesce acknowledge still outstanding
  u_part.quiesce_rise_latency = 200;
  u_part.check_entry = 1'b0;
  resets_before = u_part.reset_request_count;
  modes_before = u_part.scan_mode_count;
  start_cycle = cycle;
  start_run(cfg);
  repeat (50) @(posedge clk);
  apb_abort(accept_cycle);
  check(quiesce_req, "entry abort: quiesce_req dropped before the acknowledge");
  check_abort_end(accept_cycle, "entry abort");
  check(u_part.release_cycle >= start_cycle + 200, "entry abort: quiesce_req fell before the ack");
  check(u_part.reset_request_count == resets_before, "entry abort: partition reset requested");
  check(u_part.scan_mode_count == modes_before, "entry abort: scan mode entered");
  check_outcome(aborted_outcome(bit_of(StAbortApb), 0), "entry abort");
  u_part.quiesce_rise_latency = 2;
  u_part.check_entry = 1'b1;

  // Shift: in the middle of a pattern load
  resets_before = u_part.reset_request_count;
  start_run(cfg);
  while (u_cc.shift_count < 200 || u_cc.shift_count % 16 != 7) @(posedge clk);
  apb_abort(accept_cycle);
  check_abort_end(accept_cycle, "shift abort");
  check(u_part.reset_request_count == resets_before + 1, "shift abort: no partition reset");
  check_outcome(aborted_outcome(bit_of(StAbortApb), 0), "shift abort");

  // Capture: request waiting for a slow acknowledge
  u_cc.rise_latency = 30;
  start_run(cfg);
  while (u_cc.request_count < 5) @(posedge clk);
  repeat (3) @(posedge clk);
  check(cc_req, "capture abort: no request open");
  apb_abort(accept_cycle);
  check_abort_end(accept_cycle, "capture abort");
  check_outcome(aborted_outcome(bit_of(StAbortApb), 0), "capture abort");
  u_cc.rise_latency = 1;

  // Exit: waiting for the partition reset acknowledge
  u_part.reset_rise_latency = 120;
  start_run(cfg);
  while (!part_rst_req) @(posedge clk);
  repeat (10) @(posedge clk);
  apb_abort(accept_cycle);
  check_abort_end(accept_cycle, "exit abort");
  check_outcome(aborted_outcome(bit_of(StAbortApb), 0), "exit abort");
  u_part.reset_rise_latency = 3;

  // A clean run afterwards
  run_hold_compare(cfg, "after aborts", sigs);
endtask

task automatic test_abort_part_pair();
  run_cfg_t cfg;
  signature_t sigs[$];
  longint unsigned accept_cycle;
  longint unsigned cycles;

  set_watchdog(800_000);
  cc_timeout = 64;
  quiesce_timeout = 300;
  reset_timeout = 300;
  cfg = base_cfg(8, 64, 8);
  cfg.capture_mode = CaptureLoc;
  model::predict(cfg, sigs);
  program_config(cfg);
  program_tables(cfg);
  write_goldens(sigs);

  // part_reset_i during a launch and capture pair
  start_run(cfg);
  while (u_cc.shift_count < 100) @(posedge clk);
  abort_window();
  u_part.reset_on_pair = 1'b1;
  while (!part_reset) @(posedge clk);
  accept_cycle = cycle + PartResetAcceptEdges;
  check(u_cc.pair_count > 0 && (capture || cc_req), "part_reset_i not inside a pulse pair");
  check_abort_end(accept_cycle, "reset in pair");
  check_outcome(aborted_outcome(bit_of(StAbortPart), 0), "reset in pair");

  // part_reset_i during shift
  start_run(cfg);
  while (u_cc.shift_count < 60) @(posedge clk);
  abort_window();
  u_part.force_reset(2);
  @(posedge clk);
  accept_cycle = cycle + PartResetAcceptEdges;
  check_abort_end(accept_cycle, "reset in shift");
  check_outcome(aborted_outcome(bit_of(StAbortPart), 0), "reset in shift");

  // part_reset_i and an APB abort in the same cycle
  start_run(cfg);
  while (u_cc.shift_count < 60) @(posedge clk);
  u_apb.idle_max = 0;
  abort_window();
  fork
    u_apb.write_check(RegCtrl, CtrlAbort);
    begin
      @(posedge clk);
      u_part.force_reset(1);
    end
  join
  accept_cycle   = cycle;
  u_apb.idle_max = 2;
  check_abort_end(accept_cycle, "reset with APB abort");
  check_outcome(aborted_outcome(bit_of(StAbortPart) | bit_of(StAbortApb), 0),
                "reset with APB abort");

  // An APB abort alone records only its own source
  start_run(cfg);
  while (u_cc.shift_count < 60) @(posedge clk);
  apb_abort(accept_cycle);
  check_abort_end(accept_cycle, "APB abort alone");
  check_outcome(aborted_outcome(bit_of(StAbortApb), 0), "APB abort alone");

  run_hold_compare(cfg, "after partition aborts", sigs);
endtask

task automatic test_part_reset_answer();
  run_cfg_t   cfg;
  signature_t sigs[$];

  set_watchdog(400_000);
  cfg = base_cfg(8, 24, 4);
  cfg.capture_mode = CaptureLoc;

  // The SoC resets the partition before acknowledging the request
  u_part.reset_on_request = 1'b1;
  u_part.reset_request_delay = 2;
  u_part.reset_pulse_len = 4;
  u_part.reset_rise_latency = 12;
  run_hold_compare(cfg, "reset answer", sigs);
  check(u_part.reset_pulse_count == 1, $sformatf(
        "%0d partition reset pulses", u_part.reset_pulse_count));

  // Reset held through the acknowledge and past the release
  u_part.reset_pulse_len = 30;
  run_hold_compare(cfg, "long reset answer", sigs);
endtask

task automatic test_quiesce_timeout();
  run_cfg_t cfg;
  signature_t sigs[$];
  longint unsigned cycles;
  longint unsigned start_edge;
  longint unsigned done_edge;
  int unsigned resets_before;
  int unsigned modes_before;
  int unsigned quiesces_before;
  outcome_t outcome;

  set_watchdog(400_000);
  quiesce_timeout = 100;
  holdoff = 40;
  cfg = base_cfg(8, 16, 4);
  model::predict(cfg, sigs);
  program_config(cfg);
  program_tables(cfg);
  write_goldens(sigs);

  // Acknowledge comes 20 cycles after the request was dropped
  u_part.quiesce_rise_latency = 120;
  u_part.quiesce_late = 1'b1;
  resets_before = u_part.reset_request_count;
  modes_before = u_part.scan_mode_count;
  u_apb.write_check(RegIrqStatus, 32'h7);
  start_run(cfg);
  wait_run_end(cycles, 5000);
  check(cycles >= 100, $sformatf("quiesce timeout after only %0d cycles", cycles));

  // Restart at once, the late acknowledge must not count
  u_apb.idle_max = 0;
  u_apb.read_expect(RegStatus, bit_of(StDone) | bit_of(StQuiesceTimeout));
  u_part.quiesce_rise_latency = 5;
  start_run(cfg);
  u_apb.idle_max = 2;
  check(u_part.reset_request_count == resets_before, "quiesce timeout: partition reset requested");
  check(u_part.scan_mode_count == modes_before, "quiesce timeout: scan mode entered");
  wait_run_end(cycles, 100_000);
  outcome = passed_outcome(cfg, sigs);
  outcome.irq_status = IrqDone | IrqError;
  check_outcome(outcome, "restart after quiesce timeout");
  check_scoreboard(cfg, sigs, "restart after quiesce timeout");
  u_part.quiesce_late = 1'b0;

  // Acknowledge held high from before START, for two timeouts
  for (int unsigned pass = 0; pass < 2; pass++) begin
    quiesce_timeout = pass == 0 ? 100 : 1;
    program_config(cfg);
    u_part.quiesce_stuck = 1'b1;
    repeat (4) @(posedge clk);
    u_apb.write_check(RegIrqStatus, 32'h7);
    prepare_models(cfg);
    quiesces_before = u_part.quiesce_count;
    resets_before = u_part.reset_request_count;
    modes_before = u_part.scan_mode_count;
    fork
      u_apb.write_check(RegCtrl, CtrlStart);
      begin
        // Sample before each edge: the write completes at edge start_edge
        do @(posedge clk); while (!(psel && penable && pready && pwrite && paddr == RegCtrl));
        start_edge = cycle;
        do @(posedge clk); while (!bist_done && cycle - start_edge < quiesce_timeout + 100);
        done_edge = cycle - 1;
      end
    join
    $display("stuck quiesce acknowledge: QUIESCE_TIMEOUT %0d, DONE %0d edges after START",
             quiesce_timeout, done_edge - start_edge);
    check(done_edge - start_edge == quiesce_timeout + 1, $sformatf(
          "stuck acknowledge: DONE rose %0d edges after START, expected %0d",
          done_edge - start_edge,
          quiesce_timeout + 1
          ));
    check(u_part.quiesce_count == quiesces_before, "stuck acknowledge: quiesce_req rose");
    outcome = passed_outcome(cfg, sigs);
    outcome.status = bit_of(StDone) | bit_of(StQuiesceTimeout);
    outcome.irq_status = IrqDone | IrqError;
    outcome.check_last_sig = 1'b0;
    outcome.patterns_done = 0;
    check_outcome(outcome, "stuck quiesce acknowledge");
    check(u_part.reset_request_count == resets_before,
          "stuck acknowledge: partition reset requested");
    check(u_part.scan_mode_count == modes_before, "stuck acknowledge: scan mode entered");
    u_part.quiesce_stuck = 1'b0;
  end

  // Run cleanly once the acknowledge has fallen, with the tables as written
  quiesce_timeout = 100;
  program_config(cfg);
  start_run(cfg);
  wait_run_end(cycles, 100_000);
  check_outcome(passed_outcome(cfg, sigs), "run after a stuck acknowledge");
  check_scoreboard(cfg, sigs, "run after a stuck acknowledge");
endtask

task automatic test_tables_after_quiesce_timeout();
  run_cfg_t cfg;
  signature_t sigs[$];
  longint unsigned cycles;
  outcome_t outcome;

  set_watchdog(400_000);
  quiesce_timeout = 100;
  cfg = base_cfg(8, 16, 4);
  model::predict(cfg, sigs);
  program_config(cfg);
  program_tables(cfg);
  write_goldens(sigs);

  // Time out the quiesce acknowledge
  u_part.quiesce_hang = 1'b1;
  u_apb.write_check(RegIrqStatus, 32'h7);
  start_run(cfg);
  wait_run_end(cycles, 5000);
  outcome = passed_outcome(cfg, sigs);
  outcome.status = bit_of(StDone) | bit_of(StQuiesceTimeout);
  outcome.irq_status = IrqDone | IrqError;
  outcome.check_last_sig = 1'b0;
  outcome.patterns_done = 0;
  check_outcome(outcome, "quiesce timeout");
  u_part.quiesce_hang = 1'b0;

  // Rewrite the tables while idle, then run
  run_hold_compare(cfg, "tables rewritten after a quiesce timeout", sigs);
endtask

task automatic test_reset_timeout();
  run_cfg_t cfg;
  signature_t sigs[$];
  longint unsigned cycles;
  outcome_t outcome;

  set_watchdog(400_000);
  reset_timeout = 150;
  cfg = base_cfg(8, 16, 4);
  model::predict(cfg, sigs);
  program_config(cfg);
  program_tables(cfg);
  write_goldens(sigs);

  u_part.reset_hang = 1'b1;
  start_run(cfg);
  wait_run_end(cycles, 100_000);
  outcome = passed_outcome(cfg, sigs);
  outcome.status = bit_of(StDone) | bit_of(StResetTimeout);
  outcome.irq_status = IrqDone | IrqError;
  check_outcome(outcome, "reset timeout");
  check_scoreboard(cfg, sigs, "reset timeout");
  check(!iso_en && !quiesce_req && !part_rst_req, "reset timeout: partition not released");

  u_part.reset_hang = 1'b0;
  run_hold_compare(cfg, "after reset timeout", sigs);
endtask

task automatic test_restart_after_abort();
  run_cfg_t cfg;
  signature_t sigs[$];
  longint unsigned accept_cycle;
  longint unsigned cycles;

  set_watchdog(600_000);
  cfg = base_cfg(10, 30, 3);
  cfg.seed_count = 3;
  cfg.reseed_start = 5;
  cfg.reseed_period = 11;
  cfg.seeds.push_back({$urandom, $urandom});
  cfg.seeds.push_back({$urandom, $urandom});
  model::predict(cfg, sigs);
  program_config(cfg);
  program_tables(cfg);
  write_goldens(sigs);

  for (int unsigned n = 0; n < 3; n++) begin
    start_run(cfg);
    while (u_cc.shift_count < 40 + 37 * n) @(posedge clk);
    apb_abort(accept_cycle);
    check_abort_end(accept_cycle, $sformatf("abort %0d", n));
    check_outcome(aborted_outcome(bit_of(StAbortApb), 0), $sformatf("abort %0d", n));

    // START again at once
    u_apb.idle_max = 0;
    start_run(cfg);
    u_apb.idle_max = 2;
    wait_run_end(cycles, 100_000);
    check_outcome(passed_outcome(cfg, sigs), $sformatf("restart %0d", n));
    check_scoreboard(cfg, sigs, $sformatf("restart %0d", n));
  end
endtask
