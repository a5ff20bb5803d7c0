// Meeting requests, lone resets and long seed streams

// Write a register so that the access completes on the given edge
// The APB model starts a transfer on the rising edge after a request that
// arrives between edges, so the request leaves three edges ahead.
task automatic apb_write_at(input logic [11:0] addr, input logic [31:0] data,
                            input longint unsigned target, output longint unsigned done_edge);
  int unsigned idle = u_apb.idle_max;
  while (cycle + 3 < target) @(negedge clk);
  u_apb.idle_max = 0;
  u_apb.write_check(addr, data);
  done_edge = cycle;
  u_apb.idle_max = idle;
endtask

// Read a register so that the access completes on the given edge
task automatic apb_read_at(input logic [11:0] addr, input longint unsigned target,
                           output logic [31:0] data, output longint unsigned done_edge);
  int unsigned idle = u_apb.idle_max;
  logic slverr;
  while (cycle + 3 < target) @(negedge clk);
  u_apb.idle_max = 0;
  u_apb.read(addr, data, slverr);
  done_edge = cycle;
  u_apb.idle_max = idle;
endtask

// Write START and return the edge that accepted it. Wait out HOLDOFF first, so that the run
// keeps the same timing from START as the one before it.
task automatic start_at_once(input run_cfg_t cfg, output longint unsigned start_edge);
  int unsigned idle = u_apb.idle_max;
  repeat (holdoff + 4) @(posedge clk);
  prepare_models(cfg);
  u_apb.idle_max = 0;
  u_apb.write_check(RegCtrl, CtrlStart);
  start_edge = cycle;
  u_apb.idle_max = idle;
endtask

// Edges on which part_rst_req_o rises and falls, the fall being the end of the run
task automatic watch_release(input longint unsigned limit, output longint unsigned request_edge,
                             output longint unsigned end_edge);
  longint unsigned start = cycle;
  request_edge = 0;
  end_edge = 0;
  while (cycle - start < limit) begin
    @(negedge clk);
    if (request_edge == 0 && part_rst_req) request_edge = cycle;
    if (request_edge != 0 && !part_rst_req) begin
      end_edge = cycle;
      break;
    end
  end
  check(end_edge != 0, $sformatf("no partition reset request ended within %0d cycles", limit));
endtask

function automatic run_cfg_t tap_cfg(input int unsigned chain_len, input int unsigned patterns,
                                     input int unsigned interval);
  run_cfg_t cfg = base_cfg(chain_len, patterns, interval);
  cfg.seed_source = SeedTap;
  cfg.seed_count = patterns;
  cfg.reseed_start = 1;
  cfg.reseed_period = 1;
  cfg.seeds.delete();
  for (int unsigned k = 0; k < patterns; k++) cfg.seeds.push_back({$urandom, $urandom});
  return cfg;
endfunction

