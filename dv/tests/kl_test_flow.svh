// Clock controller handshake and core reset

task automatic test_slow_ack();
  run_cfg_t   cfg;
  signature_t sigs[$];

  set_watchdog(600_000);
  cfg = base_cfg(1, 48, 4);
  cfg.seed_count = 3;
  cfg.reseed_start = 7;
  cfg.reseed_period = 9;
  cfg.seeds.push_back({$urandom, $urandom});
  cfg.seeds.push_back({$urandom, $urandom});

  // Acknowledge falls 2 and 3 cycles after the request, pairs and single pulses
  for (int unsigned fall = 2; fall <= 3; fall++) begin
    for (int unsigned pair = 0; pair < 2; pair++) begin
      cfg.capture_mode  = capture_e'(pair);
      u_cc.fall_latency = fall;
      u_cc.rise_latency = 1;
      run_hold_compare(cfg, $sformatf("fall %0d pair %0d", fall, pair), sigs);
    end
  end

  // Slow rise as well
  u_cc.rise_latency = 5;
  u_cc.fall_latency = 3;
  cfg.capture_mode  = CaptureLoc;
  run_hold_compare(cfg, "rise 5 fall 3", sigs);
endtask

// Abort outcome with the given extra STATUS bits
function automatic outcome_t aborted_outcome(input logic [31:0] extra,
                                             input logic [31:0] irq_extra);
  outcome_t outcome;
  outcome.status = bit_of(StDone) | bit_of(StAborted) | extra;
  outcome.irq_status = IrqDone | irq_extra;
  outcome.fail_map = '0;
  outcome.first_fail = '0;
  outcome.check_last_sig = 1'b0;
  outcome.last_sig = '0;
  outcome.check_patterns = 1'b0;
  outcome.patterns_done = 0;
  return outcome;
endfunction

// Run into a capture timeout and check the abort
task automatic do_cc_timeout_run(input run_cfg_t cfg, input string label);
  longint unsigned cycles;
  longint unsigned shifts_before;
  outcome_t outcome;
  int unsigned bound;
  do_program_config(cfg);
  do_program_tables(cfg);
  start_run(cfg);
  wait_run_end(cycles, 200_000);
  $display("%s: run ended after %0d cycles, %0d requests, %0d shifts", label, cycles,
           u_cc.request_count, u_cc.shift_count);
  if (u_cc.hang_mode == u_cc.HangNoRise) begin
    check(u_cc.timeout_count == 1, $sformatf(
          "%s: %0d requests ended without acknowledge", label, u_cc.timeout_count));
  end else begin
    check(u_cc.timeout_count == 0 && u_cc.request_count == 1, $sformatf(
          "%s: %0d requests, %0d cut short, expected one answered request",
          label,
          u_cc.request_count,
          u_cc.timeout_count
          ));
  end
  bound = 2 * cc_timeout + (quiesce_timeout > reset_timeout ? quiesce_timeout : reset_timeout) + 16;
  check(cycle - u_cc.last_shift_cycle <= longint'(bound) + 64, $sformatf(
        "%s: %0d cycles from the last shift to the end", label, cycle - u_cc.last_shift_cycle));
  outcome = aborted_outcome(bit_of(StCcTimeout) | bit_of(StAbortCc), IrqError);
  do_check_outcome(outcome, label);
  check(u_sb.error_count() == 0, $sformatf("%s: scoreboard errors", label));
endtask

task automatic test_cc_hang();
  run_cfg_t   cfg;
  signature_t sigs[$];

  set_watchdog(600_000);
  cfg = base_cfg(8, 16, 4);
  cc_timeout = 40;
  quiesce_timeout = 200;
  reset_timeout = 200;
  u_cc.hang_mode = u_cc.HangNoRise;
  cc_timeout_run(cfg, "cc hang");

  // Clean run afterwards
  u_cc.hang_mode = u_cc.HangNone;
  run_hold_compare(cfg, "after hang", sigs);
endtask

task automatic test_cc_stuck_ack();
  run_cfg_t   cfg;
  signature_t sigs[$];

  set_watchdog(600_000);
  cfg = base_cfg(8, 16, 4);
  cc_timeout = 32;
  u_cc.hang_mode = u_cc.HangNoFall;
  cc_timeout_run(cfg, "cc stuck ack");

  // Release the model and run clean
  u_cc.release_hang();
  run_hold_compare(cfg, "after stuck ack", sigs);
