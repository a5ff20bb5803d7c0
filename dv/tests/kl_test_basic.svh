// Basic runs on ring chains and the sample circuit

task automatic test_smoke();
  run_cfg_t cfg;
  signature_t sigs[$];
  logic [63:0] value;

  set_watchdog(400_000);
  u_apb.read_expect(RegId, BlockId);

  // Configure L 8, P 16, I 4 with three table seeds
  cfg = base_cfg(8, 16, 4);
  cfg.seed_count = 3;
  cfg.reseed_start = 4;
  cfg.reseed_period = 5;
  cfg.seeds.push_back({$urandom, $urandom});
  cfg.seeds.push_back({$urandom, $urandom});
  model::predict(cfg, sigs);

  // Program with table read-back
  program_config(cfg);
  program_tables(cfg, 1'b1);
  write_goldens(sigs);
  for (int unsigned i = 0; i < sigs.size(); i++) begin
    read_golden(i, value);
    check(value === sigs[i], $sformatf("golden %0d read back 0x%016h", i, value));
  end

  // Run and check
  start_run(cfg);
  u_apb.read_expect(RegStatus, bit_of(StBusy), bit_of(StBusy));
  begin
    longint unsigned cycles;
    wait_run_end(cycles, 100_000);
    $display("smoke: run ended after %0d cycles", cycles);
  end
  check_outcome(passed_outcome(cfg, sigs), "smoke");
  check_scoreboard(cfg, sigs, "smoke");

  // Keep the symbol streams for the independent check
  u_sb.write_streams({streams_dir, "/", test_name, ".streams"});
  $display("smoke: streams written to %s/%s.streams", streams_dir, test_name);
endtask

// Sample circuit run checked against the scoreboard
task automatic do_sample_run(input run_cfg_t cfg, input string label);
  longint unsigned cycles;
  int unsigned intervals = model::intervals(cfg);
  outcome_t outcome;
  start_run(cfg);
  wait_run_end(cycles, 64 * longint'(model::shifts(cfg)) + 20000);
  $display("%s: run ended after %0d cycles", label, cycles);
  check(u_sb.error_count() == 0, $sformatf("%s: scoreboard errors", label));
  check(u_sb.intervals_done() == intervals, $sformatf(
        "%s: %0d intervals, expected %0d", label, u_sb.intervals_done(), intervals));
  check(u_response.responses_checked() == cfg.pattern_count, $sformatf(
        "%s: %0d responses compared with the sample model, expected %0d", label,
        u_response.responses_checked(), cfg.pattern_count));
  outcome.status = StatusPassed;
  outcome.irq_status = IrqDone;
  outcome.fail_map = '0;
  outcome.first_fail = '0;
  outcome.check_last_sig = 1'b1;
  outcome.last_sig = u_sb.predicted_signature(intervals - 1);
  outcome.check_patterns = 1'b1;
  outcome.patterns_done = cfg.pattern_count;
  do_check_outcome(outcome, label);
endtask

task automatic test_stuck_at(input rate_e rate);
  test_sample_modes(rate, CaptureStuck);
endtask

task automatic test_sample_modes(input rate_e rate, input capture_e capture);
  run_cfg_t cfg;
  logic [63:0] value;
  signature_t dumped[$];
  int unsigned intervals;

  set_watchdog(2_000_000);
  use_sample = 1'b1;

  // Configure 256 patterns of 8 shifts in 16 intervals
  cfg = base_cfg(8, 256, 16);
  cfg.shift_rate = rate;
  cfg.capture_mode = capture;
  cfg.se_settle = 2;
  cfg.seed_count = 4;
  cfg.reseed_start = 64;
  cfg.reseed_period = 64;
  for (int unsigned k = 1; k < 4; k++) cfg.seeds.push_back({$urandom, $urandom});
  cfg.mask_sets[0] = '0;
  intervals = model::intervals(cfg);

  // Dump into a golden table filled with junk
  cfg.diag_mode = DiagDump;
  program_config(cfg);
  program_tables(cfg);
  for (int unsigned i = 0; i < intervals; i++) begin
    u_apb.write64(WinGoldenBase + 12'(8 * i), {$urandom, $urandom});
  end
  sample_run(cfg, "dump");

  // Compare the dumped table with the scoreboard
  for (int unsigned i = 0; i < intervals; i++) begin
    read_golden(i, value);
    dumped.push_back(value);
    check(value === u_sb.predicted_signature(i), $sformatf(
          "dumped golden %0d 0x%016h, scoreboard 0x%016h", i, value, u_sb.predicted_signature(i)));
  end

  // Compare run on the dumped table
  cfg.diag_mode = DiagCompare;
  program_config(cfg);
  sample_run(cfg, "compare");
  for (int unsigned i = 0; i < intervals; i++) begin
    check(u_sb.predicted_signature(i) === dumped[i], $sformatf(
          "compare run signature %0d differs from the dump", i));
  end
endtask

task automatic test_chain_len(input int unsigned chain_len);
  run_cfg_t   cfg;
  signature_t sigs[$];

  set_watchdog(1_500_000);

  // Full rate, single capture
  cfg = base_cfg(chain_len, chain_len == 1 ? 128 : 8, chain_len == 1 ? 2 : 2);
  cfg.seed_count = 2;
  cfg.reseed_start = 3;
  cfg.seeds.push_back({$urandom, $urandom});
  run_hold_compare(cfg, $sformatf("L%0d full", chain_len), sigs);

  // Quarter rate, pulse pairs, longest settle
  cfg.shift_rate = RateQuarter;
  cfg.capture_mode = CaptureLoc;
  cfg.se_settle = 3;
  cfg.pattern_count = chain_len == 1 ? 64 : 5;
  cfg.interval_len = 1;
  run_hold_compare(cfg, $sformatf("L%0d quarter", chain_len), sigs);
endtask

task automatic test_random_configs();
  run_cfg_t cfg;
  signature_t sigs[$];
  int unsigned count = 12;

  void'($value$plusargs("configs=%d", count));
  set_watchdog(longint'(count) * 300_000);
  for (int unsigned n = 0; n < count; n++) begin
    cfg = random_cfg(512, 3000);

    // Vary the handshake latencies
    u_cc.rise_latency = $urandom_range(4, 1);
    u_cc.fall_latency = $urandom_range(3, 1);
    u_part.quiesce_rise_latency = $urandom_range(20, 1);
    u_part.reset_rise_latency = $urandom_range(20, 1);
    u_apb.idle_max = $urandom_range(4, 0);
    run_hold_compare(cfg, $sformatf("config %0d", n), sigs);
  end
endtask

// Top-off seeds of the fault grading, applied from the seed table to the sample circuit
task automatic test_topoff();
  run_cfg_t cfg;
  logic [63:0] value;
  logic [63:0] seed;
  string path;
  int fd;
  int unsigned intervals;

  set_watchdog(1_000_000);
  use_sample = 1'b1;
  if (!$value$plusargs("seeds=%s", path)) begin
    check(1'b0, "topoff: no +seeds file");
    return;
  end
  fd = $fopen(path, "r");
  if (fd == 0) begin
    check(1'b0, {"topoff: cannot open ", path});
    return;
  end

  // Seed 0 first, then one pattern for each top-off seed
  cfg = base_cfg(8, 1, 1);
  cfg.seeds.delete();
  if (!$value$plusargs("seed0=%h", seed)) seed = 64'hace1246895bd1357;
  cfg.seeds.push_back(seed);
  while ($fscanf(fd, "%h", seed) == 1) cfg.seeds.push_back(seed);
  $fclose(fd);
  if (cfg.seeds.size() < 2 || cfg.seeds.size() > 33) begin
    check(1'b0, $sformatf("topoff: %0d seeds read, 1 to 32 top-off seeds expected",
                          cfg.seeds.size() - 1));
    return;
  end
  cfg.pattern_count = cfg.seeds.size();
  cfg.seed_count = cfg.seeds.size();
  cfg.reseed_start = 1;
  cfg.reseed_period = 1;
  cfg.mask_sets[0] = '0;
  cfg.diag_mode = DiagDump;
  intervals = model::intervals(cfg);
  $display("topoff: %0d top-off seeds from %s", cfg.seeds.size() - 1, path);

  // Dump one signature per pattern and check each against the scoreboard
  program_config(cfg);
  program_tables(cfg);
  sample_run(cfg, "topoff");
  for (int unsigned i = 0; i < intervals; i++) begin
    read_golden(i, value);
    check(value === u_sb.predicted_signature(i), $sformatf(
          "topoff: dumped signature %0d 0x%016h, scoreboard 0x%016h", i, value,
          u_sb.predicted_signature(i)));
  end
  $display("MEASURE topoff_seeds_applied %0d", cfg.seeds.size() - 1);
endtask
