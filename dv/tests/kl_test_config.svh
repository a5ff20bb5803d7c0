// Configuration legality and the seed schedule

// Write START for a refused configuration and check that nothing moves
task automatic do_refused_start(input string label);
  logic [NumChains+10:0] outputs_before;
  logic [31:0] status_before;
  logic [63:0] fail_map_before;
  logic [63:0] last_sig_before;
  logic [31:0] first_fail_before;
  logic [31:0] patterns_before;
  logic [31:0] data;
  logic slverr;

  // Results of the previous run
  u_apb.read(RegStatus, status_before, slverr);
  u_apb.read64(RegFailMapLo, fail_map_before);
  u_apb.read64(RegLastSigLo, last_sig_before);
  u_apb.read(RegFirstFail, first_fail_before, slverr);
  u_apb.read(RegPatternsDone, patterns_before, slverr);
  u_apb.write_check(RegIrqStatus, 32'h7);

  // START and watch the outputs
  outputs_before = run_outputs();
  fork
    u_apb.write_check(RegCtrl, CtrlStart);
    begin
      repeat (80) begin
        @(posedge clk);
        if (run_outputs() !== outputs_before) begin
          check(1'b0, $sformatf("%s: an output moved after a refused START", label));
          break;
        end
      end
    end
  join

  // Only CFG_ERR and the error interrupt change
  u_apb.read(RegStatus, data, slverr);
  check(data === ((status_before & ~bit_of(StCfgErr)) | bit_of(StCfgErr)), $sformatf(
        "%s: STATUS 0x%08h after refused START, before 0x%08h", label, data, status_before));
  u_apb.read_expect(RegIrqStatus, IrqError);
  check(irq, $sformatf("%s: irq_o low after a refused START", label));
  u_apb.read_expect(RegFailMapLo, fail_map_before[31:0]);
  u_apb.read_expect(RegFailMapHi, fail_map_before[63:32]);
  u_apb.read_expect(RegLastSigLo, last_sig_before[31:0]);
  u_apb.read_expect(RegLastSigHi, last_sig_before[63:32]);
  u_apb.read_expect(RegFirstFail, first_fail_before);
  u_apb.read_expect(RegPatternsDone, patterns_before);
  u_apb.write_check(RegIrqStatus, 32'h7);
endtask

task automatic test_illegal_config();
  run_cfg_t good;
  run_cfg_t bad;
  signature_t sigs[$];
  string label;

  set_watchdog(800_000);

  // A passing run leaves results to keep
  good = base_cfg(8, 16, 4);
  run_hold_compare(good, "reference run", sigs);

  for (int unsigned rule = 0; rule < 18; rule++) begin
    bad = good;
    case (rule)
      0: begin
        bad.chain_len = 0;
        label = "L = 0";
      end
      1: begin
        bad.chain_len = 513;
        label = "L = 513";
      end
      2: begin
        bad.pattern_count = 0;
        label = "P = 0";
      end
      3: begin
        bad.pattern_count = (1 << 20) + 1;
        bad.interval_len = 1 << 20;
        label = "P = 2^20 + 1";
      end
      4: begin
        bad.interval_len = 0;
        label = "I = 0";
      end
      5: begin
        bad.pattern_count = 65;
        bad.interval_len = 1;
        label = "P > 64 I";
      end
      6: begin
        bad.seed_count = 0;
        label = "N = 0";
      end
      7: begin
        bad.seed_count = 65;
        bad.reseed_start = 1;
        label = "N = 65 from the table";
      end
      8: begin
        bad.seed_count = (1 << 20) + 1;
        bad.reseed_start = 1;
        bad.seed_source = SeedTap;
        label = "N = 2^20 + 1 from the TAP";
      end
      9: begin
        bad.reseed_period = 0;
        label = "RP = 0";
      end
      10: begin
        bad.seed_count = 2;
        bad.reseed_start = 0;
        label = "RS = 0 with N = 2";
      end
      11: begin
        bad.mask_ranges = 0;
        label = "R = 0";
      end
      12: begin
        bad.mask_ranges = 17;
        label = "R = 17";
      end
      13: begin
        bad.shift_rate = RateIllegal;
        label = "SHIFT_RATE = 3";
      end
      14: begin
        bad.se_settle = 0;
        label = "SE_SETTLE = 0";
      end
      default: label = "timeout";
    endcase
    cc_timeout = rule == 15 ? 0 : 256;
    quiesce_timeout = rule == 16 ? 0 : 4096;
    reset_timeout = rule == 17 ? 0 : 4096;
    if (rule == 15) label = "CC_TIMEOUT = 0";
    if (rule == 16) label = "QUIESCE_TIMEOUT = 0";
    if (rule == 17) label = "RESET_TIMEOUT = 0";
    $display("illegal config: %s", label);
    program_config(bad, 1'b0);
    refused_start(label);
  end
  cc_timeout = 256;
  quiesce_timeout = 4096;
  reset_timeout = 4096;

  // A legal START clears CFG_ERR
  run_hold_compare(good, "legal after refused", sigs);
endtask

task automatic test_seed_schedule();
  run_cfg_t   cfg;
  signature_t sigs[$];

  set_watchdog(600_000);

  // RS 0 with 33 seeds is refused
  cfg = base_cfg(4, 32, 1);
  for (int unsigned k = 1; k < 33; k++) cfg.seeds.push_back({$urandom, $urandom});
  cfg.seed_count = 33;
  cfg.reseed_start = 0;
  cfg.reseed_period = 1;
  program_config(cfg);
  program_tables(cfg);
  refused_start("RS = 0 with N = 33");

  // Every pattern after the first has its own seed, the last due seed is never taken
  cfg.reseed_start = 1;
  run_hold_compare(cfg, "P 32 RS 1 RP 1 N 33", sigs);

  // A reseed on the last pattern of an interval and seeds due past P
  cfg = base_cfg(6, 20, 5);
  for (int unsigned k = 1; k < 8; k++) cfg.seeds.push_back({$urandom, $urandom});
  cfg.seed_count = 8;
  cfg.reseed_start = 4;
  cfg.reseed_period = 5;
  run_hold_compare(cfg, "reseed at interval ends", sigs);
endtask