endtask

// Reset values of the configuration registers
task automatic do_check_register_resets(input string label);
  u_apb.read_expect(RegId, BlockId);
  u_apb.read_expect(RegStatus, 32'h0);
  u_apb.read_expect(RegIrqEnable, 32'h0);
  u_apb.read_expect(RegIrqStatus, 32'h0);
  u_apb.read_expect(RegMode, 32'h100);
  u_apb.read_expect(RegChainLen, 32'h1);
  u_apb.read_expect(RegPatternCount, 32'h1);
  u_apb.read_expect(RegIntervalLen, 32'h1);
  u_apb.read_expect(RegReseedStart, 32'h0);
  u_apb.read_expect(RegReseedPeriod, 32'h1);
  u_apb.read_expect(RegSeedCount, 32'h1);
  u_apb.read_expect(RegMaskRanges, 32'h1);
  u_apb.read_expect(RegCcTimeout, 32'd256);
  u_apb.read_expect(RegQuiesceTimeout, 32'd4096);
  u_apb.read_expect(RegResetTimeout, 32'd4096);
  u_apb.read_expect(RegHoldoff, 32'd16);
  u_apb.read_expect(RegFailMapLo, 32'h0);
  u_apb.read_expect(RegFailMapHi, 32'h0);
  u_apb.read_expect(RegFirstFail, 32'h0);
  u_apb.read_expect(RegLastSigLo, 32'h0);
  u_apb.read_expect(RegLastSigHi, 32'h0);
  u_apb.read_expect(RegPatternsDone, 32'h0);
  u_apb.read_expect(RegTapCmdCount, 32'h0);
  u_apb.read_expect(RegTapSeedCount, 32'h0);
  u_apb.read_expect(RegSeedFifo, 32'h0);
endtask

task automatic test_core_reset();
  run_cfg_t cfg;
  signature_t sigs[$];
  logic [31:0] data;
  logic slverr;
  longint unsigned cycles;

  set_watchdog(600_000);
  cfg = base_cfg(8, 64, 8);
  cfg.seed_count = 2;
  cfg.reseed_start = 20;
  cfg.seeds.push_back({$urandom, $urandom});
  model::predict(cfg, sigs);
  program_config(cfg);
  program_tables(cfg);
  write_goldens(sigs);

  // Reset in the middle of the scan run
  start_run(cfg);
  while (u_cc.shift_count < 150) @(posedge clk);
  $display("core reset: asserting rst_ni after %0d shifts", u_cc.shift_count);
  u_apb.idle_max = 0;
  @(negedge clk);
  rst_n = 1'b0;
  #200ps;
  check(outputs_at_reset(1'b0), {
        "outputs not at reset values 200 ps into the core reset:", reset_violations()});
  @(posedge clk);
  #200ps;
  check(outputs_at_reset(), {
        "outputs not at reset values after the first clock edge of the core reset:",
        reset_violations()});
  repeat (4) @(negedge clk);
  check(outputs_at_reset(), {
        "outputs not at reset values 4 cycles into the core reset:", reset_violations()});

  // Start a read in the cycle of the release
  fork
    u_apb.read(RegId, data, slverr);
    begin
      @(negedge clk);
      rst_n = 1'b1;
    end
  join
  check(data === BlockId && !slverr, $sformatf("ID read after reset 0x%08h err %0d", data, slverr));
  check(u_apb.release_edges >= 3, "read after reset completed before the second edge");
  u_apb.idle_max = 2;
  check(outputs_at_reset(), {"outputs not at reset values after the core reset:", reset_violations()
        });

  // Register state after the reset
  check_register_resets("after reset");
  u_apb.write_check(RegIrqEnable, 32'h7);

  // Tables survive, so the goldens are not written again
  repeat (40) @(posedge clk);
  program_config(cfg);
  start_run(cfg);
  wait_run_end(cycles, 100_000);
  check_outcome(passed_outcome(cfg, sigs), "after reset");
  check_scoreboard(cfg, sigs, "after reset");
endtask
