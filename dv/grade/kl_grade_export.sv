// Fault-grading pattern export

module kl_grade_export;

  import kl_pkg::*;
  import kl_model_pkg::*;

  localparam int unsigned ChainLength = 8;
  localparam int unsigned RandomPatterns = 16384;
  localparam int unsigned MaxTopOff = 32;

  // Check and write one run
  function automatic void export_run(const ref run_cfg_t cfg, input string path);
    if (!cfg_is_legal(cfg)) begin
      $fatal(1, "kl_grade_export: illegal configuration for %s", path);
    end
    if (!export_patterns(cfg, path)) begin
      $fatal(1, "kl_grade_export: cannot write %s", path);
    end
    $display("kl_grade_export: wrote %0d patterns to %s", cfg.pattern_count, path);
  endfunction

  // Size the intervals so that a run never exceeds 64 of them
  function automatic int unsigned interval_for(input int unsigned patterns);
    return (patterns + MaxIntervals - 1) / MaxIntervals;
  endfunction

  initial begin
    run_cfg_t    cfg;
    string       out_dir;
    string       topoff_path;
    prpg_state_t seed0;
    prpg_state_t topoff      [$];
    prpg_state_t value;
    int          fd;

    if (!$value$plusargs("out=%s", out_dir)) begin
      $fatal(1, "kl_grade_export: +out=<dir> is required");
    end
    if (!$value$plusargs("seed0=%h", seed0)) begin
      $fatal(1, "kl_grade_export: +seed0=<hex> is required");
    end

    // Random patterns from seed 0
    cfg = run_cfg_default();
    cfg.chain_len = ChainLength;
    cfg.pattern_count = RandomPatterns;
    cfg.interval_len = interval_for(RandomPatterns);
    cfg.seeds.push_back(seed0);
    export_run(cfg, {out_dir, "/random.txt"});

    // One pattern for each unit seed
    cfg = run_cfg_default();
    cfg.chain_len = ChainLength;
    cfg.pattern_count = PrpgWidth;
    cfg.interval_len = 1;
    cfg.seed_count = PrpgWidth;
    cfg.reseed_start = 1;
    cfg.reseed_period = 1;
    for (int unsigned bit_index = 0; bit_index < PrpgWidth; bit_index++) begin
      cfg.seeds.push_back(prpg_state_t'(1) << bit_index);
    end
    export_run(cfg, {out_dir, "/unit.txt"});

    // Random run followed by the top-off seeds
    if ($value$plusargs("topoff=%s", topoff_path)) begin
      fd = $fopen(topoff_path, "r");
      if (fd == 0) begin
        $fatal(1, "kl_grade_export: cannot open %s", topoff_path);
      end
      while ($fscanf(
          fd, "%h", value
      ) == 1) begin
        topoff.push_back(value);
      end
      $fclose(fd);
      if (topoff.size() == 0 || topoff.size() > MaxTopOff) begin
        $fatal(1, "kl_grade_export: %0d top-off seeds, 1 to %0d allowed", topoff.size(), MaxTopOff);
      end

      cfg = run_cfg_default();
      cfg.chain_len = ChainLength;
      cfg.pattern_count = RandomPatterns + topoff.size();
      cfg.interval_len = interval_for(cfg.pattern_count);
      cfg.seed_count = topoff.size() + 1;
      cfg.reseed_start = RandomPatterns;
      cfg.reseed_period = 1;
      cfg.seeds.push_back(seed0);
      foreach (topoff[k]) cfg.seeds.push_back(topoff[k]);
      export_run(cfg, {out_dir, "/topoff.txt"});
    end

    $finish;
  end

endmodule
