// TAP register access and deterministic seeds

// Push seeds through the seed TDR and check the level it reports
task automatic do_tap_push_seeds(input run_cfg_t cfg, input int unsigned first,
                                 input int unsigned count);
  logic [63:0] status;
  for (int unsigned k = first; k < first + count; k++) begin
    u_tap.send_seed(cfg.seeds[k], status);
  end
endtask

task automatic test_tap_access();
  run_cfg_t cfg;
  signature_t sigs[$];
  logic [63:0] status;
  logic [31:0] data;
  logic [1:0] result;
  logic slverr;
  longint unsigned cycles;
  int unsigned commands;

  set_watchdog(2_000_000);

  // Reads, writes and errors through the access TDR
  u_tap.read_expect(RegId, BlockId);
  u_tap.write_check(RegIrqEnable, 32'h5);
  u_apb.read_expect(RegIrqEnable, 32'h5);
  u_tap.write_check(RegIrqEnable, 32'h7);
  u_tap.read_expect(12'h068, 32'h0, '1, u_tap.ResultError);
  u_tap.write_check(RegStatus, 32'h1, u_tap.ResultError);
  u_tap.write_check(WinGoldenBase + 12'h010, 32'hCAFE_F00D);
  u_apb.read_expect(WinGoldenBase + 12'h010, 32'hCAFE_F00D);
  u_tap.read_expect(WinGoldenBase + 12'h010, 32'hCAFE_F00D);
  commands = 7;
  u_apb.read_expect(RegTapCmdCount, commands);
  u_tap.access_status(status);
  check(status[51:36] == commands, $sformatf(
        "capture shows %0d commands, expected %0d", status[51:36], commands));
  check(status[32] == 1'b0, "status-only capture shows a command pending");

  // Program through APB and start through the TAP
  cfg = base_cfg(64, 128, 2);
  model::predict(cfg, sigs);
  program_config(cfg);
  program_tables(cfg);
  write_goldens(sigs);
  prepare_models(cfg);
  u_tap.write_check(RegCtrl, CtrlStart);

  // TCK reset in mid-run, then an access right after its release
  u_tap.idle(3);
  trst_n = 1'b0;
  u_tap.idle(4);
  trst_n = 1'b1;
  u_tap.read_expect(RegStatus, bit_of(StBusy), bit_of(StBusy));
  wait_run_end(cycles, 200_000);
  check_outcome(passed_outcome(cfg, sigs), "TAP start");
  check_scoreboard(cfg, sigs, "TAP start");

  // Command sent while the core is in reset is dropped
  @(negedge clk);
  rst_n = 1'b0;
  u_tap.send_access(1'b0, RegId, 32'h0, status);
  u_tap.access_status(status);
  check(status[34:33] == u_tap.ResultDropped, $sformatf(
        "command during core reset: result %0d, expected dropped", status[34:33]));
  @(negedge clk);
  rst_n = 1'b1;
  repeat (4) @(posedge clk);
  u_tap.read_expect(RegId, BlockId);
  u_apb.write_check(RegIrqEnable, 32'h7);

  // A capture right after Update-DR shows PENDING, never the last result
  u_tap.read_expect(RegId, BlockId);
  u_tap.idle_cycles = 0;
  u_tap.send_access(1'b0, RegHoldoff, 32'h0, status);
  u_tap.access_status(status);
  check(status[32] || status[31:0] == 32'd16, $sformatf(
        "capture after Update-DR shows 0x%08h without PENDING", status[31:0]));
  for (int unsigned poll = 0; poll < 16 && status[32]; poll++) u_tap.access_status(status);
  check(!status[32] && status[34:33] == u_tap.ResultDone && status[31:0] == 32'd16, $sformatf(
        "short-path read returned 0x%08h result %0d", status[31:0], status[34:33]));
  u_tap.idle_cycles = 6;

  // TAP reads on the shortest path while APB table writes hold the arbiter
  u_apb.register_wait_limit = 40;
  u_apb.idle_max = 0;
  fork
    for (int unsigned n = 0; n < 6; n++) begin
      u_tap.read_expect(RegHoldoff, 32'd16);
      u_tap.read_expect(WinGoldenBase + 12'h100, 32'h600D_0000);
    end
    for (int unsigned n = 0; n < 300; n++) begin
      u_apb.write_check(WinGoldenBase + 12'h100, 32'h600D_0000);
      u_apb.read_expect(RegId, BlockId);
    end
  join
  u_apb.idle_max = 2;
  u_apb.register_wait_limit = 0;
endtask

task automatic test_tap_abort_same_cycle();
  run_cfg_t cfg;
  signature_t sigs[$];
  logic [63:0] status;
  longint unsigned cycles;
  longint unsigned update_cycle;
  longint unsigned apb_cycle;

  set_watchdog(3_000_000);
  cfg = base_cfg(32, 40, 4);
  model::predict(cfg, sigs);
  program_tables(cfg);
  write_goldens(sigs);
  u_part.reset_rise_latency = 250;
  reset_timeout = 1000;
  program_config(cfg);

  // Sweep the APB abort across the arrival of the TAP abort
  for (int unsigned offset = 0; offset <= 120; offset += offset < 20 ? 1 : 10) begin
    start_run(cfg);
    while (u_cc.shift_count < 100) @(posedge clk);
    abort_window();
    fork
      u_tap.send_access(1'b1, RegCtrl, CtrlAbort, status);
      begin
        @(posedge tap_update_dr);
        @(posedge tck);
        update_cycle = cycle;
        repeat (offset) @(posedge clk);
        u_apb.idle_max = 0;
        u_apb.write_check(RegCtrl, CtrlAbort);
        apb_cycle = cycle;
        u_apb.idle_max = 2;
      end
    join
    wait_run_end(cycles, 20_000);
    $display("offset %0d: APB abort %0d cycles after the TAP update", offset,
             apb_cycle - update_cycle);
    check_outcome(aborted_outcome(bit_of(StAbortApb) | bit_of(StAbortTap), 0), $sformatf(
                  "abort pair offset %0d", offset));
  end
  u_part.reset_rise_latency = 3;
endtask

task automatic test_tap_deterministic();
  run_cfg_t cfg;
  signature_t sigs[$];
  logic [63:0] status;
  longint unsigned cycles;
  longint unsigned accept_cycle;
  outcome_t outcome;

  set_watchdog(6_000_000);

  // Preloaded seeds
  cfg = base_cfg(8, 16, 4);
  cfg.seed_source = SeedTap;
  cfg.seed_count = 8;
  cfg.reseed_start = 2;
  cfg.reseed_period = 2;
  cfg.seeds.delete();
  for (int unsigned k = 0; k < 8; k++) cfg.seeds.push_back({$urandom, $urandom});
  tap_push_seeds(cfg, 0, 8);
  u_tap.seed_status(status);
  check(status[9:3] == 8, $sformatf("seed capture level %0d, expected 8", status[9:3]));
  check(status[52:32] == 8, $sformatf("seed capture count %0d, expected 8", status[52:32]));
  u_apb.read_expect(RegSeedFifo, 32'd8);
  u_apb.read_expect(RegTapSeedCount, 32'd8);
  run_hold_compare(cfg, "preloaded seeds", sigs);
  u_apb.read_expect(RegSeedFifo, 32'd0);

  // Half the seeds preloaded, the rest sent during the run
  cfg.seeds.delete();
  for (int unsigned k = 0; k < 8; k++) cfg.seeds.push_back({$urandom, $urandom});
  tap_push_seeds(cfg, 0, 4);
  model::predict(cfg, sigs);
  program_config(cfg);
  write_goldens(sigs);
  start_run(cfg);
  tap_push_seeds(cfg, 4, 4);
  wait_run_end(cycles, 500_000);
  check_outcome(passed_outcome(cfg, sigs), "seeds during the run");
  check_scoreboard(cfg, sigs, "seeds during the run");

  // FIFO overflow drops the 65th seed
  cfg = base_cfg(4, 64, 1);
  cfg.seed_source = SeedTap;
  cfg.seed_count = 64;
  cfg.reseed_start = 1;
  cfg.reseed_period = 1;
  cfg.seeds.delete();
  for (int unsigned k = 0; k < 65; k++) cfg.seeds.push_back({$urandom, $urandom});
  tap_push_seeds(cfg, 0, 65);
  u_tap.seed_status(status);
  check(status[1] && status[2], $sformatf("seed capture 0x%016h lacks DROPPED and OVERRUN", status
        ));
  check(status[9:3] == 64, $sformatf("seed capture level %0d, expected 64", status[9:3]));
  u_apb.read_expect(RegStatus, bit_of(StSeedOverrun), bit_of(StSeedOverrun));
  cfg.seeds.pop_back();
  run_hold_compare(cfg, "full FIFO", sigs);

  // Abort with seeds queued, the next run starts from fresh seeds
  cfg = base_cfg(8, 60, 4);
  cfg.seed_source = SeedTap;
  cfg.seed_count = 6;
  cfg.reseed_start = 40;
  cfg.reseed_period = 3;
  cfg.seeds.delete();
  for (int unsigned k = 0; k < 6; k++) cfg.seeds.push_back({$urandom, $urandom});
  tap_push_seeds(cfg, 0, 6);
  model::predict(cfg, sigs);
  program_config(cfg);
  write_goldens(sigs);
  start_run(cfg);
  while (u_cc.shift_count < 80) @(posedge clk);
  apb_abort(accept_cycle);
  wait_run_end(cycles, 20_000);
  check_outcome(aborted_outcome(bit_of(StAbortApb), 0), "abort with seeds queued");
  u_apb.read_expect(RegSeedFifo, 32'd0);
  cfg.seeds.delete();
  for (int unsigned k = 0; k < 6; k++) cfg.seeds.push_back({$urandom, $urandom});
  tap_push_seeds(cfg, 0, 6);
  run_hold_compare(cfg, "after abort with seeds", sigs);
endtask

task automatic test_tap_seed_schedule();
  run_cfg_t   cfg;
  signature_t sigs[$];

  set_watchdog(3_000_000);

  // P 32, RS 1, RP 1, N 33: the last seed is never due
  cfg = base_cfg(4, 32, 1);
  cfg.seed_source = SeedTap;
  cfg.seed_count = 33;
  cfg.reseed_start = 1;
  cfg.reseed_period = 1;
  cfg.seeds.delete();
  for (int unsigned k = 0; k < 33; k++) cfg.seeds.push_back({$urandom, $urandom});
  tap_push_seeds(cfg, 0, 32);
  run_hold_compare(cfg, "deterministic P 32 N 33", sigs);
  u_apb.read_expect(RegSeedFifo, 32'd0);

  // Preloaded top-off seeds keep the pattern cost
  $display("MEASURE cycles_per_pattern_tap_topoff %0d", u_cc.pattern_cycles_max);
  check(u_cc.pattern_cycles_max <= 4 + 4, $sformatf(
        "top-off pattern took %0d cycles before pattern %0d, limit 8",
        u_cc.pattern_cycles_max,
        u_cc.pattern_cycles_max_at
        ));
endtask

task automatic test_tap_reset_seed();
  run_cfg_t cfg;
  signature_t sigs[$];
  logic [63:0] status;
  int unsigned count_before;
  int unsigned count_after;
  int unsigned phases[7] = '{10, 40, 65, 66, 67, 69, 74};
  logic [31:0] apb_count;
  logic slverr;

  set_watchdog(3_000_000);
  cfg = base_cfg(6, 24, 4);
  cfg.seed_source = SeedTap;
  cfg.seed_count = 7;
  cfg.reseed_start = 3;
  cfg.reseed_period = 3;
  cfg.seeds.delete();
  for (int unsigned k = 0; k < 7; k++) cfg.seeds.push_back({$urandom, $urandom});

  // One TCK reset per seed, at a different step of its transfer
  for (int unsigned k = 0; k < 7; k++) begin
    u_tap.seed_status(status);
    count_before = status[52:32];
    fork
      u_tap.send_seed(cfg.seeds[k], status);
      begin
        @(posedge tap_capture_dr);
        repeat (phases[k]) @(posedge tck);
        @(negedge tck);
        trst_n = 1'b0;
        repeat (2) @(negedge tck);
        trst_n = 1'b1;
      end
    join
    u_tap.idle(4);

    // Resend when the counter shows the seed was lost
    u_tap.seed_status(status);
    count_after = status[52:32];
    $display("tap reset %0d tck after capture: seed count %0d -> %0d", phases[k], count_before,
             count_after);
    check(count_after == count_before || count_after == count_before + 1, $sformatf(
          "seed capture count went from %0d to %0d after a TCK reset %0d tck after capture",
          count_before,
          count_after,
          phases[k]
          ));
    if (count_after != count_before && count_after != count_before + 1) begin
      u_apb.read(RegTapSeedCount, apb_count, slverr);
      $display("tap reset: APB reads TAP_SEED_COUNT %0d", apb_count);
      count_after = apb_count;
    end
    if (count_after == count_before) begin
      u_tap.send_seed(cfg.seeds[k], status);
      u_tap.seed_status(status);
      check(status[52:32] == count_before + 1, "resent seed not counted");
    end
  end
  u_apb.read_expect(RegSeedFifo, 32'd7);
  u_apb.read_expect(RegTapSeedCount, 32'd7);
  run_hold_compare(cfg, "seeds after TCK resets", sigs);
endtask

task automatic test_start_collision();
  run_cfg_t cfg;
  signature_t sigs[$];
  logic [63:0] status;
  logic [31:0] rdata;
  logic [1:0] result;
  logic slverr;
  longint unsigned cycles;
  int unsigned apb_wins = 0;
  int unsigned tap_wins = 0;
  bit tap_won_before = 1'b0;

  set_watchdog(4_000_000);
  cfg = base_cfg(8, 40, 8);
  model::predict(cfg, sigs);
  program_config(cfg);
  program_tables(cfg);
  write_goldens(sigs);

  // Sweep the APB START across the arrival of the TAP START
  for (int unsigned offset = 0; offset <= 16; offset++) begin
    prepare_models(cfg);
    fork
      begin
        u_tap.send_access(1'b1, RegCtrl, CtrlStart, status);
        for (int unsigned poll = 0; poll < 8; poll++) begin
          u_tap.access_status(status);
          if (!status[32]) break;
        end
        result = status[34:33];
      end
      begin
        @(posedge tap_update_dr);
        @(posedge tck);
        repeat (offset) @(posedge clk);
        u_apb.idle_max = 0;
        u_apb.write(RegCtrl, CtrlStart, slverr);
        u_apb.idle_max = 2;
      end
    join
    wait_run_end(cycles, 50_000);
    $display("offset %0d: APB pslverr %0d, TAP result %0d", offset, slverr, result);
    check(
        (slverr == 1'b0) != (result == u_tap.ResultDone), $sformatf(
        "offset %0d: APB pslverr %0d and TAP result %0d, expected one START", offset, slverr, result
        ));
    check(slverr || result == u_tap.ResultError, $sformatf(
          "offset %0d: losing TAP START gave result %0d", offset, result));
    if (!slverr) apb_wins++;
    else tap_wins++;
    check(!(tap_won_before && !slverr), $sformatf(
          "offset %0d: APB won after the TAP had won at a smaller offset", offset));
    if (slverr) tap_won_before = 1'b1;
    check_outcome(passed_outcome(cfg, sigs), $sformatf("start pair offset %0d", offset));
  end
  $display("start collision: APB won %0d, TAP won %0d", apb_wins, tap_wins);
  check(apb_wins > 0 && tap_wins > 0, "sweep did not cross the arrival of the TAP START");
endtask
