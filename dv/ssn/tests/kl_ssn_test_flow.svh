// Deterministic runs of every instance programmed over the network

// MODE word of a run configuration
function automatic logic [31:0] lbist_mode(input run_cfg_t cfg);
  logic [31:0] word = '0;
  word[1:0] = cfg.shift_rate;
  word[2]   = cfg.capture_mode;
  word[3]   = cfg.seed_source;
  word[4]   = cfg.diag_mode;
  word[9:8] = cfg.se_settle[1:0];
  return word;
endfunction

// Deterministic dump-mode configuration of one instance
function automatic run_cfg_t deterministic_cfg(input int unsigned index);
  run_cfg_t cfg = run_cfg_default();
  cfg.chain_len = 4 + index;
  cfg.pattern_count = 12 + 2 * (index % 3);
  cfg.interval_len = 4;
  cfg.seed_source = SeedTap;
  cfg.diag_mode = DiagDump;
  cfg.capture_mode = index < 4 ? CaptureStuck : CaptureLoc;
  cfg.shift_rate = RateFull;
  cfg.se_settle = 1;
  cfg.seed_count = 4;
  cfg.reseed_start = 3;
  cfg.reseed_period = 3;
  for (int unsigned s = 0; s < cfg.seed_count; s++) cfg.seeds.push_back({$urandom, $urandom});
  for (int unsigned c = 0; c < NumChains; c++) cfg.mask_sets[0][c] = $urandom_range(7, 0) == 0;
  cfg.mask_ranges = 1;
  return cfg;
endfunction

// Word b of mask set 0, 8 words from macro word 0 and 5 from macro word 1
function automatic logic [31:0] mask_word(input run_cfg_t cfg, input int unsigned b);
  logic [511:0] words = '0;
  words[255:0]   = cfg.mask_sets[0][255:0];
  words[399:256] = cfg.mask_sets[0][399:256];
  return b < 8 ? words[32*b+:32] : words[256+32*(b-8)+:32];
endfunction

function automatic logic [11:0] mask_address(input int unsigned b);
  return b < 8 ? WinMaskBase + 12'(4 * b) : WinMaskBase + 12'(32 + 4 * (b - 8));
endfunction