task automatic test_tap_seed_stream();
  localparam int unsigned Patterns = 1024;
  run_cfg_t cfg;
  signature_t sigs[$];
  logic [63:0] status;
  longint unsigned cycles;
  longint unsigned span;
  longint unsigned stall;
  int unsigned flagged = 0;

  set_watchdog(1_500_000);
  cfg = tap_cfg(4, Patterns, Patterns / MaxIntervals);
  model::predict(cfg, sigs);
  program_config(cfg);
  program_tables(cfg);
  write_goldens(sigs);

  // Fill the FIFO, then START
  tap_push_seeds(cfg, 0, FifoSeeds);
  u_apb.read_expect(RegSeedFifo, FifoSeeds);
  start_run(cfg);
  $display("tap_seed_stream: started with %0d seeds queued, %0d to send", FifoSeeds,
           Patterns - FifoSeeds);

  // Send the other seeds once the run has drawn on the FIFO
  while (u_cc.request_count < 8) @(posedge clk);
  for (int unsigned k = FifoSeeds; k < Patterns; k++) begin
    u_tap.send_seed(cfg.seeds[k], status);
    if (status[1] || status[2]) flagged++;
    if ((k + 1) % 128 == 0) begin
      $display("tap_seed_stream: %0d seeds sent, %0d patterns captured", k + 1, u_cc.request_count);
    end
  end
  u_tap.seed_status(status);
  if (status[1] || status[2]) flagged++;
  check(flagged == 0, $sformatf("%0d seed captures show DROPPED or OVERRUN", flagged));

  wait_run_end(cycles, 200_000);
  check_outcome(passed_outcome(cfg, sigs), "seed stream");
  check_scoreboard(cfg, sigs, "seed stream");
  u_apb.read_expect(RegTapSeedCount, Patterns - FifoSeeds);
  u_apb.read_expect(RegSeedFifo, 32'd0);

  // Waiting time beyond the fastest pattern
  span  = u_cc.pattern_start_cycle - u_cc.first_shift_cycle;
  stall = span - u_cc.pattern_intervals * u_cc.pattern_cycles_min;
  $display("tap_seed_stream: %0d patterns in %0d cycles, fastest pattern %0d cycles", Patterns,
           span, u_cc.pattern_cycles_min);
  $display("MEASURE tap_seed_stream_stall_cycles %0d", stall);
  $display("MEASURE tap_seed_stream_stall_per_tap_seed %0d", stall / (Patterns - FifoSeeds));
endtask

// Run with only the fail interrupt enabled and note how far the unload was when it rose
task automatic run_fail_irq(input run_cfg_t cfg, output int unsigned intervals_at_irq,
                            output bit irq_seen);
  longint unsigned start = cycle;
  irq_seen = 1'b0;
  intervals_at_irq = 0;
  u_apb.write_check(RegIrqEnable, IrqFail);
  prepare_models(cfg);
  u_apb.write_check(RegCtrl, CtrlStart);
  repeat (2) @(posedge clk);
  while (!bist_done && cycle - start < 100_000) begin
    @(negedge clk);
    if (irq && !irq_seen) begin
      irq_seen = 1'b1;
      intervals_at_irq = u_sb.intervals_done();
    end
  end
  u_apb.write_check(RegIrqEnable, 32'h7);
endtask

task automatic test_intervals_64();
  run_cfg_t cfg;
  signature_t sigs[$];
  signature_t goldens[$];
  outcome_t outcome;
  int unsigned intervals_at_irq;
  bit irq_seen;

  set_watchdog(600_000);

  // Miscompare in the first and the last of 64 intervals
  cfg = base_cfg(4, 128, 2);
  cfg.seed_count = 3;
  cfg.reseed_start = 40;
  cfg.reseed_period = 50;
  cfg.seeds.push_back({$urandom, $urandom});
  cfg.seeds.push_back({$urandom, $urandom});
  model::predict(cfg, sigs);
  check(sigs.size() == MaxIntervals, $sformatf("model gives %0d intervals", sigs.size()));
  goldens = sigs;
  goldens[0] ^= 64'h0000_0000_0000_0001;
  goldens[63] ^= 64'h8000_0000_0000_0000;
  program_config(cfg);
  program_tables(cfg);
  write_goldens(goldens);
  $display("intervals_64: P 128 I 2, goldens 0 and 63 corrupted");
  run_fail_irq(cfg, intervals_at_irq, irq_seen);
  check(irq_seen, "intervals 0 and 63: fail interrupt did not rise");
  check(intervals_at_irq < MaxIntervals, $sformatf(
        "intervals 0 and 63: fail interrupt rose only after %0d intervals", intervals_at_irq));
  outcome = passed_outcome(cfg, sigs);
  outcome.status = bit_of(StDone) | bit_of(StFail);
  outcome.irq_status = IrqDone | IrqFail;
  outcome.fail_map = 64'h8000_0000_0000_0001;
  outcome.first_fail = 32'h8000_0000;
  check_outcome(outcome, "intervals 0 and 63");
  check_scoreboard(cfg, sigs, "intervals 0 and 63");

  // Miscompare in a last interval of one pattern only
  cfg.pattern_count = 127;
  model::predict(cfg, sigs);
  check(sigs.size() == MaxIntervals, $sformatf("model gives %0d intervals", sigs.size()));
  goldens = sigs;
  goldens[63] ^= 64'h0000_0001_0000_0000;
  program_config(cfg);
  write_goldens(goldens);
  $display("intervals_64: P 127 I 2, golden 63 corrupted");
  run_fail_irq(cfg, intervals_at_irq, irq_seen);
  check(irq_seen && intervals_at_irq == MaxIntervals, $sformatf(
        "interval 63: fail interrupt seen %0d after %0d intervals", irq_seen, intervals_at_irq));
  outcome = passed_outcome(cfg, sigs);
  outcome.status = bit_of(StDone) | bit_of(StFail);
  outcome.irq_status = IrqDone | IrqFail;
  outcome.fail_map = 64'h8000_0000_0000_0000;
  outcome.first_fail = 32'h8000_003F;
  check_outcome(outcome, "interval 63");
  check_scoreboard(cfg, sigs, "interval 63");

  // Clean goldens clear the diagnosis
  run_hold_compare(cfg, "64 intervals clean", sigs);
endtask

task automatic test_end_abort_meet();
  run_cfg_t cfg;
  signature_t sigs[$];
  logic [63:0] access;
  logic [31:0] status;
  logic [1:0] result;
  logic slverr;
  longint unsigned cycles;
  longint unsigned start_edge;
  longint unsigned request_edge;
  longint unsigned end_edge;
  longint unsigned done_edge;
  longint unsigned accept_edge;
  longint unsigned target;
  longint unsigned capture_cycle;
  longint unsigned exit_span;
  longint unsigned run_span;
  longint unsigned span;
  int unsigned passed_runs = 0;
  int unsigned aborted_runs = 0;
  bit aborted_before = 1'b0;
  int offsets[3] = '{-1, 0, 1};

  set_watchdog(800_000);
  cfg = base_cfg(8, 16, 4);
  model::predict(cfg, sigs);
  program_config(cfg);
  program_tables(cfg);
  write_goldens(sigs);
  u_part.reset_rise_latency = 20;

  // Measure the run end twice, from START and from the reset request
  for (int unsigned n = 0; n < 2; n++) begin
    start_at_once(cfg, start_edge);
    watch_release(20_000, request_edge, end_edge);
    exit_span = end_edge - request_edge;
    span = end_edge - start_edge;
    check(n == 0 || span == run_span, $sformatf(
          "run end moved from %0d to %0d cycles after START", run_span, span));
    run_span = span;
    wait_run_end(cycles, 1000);
    check_outcome(passed_outcome(cfg, sigs), "end without abort");
    check_scoreboard(cfg, sigs, "end without abort");
  end
  $display("end_abort_meet: run ends %0d cycles after START, %0d after the reset request",
           run_span, exit_span);

  // APB abort executed one cycle before, on and one cycle after the end edge
  // The run ends on the edge after the release, and a write executes one
  // edge before it completes, so the write aims two edges past the release.
  foreach (offsets[i]) begin
    start_at_once(cfg, start_edge);
    request_edge = 0;
    while (!part_rst_req && cycle - start_edge < 20_000) @(negedge clk);
    request_edge = cycle;
    target = request_edge + exit_span + 2 + longint'(offsets[i]);
    fork
      begin
        while (part_rst_req) @(negedge clk);
        end_edge = cycle;
        while (!bist_done && cycle < end_edge + 100) @(negedge clk);
        done_edge = cycle;
      end
      apb_write_at(RegCtrl, CtrlAbort, target, accept_edge);
    join
    u_cc.check_window = 1'b1;
    wait_run_end(cycles, 1000);
    $display("end_abort_meet: APB abort at edge %0d, partition released at edge %0d, DONE at %0d",
             accept_edge, end_edge, done_edge);
    check(accept_edge == target, $sformatf(
          "APB abort completed on edge %0d, aimed at %0d", accept_edge, target));
    check(end_edge == request_edge + exit_span, $sformatf(
          "APB abort %0d: run ended on edge %0d, expected %0d",
          offsets[i],
          end_edge,
          request_edge + exit_span
          ));
    if (offsets[i] < 0) begin
      check_outcome(aborted_outcome(bit_of(StAbortApb), 0), $sformatf(
                    "APB abort %0d cycle before the end", -offsets[i]));
    end else begin
      check_outcome(passed_outcome(cfg, sigs), $sformatf(
                    "APB abort %0d cycles after the end", offsets[i]));
      check_scoreboard(cfg, sigs, "APB abort at the end");
    end
  end

  // TAP abort swept across the end, one core cycle per run
  for (int offset = -40; offset <= 40; offset++) begin
    fork
      begin
        u_tap.send_access(1'b1, RegCtrl, CtrlAbort, access);
        for (int unsigned poll = 0; poll < 16; poll++) begin
          u_tap.access_status(access);
          if (!access[32]) break;
        end
        result = access[34:33];
      end
      begin
        // The Update-DR comes 66 TCK (561 core cycles) after the Capture-DR
        @(posedge tap_capture_dr);
        @(posedge tck);
        capture_cycle = cycle;
        target = capture_cycle + 561 + 20 - run_span + longint'(offset);
        prepare_models(cfg);
        abort_window();
        apb_write_at(RegCtrl, CtrlStart, target, start_edge);
        check(start_edge == target, $sformatf(
              "START completed on edge %0d, aimed at %0d", start_edge, target));
      end
    join
    wait_run_end(cycles, 20_000);
    u_cc.check_window = 1'b1;
    u_apb.read(RegStatus, status, slverr);
    $display("end_abort_meet: TAP offset %0d, STATUS 0x%08h, result %0d", offset, status, result);
    check(result == u_tap.ResultDone, $sformatf(
          "TAP abort offset %0d: result %0d, expected done", offset, result));
    if (status == StatusPassed) begin
      passed_runs++;
      check(!aborted_before, $sformatf(
            "TAP offset %0d: run passed after an earlier offset was aborted", offset));
      check_outcome(passed_outcome(cfg, sigs), $sformatf("TAP abort offset %0d", offset));
      check_scoreboard(cfg, sigs, $sformatf("TAP abort offset %0d", offset));
    end else begin
      aborted_runs++;
      aborted_before = 1'b1;
      check_outcome(aborted_outcome(bit_of(StAbortTap), 0), $sformatf("TAP abort offset %0d", offset
                    ));
    end
  end
  $display("end_abort_meet: TAP sweep passed %0d runs, aborted %0d", passed_runs, aborted_runs);
  check(passed_runs > 0 && aborted_runs > 0, "TAP sweep did not cross the end of the run");
  u_part.reset_rise_latency = 3;
endtask

// Clear IRQ_STATUS around the edge on which one event rises
task automatic irq_meet_case(input run_cfg_t cfg, input logic [31:0] event_bit,
                             input logic [31:0] expected_status, input string label);
  longint unsigned start_edge;
  longint unsigned rise_edge;
  longint unsigned rise_span;
  longint unsigned target;
  longint unsigned clear_edge;
  longint unsigned cycles;
  logic [31:0] irq_status;
  logic slverr;
  bit kept;
  string outcome;

  // Find the rise of irq_o without a clear
  u_apb.write_check(RegIrqEnable, event_bit);
  u_apb.write_check(RegIrqStatus, 32'h7);
  start_at_once(cfg, start_edge);
  rise_edge = 0;
  while (!bist_done || cycle < start_edge + 4) begin
    @(negedge clk);
    if (irq && rise_edge == 0) rise_edge = cycle;
    if (cycle - start_edge > 50_000) break;
  end
  check(rise_edge != 0, $sformatf("%s: irq_o did not rise", label));
  rise_span = rise_edge - start_edge;
  u_apb.read_expect(RegStatus, expected_status);
  $display("irq_clear_meet: %s rises irq_o %0d cycles after START", label, rise_span);

  // Read IRQ_STATUS in the first cycle with irq_o high
  // The read executes one edge before it completes, so it may still show 0.
  u_apb.write_check(RegIrqStatus, 32'h7);
  start_at_once(cfg, start_edge);
  apb_read_at(RegIrqStatus, start_edge + rise_span + 1, irq_status, clear_edge);
  $display("irq_clear_meet: %s IRQ_STATUS 0x%0h on edge %0d, irq_o %0d", label, irq_status,
           clear_edge - start_edge - rise_span, irq);
  wait_run_end(cycles, 50_000);

  // Sweep the clear across that edge
  for (int offset = -3; offset <= 2; offset++) begin
    u_apb.write_check(RegIrqStatus, 32'h7);
    start_at_once(cfg, start_edge);
    target = start_edge + rise_span + longint'(offset);
    rise_edge = 0;
    fork
      while (!bist_done || cycle < target + 3) begin
        @(negedge clk);
        if (irq && rise_edge == 0) rise_edge = cycle;
        if (cycle - start_edge > 50_000) break;
      end
      apb_write_at(RegIrqStatus, 32'h7, target, clear_edge);
    join
    u_apb.read(RegIrqStatus, irq_status, slverr);
    kept = (irq_status & event_bit) != 0;
    outcome = kept ? "kept" : "cleared";
    $display("irq_clear_meet: %s clear at edge %0d, event at %0d, irq_o rose at %0d, bit %s",
             label, clear_edge, start_edge + rise_span, rise_edge, outcome);
    check(clear_edge == target, $sformatf(
          "%s: clear completed on edge %0d, aimed at %0d", label, clear_edge, target));
    check(kept || rise_edge != 0, $sformatf(
          "%s: clear %0d cycles from the event lost it", label, offset));
    // A write executes one edge before it completes, so a clear that
    // completes one edge after irq_o rises meets the event and loses
    if (offset <= 1) begin
      check(kept, $sformatf(
            "%s: bit cleared by a clear that completed %0d cycles after irq_o rose", label, offset));
    end else begin
      check(!kept && rise_edge == start_edge + rise_span, $sformatf(
            "%s: clear %0d cycles after irq_o rose left bit %0d, irq_o rose at %0d",
            label,
            offset,
            kept,
            rise_edge
            ));
    end
    wait_run_end(cycles, 50_000);
    u_apb.read_expect(RegStatus, expected_status);
  end
  u_apb.write_check(RegIrqStatus, 32'h7);
  u_apb.write_check(RegIrqEnable, 32'h7);
endtask

task automatic test_irq_clear_meet();
  run_cfg_t cfg;
  signature_t sigs[$];
  signature_t goldens[$];

  set_watchdog(600_000);
  cfg = base_cfg(8, 16, 4);
  model::predict(cfg, sigs);
  program_config(cfg);
  program_tables(cfg);
  write_goldens(sigs);

  // DONE at the end of a clean run
  irq_meet_case(cfg, IrqDone, StatusPassed, "DONE");

  // FAIL on the compare of interval 1
  goldens = sigs;
  goldens[1] ^= 64'h0000_0000_0100_0000;
  write_goldens(goldens);
  irq_meet_case(cfg, IrqFail, bit_of(StDone) | bit_of(StFail), "FAIL");
  write_goldens(sigs);

  // ERROR on a capture acknowledge timeout
  cc_timeout = 40;
  program_config(cfg);
  u_cc.hang_mode = u_cc.HangNoRise;
  irq_meet_case(cfg, IrqError, bit_of(StDone) | bit_of(StAborted) | bit_of(StCcTimeout) | bit_of(
                StAbortCc), "ERROR");
  u_cc.hang_mode = u_cc.HangNone;
  cc_timeout = 256;

  run_hold_compare(cfg, "after the clears", sigs);
endtask

task automatic test_quiesce_ack_stuck();
  run_cfg_t cfg;
  signature_t sigs[$];
  outcome_t outcome;
  longint unsigned start_edge;
  longint unsigned limit;
  longint unsigned cycles;
  int unsigned resets_before;
  int unsigned modes_before;
  bit request_seen = 1'b0;

  set_watchdog(200_000);
  quiesce_timeout = 200;
  cfg = base_cfg(8, 16, 4);
  model::predict(cfg, sigs);
  program_config(cfg);
  program_tables(cfg);
  write_goldens(sigs);

  // Acknowledge high before START and held
  u_part.quiesce_stuck = 1'b1;
  repeat (4) @(posedge clk);
  check(quiesce_ack, "quiesce_ack_i did not rise before START");
  resets_before = u_part.reset_request_count;
  modes_before  = u_part.scan_mode_count;
  start_at_once(cfg, start_edge);

  // BUSY must fall within QUIESCE_TIMEOUT + 32 cycles
  limit = quiesce_timeout + 32;
  while (!bist_done && cycle - start_edge <= limit) begin
    @(negedge clk);
    if (quiesce_req) request_seen = 1'b1;
  end
  $display("quiesce_ack_stuck: DONE %0d after %0d cycles, bound %0d", bist_done,
           cycle - start_edge, limit);
  check(bist_done, $sformatf(
        "run with quiesce_ack_i stuck high still busy %0d cycles after START", limit));
  if (bist_done) begin
    outcome = aborted_outcome(0, IrqError);
    outcome.status = bit_of(StDone) | bit_of(StQuiesceTimeout);
    check_outcome(outcome, "stuck acknowledge");
  end
  repeat (100) @(negedge clk) if (quiesce_req) request_seen = 1'b1;
  check(!request_seen, "quiesce_req rose while quiesce_ack_i was high");
  check(u_part.reset_request_count == resets_before,
        "stuck acknowledge: partition reset requested");
  check(u_part.scan_mode_count == modes_before, "stuck acknowledge: scan mode entered");

  // Let the acknowledge fall and let a hung run finish
  u_part.quiesce_stuck = 1'b0;
  if (!bist_done) begin
    wait_run_end(cycles, 20_000);
    u_apb.write_check(RegIrqStatus, 32'h7);
  end
  while (quiesce_ack) @(posedge clk);
  repeat (holdoff + 4) @(posedge clk);
  run_hold_compare(cfg, "after stuck acknowledge", sigs);

  // Acknowledge that falls before the timeout
  $display("quiesce_ack_stuck: acknowledge high at START, low %0d cycles later",
           quiesce_timeout / 2);
  u_part.quiesce_stuck = 1'b1;
  repeat (4) @(posedge clk);
  start_at_once(cfg, start_edge);
  repeat (quiesce_timeout / 2) @(posedge clk);
  check(!quiesce_req, "quiesce_req rose while quiesce_ack_i was high");
  u_part.quiesce_stuck = 1'b0;
  wait_run_end(cycles, 20_000);
  check_outcome(passed_outcome(cfg, sigs), "acknowledge falls before the timeout");
  check_scoreboard(cfg, sigs, "acknowledge falls before the timeout");
endtask

task automatic test_seed_overrun_start();
  run_cfg_t cfg;
  signature_t sigs[$];
  outcome_t outcome;
  logic [63:0] extra;
  logic [63:0] status;
  logic [31:0] count;
  logic [31:0] run_status;
  logic slverr;
  longint unsigned cycles;
  bit dropped;
  string fate;
  bit dropped_flag;
  bit overrun_flag;
  int unsigned drops = 0;

  set_watchdog(1_500_000);
  cfg = tap_cfg(4, FifoSeeds, 1);
  model::predict(cfg, sigs);
  program_config(cfg);
  program_tables(cfg);
  write_goldens(sigs);

  // Update-DR of a 65th seed from 8 TCK before to 12 TCK after the first TCK edge after START
  for (int offset = -8; offset <= 12; offset++) begin
    tap_push_seeds(cfg, 0, FifoSeeds);
    u_tap.seed_status(status);
    check(status[9:3] == FifoSeeds && !status[1] && !status[2], $sformatf(
          "offset %0d: seed capture 0x%016h before START, expected a full FIFO", offset, status));
    extra = {$urandom, $urandom};
    prepare_models(cfg);
    fork
      u_tap.send_seed(extra, status);
      begin
        @(posedge tap_capture_dr);
        @(posedge tck);
        repeat (65 - offset) @(posedge tck);
        u_apb.idle_max = 0;
        u_apb.write_check(RegCtrl, CtrlStart);
        u_apb.idle_max = 2;
      end
    join

    // First capture with PENDING clear after the push
    for (int unsigned poll = 0; poll < 16; poll++) begin
      u_tap.seed_status(status);
      if (!status[0]) break;
    end
    check(!status[0], $sformatf("offset %0d: seed still pending", offset));
    dropped_flag = status[1];
    overrun_flag = status[2];
    if (overrun_flag) begin
      u_tap.seed_status(status);
      check(!status[2], $sformatf("offset %0d: OVERRUN not cleared by its capture", offset));
    end

    // TAP_SEED_COUNT counts from START, so 0 means the seed was dropped
    wait_run_end(cycles, 20_000);
    u_apb.read(RegTapSeedCount, count, slverr);
    dropped = count == 0;
    fate = dropped ? "dropped" : "accepted";
    if (dropped) drops++;
    $display("seed_overrun_start: offset %0d, seed %s, capture DROPPED %0d OVERRUN %0d", offset,
             fate, dropped_flag, overrun_flag);
    check(count <= 1, $sformatf("offset %0d: TAP_SEED_COUNT %0d", offset, count));
    check(dropped_flag == dropped, $sformatf(
          "offset %0d: DROPPED %0d, but the seed was %s", offset, dropped_flag, fate));
    check(overrun_flag == dropped, $sformatf(
          "offset %0d: OVERRUN %0d after a seed that was %s", offset, overrun_flag, fate));

    // A drop after START leaves SEED_OVERRUN set
    u_apb.read(RegStatus, run_status, slverr);
    outcome = passed_outcome(cfg, sigs);
    if (dropped) outcome.status |= run_status & bit_of(StSeedOverrun);
    check_outcome(outcome, $sformatf("seed overrun offset %0d", offset));
    check_scoreboard(cfg, sigs, $sformatf("seed overrun offset %0d", offset));
    u_apb.read_expect(RegSeedFifo, 32'd0);
  end
  $display("seed_overrun_start: %0d of 21 pushes dropped", drops);
  check(drops > 0, "no push was dropped");
endtask

// Reads on both ports until told to stop
bit traffic_stop;
bit tap_command_scan;
time reset_assert_time;
time reset_release_time;

task automatic apb_traffic();
  logic [31:0] data;
  logic slverr;
  while (!traffic_stop) begin
    u_apb.read_expect(RegId, BlockId);
    u_apb.read(RegStatus, data, slverr);

    // Stay off the port for two edges, because a waiting caller only looks at rising edges
    repeat (2) @(posedge clk);
  end
endtask

// TAP reads of ID, sorted by where the Update-DR fell against the core reset
task automatic tap_traffic(output int unsigned done_after, output int unsigned dropped_inside);
  logic [63:0] status;
  time update_time;
  bit ok;
  done_after = 0;
  dropped_inside = 0;
  while (!traffic_stop) begin
    tap_command_scan = 1'b1;
    fork
      u_tap.send_access(1'b0, RegId, 32'h0, status);
      begin
        @(posedge tap_update_dr);
        @(posedge tck);
        update_time = $time;
      end
    join
    tap_command_scan = 1'b0;
    for (int unsigned poll = 0; poll < 32; poll++) begin
      u_tap.access_status(status);
      if (!status[32]) break;
    end
    ok = !status[32] && status[34:33] == u_tap.ResultDone && status[31:0] == BlockId;
    if (reset_assert_time != 0 && update_time > reset_assert_time &&
        (reset_release_time == 0 || update_time + 160ns < reset_release_time)) begin
      $display("reset_alone: TAP read inside the core reset, result %0d OVERRUN %0d",
               status[34:33], status[35]);
      check(!status[32] && status[34:33] == u_tap.ResultDropped, $sformatf(
            "TAP read updated in the core reset: capture 0x%016h, expected dropped", status));
      dropped_inside++;
    end else if (reset_release_time != 0 && update_time > reset_release_time) begin
      check(ok, $sformatf("TAP read after the core reset: capture 0x%016h", status));
      if (ok) done_after++;
    end else begin
      check(ok || (!status[32] && status[34:33] == u_tap.ResultDropped), $sformatf(
            "TAP read across the core reset: capture 0x%016h", status));
    end
  end
endtask

task automatic test_reset_alone();
  run_cfg_t cfg;
  signature_t sigs[$];
  logic [63:0] status;
  logic [31:0] data;
  logic [31:0] count;
  logic [31:0] enable;
  logic slverr;
  longint unsigned cycles;
  int unsigned complete_edge;
  int unsigned done_after;
  int unsigned dropped_inside;

  set_watchdog(1_500_000);

  // Core reset alone during a run with traffic on both ports. A TAP access that wins the
  // arbiter adds one APB wait state.
  u_apb.register_wait_limit = 1;
  cfg = base_cfg(8, 512, 8);
  model::predict(cfg, sigs);
  program_config(cfg);
  program_tables(cfg);
  write_goldens(sigs);
  start_run(cfg);
  traffic_stop = 1'b0;
  reset_assert_time = 0;
  reset_release_time = 0;
  fork
    apb_traffic();
    tap_traffic(done_after, dropped_inside);
    begin
      // Assert after the Capture-DR of a TAP read and in the access phase of an APB read. The
      // Update-DR then lands 66 TCK later, inside the reset.
      while (u_cc.shift_count < 150) @(posedge clk);
      do @(posedge tap_capture_dr); while (!tap_command_scan);
      do @(negedge clk); while (!(psel && penable));
      rst_n = 1'b0;
      reset_assert_time = $time;
      $display("reset_alone: rst_ni asserted after %0d shifts, APB read in its access phase",
               u_cc.shift_count);
      #200ps;
      check(outputs_at_reset(1'b0), {
            "outputs not at reset values in the core reset:", reset_violations()});
      repeat (1000) @(negedge clk);
      check(outputs_at_reset(), {
            "outputs not at reset values in the core reset:", reset_violations()});

      // The core leaves reset at the fourth edge after the release, and the held
      // read may wait out the two cycles after that
      rst_n = 1'b1;
      reset_release_time = $time;
      complete_edge = 0;
      for (int unsigned n = 1; n <= 8 && complete_edge == 0; n++) begin
        @(negedge clk);
        if (psel && penable && pready) complete_edge = n + 1;
      end
      $display("reset_alone: held APB read completed on edge %0d after the release", complete_edge);
      check(complete_edge >= 5 && complete_edge <= 7, $sformatf(
            "held APB read completed on edge %0d after the release, expected 5 to 7", complete_edge
            ));
      repeat (3000) @(posedge clk);
      traffic_stop = 1'b1;
    end
  join
  $display("reset_alone: %0d TAP reads dropped in the core reset, %0d done after it",
           dropped_inside, done_after);
  check(dropped_inside > 0, "no TAP read was updated inside the core reset");
  check(done_after > 0, "no TAP read was done after the core reset");
  u_apb.read_expect(RegTapCmdCount, done_after);
  u_tap.access_status(status);
  check(!status[32] && status[51:36] == done_after, $sformatf(
        "access capture shows %0d commands, expected %0d", status[51:36], done_after));
  u_apb.write_check(RegIrqEnable, 32'h7);
  run_hold_compare(cfg, "after the core reset", sigs);

  // TCK reset alone during a run with APB traffic
  cfg = base_cfg(16, 2048, 32);
  model::predict(cfg, sigs);
  program_config(cfg);
  program_tables(cfg);
  write_goldens(sigs);
  start_run(cfg);
  traffic_stop = 1'b0;
  fork
    apb_traffic();
    begin
      // Capture on the 3rd to 8th TCK edge after the release, nothing in flight
      for (int unsigned edge_index = 3; edge_index <= 8; edge_index++) begin
        u_tap.read_expect(RegId, BlockId);
        u_apb.read(RegTapCmdCount, count, slverr);
        @(negedge tck);
        trst_n = 1'b0;
        u_tap.idle(2);
        trst_n = 1'b1;
        u_tap.idle(edge_index - 3);
        u_tap.access_status(status);
        $display(
            "reset_alone: capture on TCK edge %0d after trst_ni release, PENDING %0d count %0d",
            edge_index, status[32], status[51:36]);
        check(edge_index < 5 || !status[32], $sformatf(
              "capture on TCK edge %0d after a TCK reset shows PENDING", edge_index));
        check(status[32] || status[51:36] == count[15:0], $sformatf(
              "capture on TCK edge %0d after a TCK reset shows %0d commands, expected %0d",
              edge_index,
              status[51:36],
              count
              ));
      end

      // TCK reset one edge after the Update-DR of a write
      u_apb.read(RegTapCmdCount, count, slverr);
      u_tap.idle_cycles = 0;
      u_tap.send_access(1'b1, RegIrqEnable, 32'h5, status);
      u_tap.idle(1);
      trst_n = 1'b0;
      u_tap.idle_cycles = 6;
      u_tap.idle(2);
      trst_n = 1'b1;
      for (int unsigned poll = 0; poll < 32; poll++) begin
        u_tap.access_status(status);
        if (!status[32]) break;
      end

      // Give a late execution time to reach the counters, then compare both ports
      u_tap.idle(16);
      u_tap.access_status(status);
      u_apb.read(RegTapCmdCount, data, slverr);
      u_apb.read(RegIrqEnable, enable, slverr);
      $display("reset_alone: write cut by trst_ni, count %0d -> %0d, IRQ_ENABLE 0x%0h", count,
               data, enable);
      check(!status[32] && status[51:36] == data[15:0], $sformatf(
            "capture after the cut write shows PENDING %0d count %0d, APB reads %0d",
            status[32],
            status[51:36],
            data
            ));
      check((data == count + 1 && enable == 32'h5) || (data == count && enable == 32'h7), $sformatf(
            "cut write: count %0d -> %0d with IRQ_ENABLE 0x%0h", count, data, enable));
      u_apb.write_check(RegIrqEnable, 32'h7);
      u_apb.read_expect(RegStatus, bit_of(StBusy), bit_of(StBusy));
      traffic_stop = 1'b1;
    end
  join
  wait_run_end(cycles, 100_000);
  check_outcome(passed_outcome(cfg, sigs), "run through TCK resets");
  check_scoreboard(cfg, sigs, "run through TCK resets");
  u_apb.register_wait_limit = 0;
endtask
