// Registers, masking and diagnosis

task automatic test_registers();
  run_cfg_t cfg;
  signature_t sigs[$];
  logic [31:0] data;
  logic slverr;
  longint unsigned cycles;
  logic [11:0] unmapped[6] = '{12'h068, 12'h0FC, 12'h100, 12'h600, 12'h7FC, 12'h1FC};
  logic [11:0] read_only[6] = '{
      RegId,
      RegStatus,
      RegFailMapLo,
      RegLastSigHi,
      RegPatternsDone,
      RegSeedFifo
  };

  set_watchdog(400_000);

  // Unmapped addresses and read-only registers
  foreach (unmapped[i]) begin
    u_apb.read_expect(unmapped[i], 32'h0, '1, 1'b1);
    u_apb.write_check(unmapped[i], 32'hFFFF_FFFF, 1'b1);
  end
  foreach (read_only[i]) begin
    u_apb.write_check(read_only[i], 32'h5A5A_5A5A, 1'b1);
  end
  u_apb.read_expect(RegId, BlockId);
  u_apb.read_expect(RegStatus, 32'h0);

  // Reserved bits, byte strobes and empty strobes
  u_apb.write_check(RegMode, 32'hFFFF_FFFF);
  u_apb.read_expect(RegMode, 32'h31F);
  u_apb.write_check(RegMode, 32'h0000_0000, 1'b0, 4'b0000);
  u_apb.read_expect(RegMode, 32'h31F);
  u_apb.write_check(RegMode, 32'h0000_0000, 1'b0, 4'b0001);
  u_apb.read_expect(RegMode, 32'h300);
  u_apb.write_check(RegChainLen, 32'h0000_0155, 1'b0, 4'b0010);
  u_apb.read_expect(RegChainLen, 32'h101);
  u_apb.write_check(RegPatternCount, 32'h00AB_CDEF, 1'b0, 4'b0100);
  u_apb.read_expect(RegPatternCount, 32'h000B_0001);
  u_apb.write_check(RegHoldoff, 32'hFFFF_FF21);
  u_apb.read_expect(RegHoldoff, 32'h21);

  // CTRL reads 0, ABORT alone while idle does nothing
  u_apb.read_expect(RegCtrl, 32'h0);
  u_apb.write_check(RegCtrl, CtrlAbort);
  u_apb.read_expect(RegStatus, 32'h0);

  // START and ABORT together while idle start nothing
  cfg = base_cfg(16, 40, 8);
  model::predict(cfg, sigs);
  program_config(cfg);
  program_tables(cfg);
  write_goldens(sigs);
  u_apb.write_check(RegCtrl, CtrlStart | CtrlAbort, 1'b1);
  repeat (20) @(posedge clk);
  check(!quiesce_req, "START with ABORT while idle raised quiesce_req");
  u_apb.read_expect(RegStatus, 32'h0);

  // Byte strobes on a table word
  u_apb.write_check(WinGoldenBase + 12'h1F8, 32'h1122_3344);
  u_apb.write_check(WinGoldenBase + 12'h1F8, 32'hAA00_0000, 1'b0, 4'b1000);
  u_apb.read_expect(WinGoldenBase + 12'h1F8, 32'hAA22_3344);

  // Locked while busy
  start_run(cfg);
  u_apb.read_expect(RegStatus, bit_of(StBusy), bit_of(StBusy));
  u_apb.write_check(RegChainLen, 32'd5, 1'b1);
  u_apb.write_check(RegMode, 32'h101, 1'b1);
  u_apb.write_check(RegHoldoff, 32'd3, 1'b1);
  u_apb.write_check(RegCcTimeout, 32'd3, 1'b1);
  u_apb.write_check(WinGoldenBase, 32'd0, 1'b1);
  u_apb.read_expect(WinSeedBase, 32'd0, '0, 1'b1);
  u_apb.read_expect(WinMaskBase + 12'h400, 32'd0, '1, 1'b1);
  u_apb.write_check(RegCtrl, CtrlStart, 1'b1);
  u_apb.read_expect(RegChainLen, 32'd16);

  // Interrupt registers stay writable
  u_apb.write_check(RegIrqEnable, 32'h1);
  u_apb.write_check(RegIrqEnable, 32'h7);
  u_apb.write_check(RegIrqStatus, 32'h7);
  wait_run_end(cycles, 100_000);
  check_outcome(passed_outcome(cfg, sigs), "registers");
  check_scoreboard(cfg, sigs, "registers");

  // PHASE reads idle and the run results stay readable
  u_apb.read_expect(RegStatus, 32'h0, 32'h3_0000);
  u_apb.read_expect(RegChainLen, 32'd16);
endtask

task automatic test_mask_ranges();
  run_cfg_t cfg;
  signature_t sigs[$];
  int unsigned range;

  set_watchdog(800_000);

  // One pattern per range, a reseed before every pattern
  cfg = base_cfg(1, 20, 2);
  for (int unsigned k = 1; k < 20; k++) cfg.seeds.push_back({$urandom, $urandom});
  cfg.seed_count = 20;
  cfg.reseed_start = 1;
  cfg.reseed_period = 1;
  cfg.mask_ranges = 16;
  for (int unsigned s = 0; s < MaskSets; s++) cfg.mask_sets[s] = random_chains(3);
  for (int unsigned d = 0; d < MaskRanges; d++) begin
    cfg.range_first[d] = d == 0 ? 9 : d;
    cfg.range_set[d]   = (d * 7 + 3) % MaskSets;
  end

  // Errors on masked chains must not reach the signature
  u_ring.set_length(1);
  for (int unsigned p = 0; p < cfg.pattern_count; p++) begin
    u_ring.inject_error(p, 0, model::mask_of(cfg, p));
  end
  run_hold_compare(cfg, "one pattern per range", sigs);
  check(u_ring.errors_applied == cfg.pattern_count, $sformatf(
        "%0d masked errors applied, expected %0d", u_ring.errors_applied, cfg.pattern_count));
  u_ring.clear_errors();

  // A descriptor that does not increase ends the list
  cfg = base_cfg(5, 40, 5);
  cfg.mask_ranges = 6;
  for (int unsigned s = 0; s < MaskSets; s++) cfg.mask_sets[s] = random_chains(2);
  cfg.range_first[0] = 0;
  cfg.range_first[1] = 6;
  cfg.range_first[2] = 13;
  cfg.range_first[3] = 13;
  cfg.range_first[4] = 30;
  cfg.range_first[5] = 35;
  for (int unsigned d = 0; d < MaskRanges; d++) cfg.range_set[d] = 15 - d;
  range = model::range_of(cfg, 39);
  check(range == 2, $sformatf("model range of pattern 39 is %0d", range));
  run_hold_compare(cfg, "stalled descriptor list", sigs);
endtask

task automatic test_all_masked();
  run_cfg_t   cfg;
  signature_t sigs[$];

  set_watchdog(400_000);
  cfg = base_cfg(12, 24, 6);
  cfg.mask_sets[0] = '1;
  u_ring.set_length(12);
  for (int unsigned p = 0; p < cfg.pattern_count; p += 5) begin
    u_ring.inject_error(p, p % 12, '1);
  end
  run_hold_compare(cfg, "all chains masked", sigs);
  foreach (sigs[i]) begin
    check(sigs[i] == '0, $sformatf("model signature %0d not zero with every chain masked", i));
  end
endtask

task automatic test_miscompare();
  run_cfg_t cfg;
  signature_t sigs[$];
  outcome_t outcome;
  longint unsigned cycles;
  longint unsigned irq_cycle;
  logic [NumChains-1:0] two_chains;
  logic [NumChains-1:0] odd_chains;

  set_watchdog(400_000);
  cfg = base_cfg(8, 32, 4);
  model::predict(cfg, sigs);
  program_config(cfg);
  program_tables(cfg);
  write_goldens(sigs);

  // Plant one, two and an odd number of chain errors in intervals 2, 5 and 7
  u_ring.set_length(8);
  two_chains = '0;
  two_chains[17] = 1'b1;
  two_chains[391] = 1'b1;
  odd_chains = random_chains(4);
  if (^odd_chains == 1'b0) odd_chains[0] = ~odd_chains[0];
  u_ring.inject_error(9, 3, 400'b1 << 123);
  u_ring.inject_error(21, 0, two_chains);
  u_ring.inject_error(31, 7, odd_chains);

  // Only the fail interrupt enabled while the run is on
  u_apb.write_check(RegIrqEnable, IrqFail);
  prepare_models(cfg);
  u_apb.write_check(RegCtrl, CtrlStart);
  irq_cycle = 0;
  while (!bist_done) begin
    @(posedge clk);
    if (irq && irq_cycle == 0) irq_cycle = cycle;
  end
  check(irq_cycle != 0, "fail interrupt did not rise before the run ended");
  check(u_ring.errors_applied == 3, $sformatf("%0d planted errors applied", u_ring.errors_applied));
  u_apb.write_check(RegIrqEnable, 32'h7);

  outcome.status = bit_of(StDone) | bit_of(StFail);
  outcome.irq_status = IrqDone | IrqFail;
  outcome.fail_map = (64'h1 << 2) | (64'h1 << 5) | (64'h1 << 7);
  outcome.first_fail = 32'h8000_0002;
  outcome.check_last_sig = 1'b1;
  outcome.last_sig = u_sb.predicted_signature(7);
  outcome.check_patterns = 1'b1;
  outcome.patterns_done = cfg.pattern_count;
  check_outcome(outcome, "miscompare");
  for (int unsigned i = 0; i < sigs.size(); i++) begin
    bit planted = i == 2 || i == 5 || i == 7;
    check((u_sb.predicted_signature(i) !== sigs[i]) == planted, $sformatf(
          "interval %0d: observed signature %s the model", i, planted ? "equals" : "differs from"));
  end
  check(u_sb.error_count() == 0, "scoreboard errors in the miscompare run");
  u_ring.clear_errors();

  // A clean run clears the diagnosis
  run_hold_compare(cfg, "clean after miscompare", sigs);
endtask

task automatic test_dump_compare();
  run_cfg_t cfg;
  signature_t sigs[$];
  signature_t dumped[$];
  logic [63:0] value;
  outcome_t outcome;
  longint unsigned cycles;

  set_watchdog(600_000);
  cfg = base_cfg(24, 70, 2);
  cfg.capture_mode = CaptureLoc;
  cfg.shift_rate = RateHalf;
  cfg.seed_count = 5;
  cfg.reseed_start = 2;
  cfg.reseed_period = 16;
  for (int unsigned k = 1; k < 5; k++) cfg.seeds.push_back({$urandom, $urandom});
  cfg.mask_ranges = 2;
  cfg.mask_sets[1] = random_chains(3);
  cfg.range_first[1] = 33;
  cfg.range_set[1] = 1;
  model::predict(cfg, sigs);

  // Dump over a junk table
  cfg.diag_mode = DiagDump;
  program_config(cfg);
  program_tables(cfg);
  foreach (sigs[i]) u_apb.write64(WinGoldenBase + 12'(8 * i), ~sigs[i]);
  start_run(cfg);
  wait_run_end(cycles, 200_000);
  check_outcome(passed_outcome(cfg, sigs), "dump");
  check_scoreboard(cfg, sigs, "dump");
  foreach (sigs[i]) begin
    read_golden(i, value);
    check(value === sigs[i], $sformatf("dumped golden %0d 0x%016h, model 0x%016h", i, value, sigs[i]
          ));
  end

  // Compare against the dump
  cfg.diag_mode = DiagCompare;
  program_config(cfg);
  start_run(cfg);
  wait_run_end(cycles, 200_000);
  check_outcome(passed_outcome(cfg, sigs), "compare");
  check_scoreboard(cfg, sigs, "compare");
endtask

task automatic test_loc_sample();
  test_sample_modes(RateFull, CaptureLoc);
endtask

// Linearity: errors planted in the unload add their own signature to each interval
task automatic test_linearity();
  run_cfg_t cfg;
  signature_t sigs[$];
  signature_t error_sigs[$];
  int unsigned patterns[$];
  int unsigned edges[$];
  chain_vec_t vectors[$];
  logic [63:0] value;
  longint unsigned cycles;
  int unsigned pattern;
  int unsigned edge_index;
  bit taken;

  set_watchdog(2_000_000);
  cfg = base_cfg(8, 48, 6);
  cfg.diag_mode = DiagDump;
  model::predict(cfg, sigs);
  program_config(cfg);
  program_tables(cfg);
  u_ring.set_length(8);

  // Plant random error vectors on distinct unload edges
  while (patterns.size() < 24) begin
    pattern = $urandom_range(cfg.pattern_count - 1, 0);
    edge_index = $urandom_range(cfg.chain_len - 1, 0);
    taken = 1'b0;
    for (int unsigned n = 0; n < patterns.size(); n++) begin
      if (patterns[n] == pattern && edges[n] == edge_index) taken = 1'b1;
    end
    if (!taken) begin
      patterns.push_back(pattern);
      edges.push_back(edge_index);
      vectors.push_back(random_chains(1 + $urandom_range(40, 0)));
      u_ring.inject_error(pattern, edge_index, vectors[$]);
    end
  end
  model::error_signatures(cfg, patterns, edges, vectors, error_sigs);
  $display("linearity: %0d errors planted over %0d intervals", patterns.size(), sigs.size());

  // Dump the faulty signatures and compare each with the sum of the two
  prepare_models(cfg);
  u_apb.write_check(RegCtrl, CtrlStart);
  wait_run_end(cycles, 200_000);
  check(u_ring.errors_applied == patterns.size(), $sformatf(
        "%0d of %0d planted errors applied", u_ring.errors_applied, patterns.size()));
  for (int unsigned i = 0; i < sigs.size(); i++) begin
    read_golden(i, value);
    check(value == (sigs[i] ^ error_sigs[i]), $sformatf(
          "interval %0d: faulty signature %016h, fault-free %016h xor error stream %016h",
          i, value, sigs[i], error_sigs[i]));
    check(error_sigs[i] != '0 || value == sigs[i], $sformatf(
          "interval %0d: signature moved without an error", i));
  end
  u_ring.clear_errors();
endtask