task automatic test_deterministic_all();
  run_cfg_t cfg[NumInst];
  signature_t sigs[NumInst][$];
  int unsigned status_id[NumInst];
  bit done[NumInst];
  int unsigned done_count = 0;
  int unsigned rounds = 0;
  int unsigned preloaded = 2;
  longint unsigned start;
  logic [31:0] value;
  answer_t answer;

  set_watchdog(400_000);
  power_on();

  // One configuration per instance, with its own chain length and seeds
  for (int unsigned k = 0; k < NumInst; k++) begin
    cfg[k] = deterministic_cfg(k);
    lbist_model::predict(cfg[k], sigs[k]);
    chain_len[k] = cfg[k].chain_len;
    $display("deterministic_all: instance %0d L %0d P %0d I %0d N %0d RS %0d RP %0d, %0d intervals",
             k, cfg[k].chain_len, cfg[k].pattern_count, cfg[k].interval_len, cfg[k].seed_count,
             cfg[k].reseed_start, cfg[k].reseed_period, sigs[k].size());
  end

  // Shared registers by group, both groups in turn
  start = cycle;
  for (int unsigned r = 0; r < 8; r++) begin
    for (int unsigned g = 0; g < 2; g++) begin
      run_cfg_t first = cfg[4*g];
      logic [11:0] address[8] = '{
          RegMode,
          RegIntervalLen,
          RegReseedStart,
          RegReseedPeriod,
          RegSeedCount,
          RegMaskRanges,
          RegIrqEnable,
          WinMaskBase + 12'h400
      };
      logic [31:0] value[8] = '{
          lbist_mode(first),
          first.interval_len,
          first.reseed_start,
          first.reseed_period,
          first.seed_count,
          first.mask_ranges,
          32'h7,
          32'h0
      };
      void'(send(write_slot(AddrGroupBase + 4'(g), address[r], value[r]), $sformatf(
                 "write 0x%03h of group %0d", address[r], g)));
    end
  end

  // Registers of each instance, interleaved over the nodes so that no node
  // holds up the others
  for (int unsigned k = 0; k < NumInst; k++) void'(lbist_write(k, RegChainLen, cfg[k].chain_len));
  for (int unsigned k = 0; k < NumInst; k++) begin
    void'(lbist_write(k, RegPatternCount, cfg[k].pattern_count));
  end
  for (int unsigned b = 0; b < 13; b++) begin
    for (int unsigned k = 0; k < NumInst; k++) begin
      void'(lbist_write(k, mask_address(b), mask_word(cfg[k], b)));
    end
  end
  for (int unsigned k = 0; k < NumInst; k++) begin
    void'(lbist_read(k, RegMode, lbist_mode(cfg[k])));
    void'(lbist_read(k, RegChainLen, cfg[k].chain_len));
    void'(lbist_read(k, RegPatternCount, cfg[k].pattern_count));
    void'(lbist_read(k, RegSeedCount, cfg[k].seed_count));
  end
  wait_quiet("configuration", 60_000);
  $display("deterministic_all: configured over the network in %0d tck cycles", cycle - start);
  $display("MEASURE ssn_configure_tck %0d", cycle - start);

  // Preload the first seeds, interleaved over the nodes
  start = cycle;
  for (int unsigned s = 0; s < preloaded; s++) begin
    for (int unsigned k = 0; k < NumInst; k++) begin
      void'(send(seed_slot(4'(k), 16'(256 * k + s), cfg[k].seeds[s]), $sformatf(
                 "seed %0d of node %0d", s, k)));
    end
  end
  for (int unsigned k = 0; k < NumInst; k++) begin
    void'(lbist_read(k, RegTapSeedCount, preloaded));
    void'(lbist_read(k, RegSeedFifo, preloaded));
  end
  wait_quiet("preloaded seeds");
  $display("deterministic_all: %0d seeds preloaded into every instance in %0d tck cycles",
           preloaded, cycle - start);

  // START every instance, then stream the rest of the seeds
  start = cycle;
  for (int unsigned k = 0; k < NumInst; k++) void'(lbist_write(k, RegCtrl, LbistCtrlStart));
  for (int unsigned s = preloaded; s < cfg[0].seed_count; s++) begin
    for (int unsigned k = 0; k < NumInst; k++) begin
      void'(send(seed_slot(4'(k), 16'(256 * k + s), cfg[k].seeds[s]), $sformatf(
                 "seed %0d of node %0d", s, k)));
    end
  end

  // Poll STATUS until every run is done
  foreach (done[k]) done[k] = 1'b0;
  while (done_count < NumInst && rounds < 100) begin
    for (int unsigned k = 0; k < NumInst; k++) begin
      if (!done[k]) status_id[k] = lbist_read(k, RegStatus, 32'h0, 32'h0);
    end
    wait_quiet("STATUS poll");
    for (int unsigned k = 0; k < NumInst; k++) begin
      if (done[k]) continue;
      value = result_data(status_id[k]);
      check(!value[LbistStSeedOverrun], $sformatf("instance %0d STATUS 0x%08h shows SEED_OVERRUN",
                                                  k, value));
      if (value[LbistStDone]) begin
        done[k] = 1'b1;
        done_count++;
        check(value == LbistStatusPassed, $sformatf(
              "instance %0d STATUS 0x%08h at the end, expected 0x%08h", k, value,
              LbistStatusPassed));
        $display("deterministic_all: instance %0d done after %0d tck cycles, STATUS 0x%08h", k,
                 cycle - start, value);
      end
    end
    rounds++;
    if (done_count < NumInst) repeat (64) @(posedge tck);
  end
  check(done_count == NumInst, $sformatf("only %0d of %0d runs ended after %0d STATUS polls",
                                         done_count, NumInst, rounds));
  $display("MEASURE ssn_start_to_done_tck %0d", cycle - start);

  // Collect every interval signature and compare with the model
  start = cycle;
  for (int unsigned k = 0; k < NumInst; k++) begin
    answer = answer_ok();
    answer.signatures = sigs[k];
    answer.check_signatures = 1'b1;
    void'(send(collect_slot(4'(k), 0, sigs[k].size()), $sformatf("signatures of node %0d", k),
               answer));
  end
  wait_quiet("COLLECT", 40_000);
  $display("deterministic_all: %0d signatures collected in %0d tck cycles", ssn.responses,
           cycle - start);
  $display("MEASURE ssn_collect_tck %0d", cycle - start);

  // Run results and seed counts
  for (int unsigned k = 0; k < NumInst; k++) begin
    signature_t last = sigs[k][sigs[k].size()-1];
    void'(lbist_read(k, RegLastSigLo, last[31:0]));
    void'(lbist_read(k, RegLastSigHi, last[63:32]));
    void'(lbist_read(k, RegPatternsDone, cfg[k].pattern_count));
    void'(lbist_read(k, RegTapSeedCount, cfg[k].seed_count - preloaded));
    void'(lbist_read(k, RegSeedFifo, 32'd0));
  end
  wait_quiet("run results");
  for (int unsigned k = 0; k < NumInst; k++) begin
    check(bist_done[k] && !bist_fail[k] && irq[k], $sformatf(
          "instance %0d: bist_done %b bist_fail %b irq %b at the end", k, bist_done[k],
          bist_fail[k], irq[k]));
  end
  check_err("deterministic_all");

  // Seed timing seen at the instance ports
  begin
    longint unsigned period = 0;
    longint unsigned turnaround = 0;
    for (int unsigned k = 0; k < NumInst; k++) begin
      check(seed_updates[k] == cfg[k].seed_count, $sformatf(
            "instance %0d saw %0d seed updates, expected %0d", k, seed_updates[k],
            cfg[k].seed_count));
      if (period == 0 || (seed_period_min[k] != 0 && seed_period_min[k] < period)) begin
        period = seed_period_min[k];
      end
      if (seed_turnaround_max[k] > turnaround) turnaround = seed_turnaround_max[k];
    end
    $display("MEASURE ssn_seed_transfer_period_min_tck %0d", period);
    $display("MEASURE ssn_seed_turnaround_max_tck %0d", turnaround);
  end
endtask
