// Sample circuit runs with masking

// Masks act inside the block, so the response check still sees every chain
task automatic test_sample_masked();
  run_cfg_t cfg;
  logic [63:0] value;
  int unsigned intervals;

  set_watchdog(2_000_000);
  use_sample = 1'b1;

  // Configure 96 pulse-pair patterns at half rate with three seeds
  cfg = base_cfg(8, 96, 8);
  cfg.shift_rate = RateHalf;
  cfg.capture_mode = CaptureLoc;
  cfg.se_settle = 1;
  cfg.seed_count = 3;
  cfg.reseed_start = 40;
  cfg.reseed_period = 40;
  for (int unsigned k = 1; k < 3; k++) cfg.seeds.push_back({$urandom, $urandom});

  // Mask a quarter of the chains, then all of them, then half
  cfg.mask_ranges = 3;
  cfg.mask_sets[0] = random_chains(4);
  cfg.mask_sets[5] = '1;
  cfg.mask_sets[9] = random_chains(2);
  cfg.range_first[1] = 30;
  cfg.range_first[2] = 60;
  cfg.range_set[0] = 0;
  cfg.range_set[1] = 5;
  cfg.range_set[2] = 9;
  intervals = model::intervals(cfg);

  // Dump the signatures and check them against the scoreboard
  cfg.diag_mode = DiagDump;
  program_config(cfg);
  program_tables(cfg);
  sample_run(cfg, "masked dump");
  for (int unsigned i = 0; i < intervals; i++) begin
    read_golden(i, value);
    check(value === u_sb.predicted_signature(i), $sformatf(
          "masked dump: golden %0d 0x%016h, scoreboard 0x%016h", i, value,
          u_sb.predicted_signature(i)));
  end

  // Compare against the dumped table
  cfg.diag_mode = DiagCompare;
  program_config(cfg);
  sample_run(cfg, "masked compare");
endtask
