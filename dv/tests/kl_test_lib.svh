// Shared test steps

// STATUS bits
localparam int unsigned StBusy = 0;
localparam int unsigned StDone = 1;
localparam int unsigned StPass = 2;
localparam int unsigned StFail = 3;
localparam int unsigned StCfgErr = 4;
localparam int unsigned StAborted = 5;
localparam int unsigned StCcTimeout = 6;
localparam int unsigned StQuiesceTimeout = 7;
localparam int unsigned StResetTimeout = 8;
localparam int unsigned StAbortApb = 9;
localparam int unsigned StAbortTap = 10;
localparam int unsigned StAbortPart = 11;
localparam int unsigned StAbortCc = 12;
localparam int unsigned StSeedOverrun = 13;

// IRQ bits
localparam logic [31:0] IrqDone = 32'h1;
localparam logic [31:0] IrqFail = 32'h2;
localparam logic [31:0] IrqError = 32'h4;

// CTRL bits
localparam logic [31:0] CtrlStart = 32'h1;
localparam logic [31:0] CtrlAbort = 32'h2;

// Model calls, kept in class methods so the simulator builds each body once
class model;
  static function void predict(input run_cfg_t cfg, output signature_t signatures[$]);
    predict_hold_signatures(cfg, signatures);
  endfunction

  static function run_cfg_t fresh();
    return run_cfg_default();
  endfunction

  static function int unsigned intervals(input run_cfg_t cfg);
    return num_intervals(cfg);
  endfunction

  static function int unsigned shifts(input run_cfg_t cfg);
    return total_shifts(cfg);
  endfunction

  static function chain_vec_t mask_of(input run_cfg_t cfg, input int unsigned pattern);
    return mask_for_pattern(cfg, pattern);
  endfunction

  static function int unsigned range_of(input run_cfg_t cfg, input int unsigned pattern);
    return range_of_pattern(cfg, pattern);
  endfunction

  // Signature of each interval for an unload that carries only the given errors
  static function void error_signatures(input run_cfg_t cfg, input int unsigned patterns[$],
                                        input int unsigned edges[$], input chain_vec_t vectors[$],
                                        output signature_t signatures[$]);
    signature_t signature = '0;
    chain_vec_t error;
    signatures.delete();
    for (int unsigned p = 0; p < cfg.pattern_count; p++) begin
      for (int unsigned j = 0; j < cfg.chain_len; j++) begin
        error = '0;
        for (int unsigned n = 0; n < patterns.size(); n++) begin
          if (patterns[n] == p && edges[n] == j) error ^= vectors[n];
        end
        signature = glfsr_step(signature, compact(error & ~mask_for_pattern(cfg, p)));
      end
      if (is_interval_last(cfg, p)) begin
        signatures.push_back(signature);
        signature = '0;
      end
    end
  endfunction
endclass

// Run limits written with every configuration
int unsigned cc_timeout = 256;
int unsigned quiesce_timeout = 4096;
int unsigned reset_timeout = 4096;
int unsigned holdoff = 16;

// Expected end of a run
typedef struct {
  logic [31:0] status;
  logic [31:0] irq_status;
  logic [63:0] fail_map;
  logic [31:0] first_fail;
  bit          check_last_sig;
  logic [63:0] last_sig;
  bit          check_patterns;
  int unsigned patterns_done;
} outcome_t;

localparam logic [31:0] StatusPassed = (32'h1 << StDone) | (32'h1 << StPass);

function automatic logic [31:0] bit_of(input int unsigned index);
  return 32'h1 << index;
endfunction

function automatic int unsigned rate_cycles(input rate_e rate);
  case (rate)
    RateHalf: return 2;
    RateQuarter: return 4;
    default: return 1;
  endcase
endfunction

// Outputs that a reset drives to 0; scan_in_o follows only from the first clock edge
function automatic bit outputs_at_reset(input bit with_scan_in = 1'b1);
  return !scan_en && !scan_shift_en && !scan_mode && !cc_req && !cc_loc && !quiesce_req &&
      !iso_en && !part_rst_req && !irq && !bist_done && !bist_fail &&
      (scan_in == '0 || !with_scan_in);
endfunction

// Name the outputs that are not at their reset value
function automatic string reset_violations();
  string text = "";
  if (scan_en) text = {text, " scan_en"};
  if (scan_shift_en) text = {text, " scan_shift_en"};
  if (scan_mode) text = {text, " scan_mode"};
  if (cc_req) text = {text, " cc_req"};
  if (cc_loc) text = {text, " cc_loc"};
  if (quiesce_req) text = {text, " quiesce_req"};
  if (iso_en) text = {text, " iso_en"};
  if (part_rst_req) text = {text, " part_rst_req"};
  if (irq) text = {text, " irq"};
  if (bist_done) text = {text, " bist_done"};
  if (bist_fail) text = {text, " bist_fail"};
  if (scan_in != '0) text = {text, " scan_in"};
  return text;
endfunction

// Snapshot of the run outputs, for the no-move checks
function automatic logic [NumChains+10:0] run_outputs();
  return {
    scan_in,
    scan_en,
    scan_shift_en,
    scan_mode,
    cc_req,
    cc_loc,
    quiesce_req,
    iso_en,
    part_rst_req,
    bist_done,
    bist_fail,
    1'b0
  };
endfunction

// Put every model back to its default behaviour
task automatic tb_defaults();
  u_cc.rise_latency = 1;
  u_cc.fall_latency = 1;
  u_cc.hang_mode = u_cc.HangNone;
  u_cc.check_window = 1'b1;
  u_part.defaults();
  u_apb.register_wait_limit = 0;
  cc_timeout = 256;
  quiesce_timeout = 4096;
  reset_timeout = 4096;
  holdoff = 16;
  u_part.holdoff = holdoff;
  u_ring.clear_errors();
  u_ring.x_chains = '0;
endtask

// Assert the core reset in mid-cycle and check the outputs
task automatic core_reset(input int unsigned cycles);
  @(negedge clk);
  rst_n = 1'b0;
  #200ps;
  check(outputs_at_reset(), {
        "outputs not at reset values during the core reset:", reset_violations()});
  repeat (cycles) @(negedge clk);
  check(outputs_at_reset(), {
        "outputs not at reset values at the end of the core reset:", reset_violations()});
  rst_n = 1'b1;
endtask

task automatic power_on();
  tb_defaults();

  // Start out of reset for three TCK edges
  // The reset synchronizers must pass a high level first, otherwise their
  // outputs start low and the flops behind them never see a falling edge.
  rst_n  = 1'b1;
  trst_n = 1'b1;
  repeat (3) @(posedge tck);
  @(negedge clk);

  // Assert both resets
  rst_n  = 1'b0;
  trst_n = 1'b0;
  repeat (8) @(negedge clk);
  check(outputs_at_reset(), "outputs not at reset values after power-on reset");
  trst_n = 1'b1;
  rst_n  = 1'b1;
  repeat (4) @(posedge clk);
  u_apb.write_check(RegIrqEnable, 32'h7);
endtask

function automatic logic [31:0] mode_word(input run_cfg_t cfg);
  logic [31:0] word;
  word = '0;
  word[1:0] = cfg.shift_rate;
  word[2] = cfg.capture_mode;
  word[3] = cfg.seed_source;
  word[4] = cfg.diag_mode;
  word[9:8] = cfg.se_settle[1:0];
  return word;
endfunction

// Write and read back the configuration registers
task automatic do_program_config(input run_cfg_t cfg, input bit readback = 1'b1);
  logic [11:0] addr [12];
  logic [31:0] value[12];
  logic [31:0] mask [12];
  addr = '{
      RegMode,
      RegChainLen,
      RegPatternCount,
      RegIntervalLen,
      RegReseedStart,
      RegReseedPeriod,
      RegSeedCount,
      RegMaskRanges,
      RegCcTimeout,
      RegQuiesceTimeout,
      RegResetTimeout,
      RegHoldoff
  };
  value = '{
      mode_word(cfg),
      cfg.chain_len,
      cfg.pattern_count,
      cfg.interval_len,
      cfg.reseed_start,
      cfg.reseed_period,
      cfg.seed_count,
      cfg.mask_ranges,
      cc_timeout,
      quiesce_timeout,
      reset_timeout,
      holdoff
  };
  mask = '{
      32'h31F,
      32'h3FF,
      32'h1F_FFFF,
      32'h1F_FFFF,
      32'h1F_FFFF,
      32'h1F_FFFF,
      32'h1F_FFFF,
      32'h1F,
      32'hFFFF,
      32'hFFFF,
      32'hFFFF,
      32'hFF
  };
  for (int unsigned i = 0; i < 12; i++) begin
    u_apb.write_check(addr[i], value[i]);
  end
  if (readback) begin
    for (int unsigned i = 0; i < 12; i++) begin
      u_apb.read_expect(addr[i], value[i] & mask[i]);
    end
  end
  u_part.holdoff = holdoff;
endtask

// Write the seed and mask tables
task automatic do_program_tables(input run_cfg_t cfg, input bit readback = 1'b0);
  logic [255:0] word;
  logic [ 31:0] descriptor;

  // Seeds
  if (cfg.seed_source == SeedTable) begin
    for (int unsigned k = 0; k < cfg.seed_count && k < TableSeeds; k++) begin
      u_apb.write64(WinSeedBase + 12'(8 * k), cfg.seeds[k]);
    end
  end

  // Mask sets in use
  for (int unsigned s = 0; s < MaskSets; s++) begin
    bit used = 1'b0;
    for (int unsigned d = 0; d < cfg.mask_ranges && d < MaskRanges; d++) begin
      if (cfg.range_set[d] == s) used = 1'b1;
    end
    if (!used) continue;
    word = cfg.mask_sets[s][255:0];
    for (int unsigned b = 0; b < 8; b++) begin
      u_apb.write_check(WinMaskBase + 12'(32 * (2 * s) + 4 * b), word[32*b+:32]);
    end
    word = '0;
    word[143:0] = cfg.mask_sets[s][399:256];
    for (int unsigned b = 0; b < 5; b++) begin
      u_apb.write_check(WinMaskBase + 12'(32 * (2 * s + 1) + 4 * b), word[32*b+:32]);
    end
    if (readback) begin
      word = cfg.mask_sets[s][255:0];
      for (int unsigned b = 0; b < 8; b++) begin
        u_apb.read_expect(WinMaskBase + 12'(32 * (2 * s) + 4 * b), word[32*b+:32]);
      end
    end
  end

  // Range descriptors
  for (int unsigned d = 0; d < MaskRanges; d++) begin
    descriptor = '0;
    descriptor[20:0] = cfg.range_first[d];
    descriptor[27:24] = cfg.range_set[d];
    u_apb.write_check(WinMaskBase + 12'h400 + 12'(4 * d), descriptor);
    if (readback) begin
      u_apb.read_expect(WinMaskBase + 12'h400 + 12'(4 * d), descriptor, 32'h0F1F_FFFF);
    end
  end

  // Read back the seeds
  if (readback && cfg.seed_source == SeedTable) begin
    for (int unsigned k = 0; k < cfg.seed_count && k < TableSeeds; k++) begin
      u_apb.read_expect(WinSeedBase + 12'(8 * k), cfg.seeds[k][31:0]);
      u_apb.read_expect(WinSeedBase + 12'(8 * k + 4), cfg.seeds[k][63:32]);
    end
  end
endtask

task automatic do_write_goldens(input signature_t signatures[$]);
  foreach (signatures[i]) begin
    u_apb.write64(WinGoldenBase + 12'(8 * i), signatures[i]);
  end
endtask

task automatic read_golden(input int unsigned interval, output logic [63:0] value);
  u_apb.read64(WinGoldenBase + 12'(8 * interval), value);
endtask

// Point the models at the run
task automatic prepare_models(input run_cfg_t cfg);
  if (!use_sample) begin
    u_ring.set_length(cfg.chain_len);
  end
  u_cc.settle_cycles = cfg.se_settle * rate_cycles(cfg.shift_rate);
  u_cc.rate_cycles = rate_cycles(cfg.shift_rate);
  u_cc.chain_len = cfg.chain_len;
  u_cc.check_window = 1'b1;
  u_cc.clear_stats();
  sb_errors += u_sb.error_count();
  u_sb.configure(cfg);
  u_response.configure(cfg, use_sample);
endtask

// Write START and check that the run begins
task automatic start_run(input run_cfg_t cfg);
  prepare_models(cfg);
  u_apb.write_check(RegCtrl, CtrlStart);
  repeat (2) @(posedge clk);
  check(!bist_done, "bist_done still high after a legal START");
endtask

// Wait for the end of the run and return its length in cycles
task automatic wait_run_end(output longint unsigned cycles, input longint unsigned limit = 0);
  longint unsigned start = cycle;
  while (!bist_done) begin
    @(posedge clk);
    if (limit != 0 && cycle - start > limit) begin
      check(1'b0, $sformatf("run did not end within %0d cycles", limit));
      break;
    end
  end
  cycles = cycle - start;
endtask

function automatic outcome_t passed_outcome(input run_cfg_t cfg, input signature_t sigs[$]);
  outcome_t outcome;
  outcome.status = StatusPassed;
  outcome.irq_status = IrqDone;
  outcome.fail_map = '0;
  outcome.first_fail = '0;
  outcome.check_last_sig = sigs.size() > 0;
  outcome.last_sig = sigs.size() > 0 ? sigs[sigs.size()-1] : '0;
  outcome.check_patterns = 1'b1;
  outcome.patterns_done = cfg.pattern_count;
  return outcome;
endfunction

// Read the result registers and compare
task automatic do_check_outcome(input outcome_t outcome, input string label);
  logic [31:0] data;
  logic [63:0] wide;
  logic slverr;
  logic [31:0] irq_status;

  u_apb.read(RegStatus, data, slverr);
  check(data === outcome.status, $sformatf(
        "%s: STATUS 0x%08h, expected 0x%08h", label, data, outcome.status));
  check(bist_done === data[StDone], $sformatf("%s: bist_done differs from STATUS.DONE", label));
  check(bist_fail === (data[StDone] && !data[StPass]), $sformatf("%s: bist_fail wrong", label));

  u_apb.read64(RegFailMapLo, wide);
  check(wide === outcome.fail_map, $sformatf(
        "%s: FAIL_MAP 0x%016h, expected 0x%016h", label, wide, outcome.fail_map));
  u_apb.read(RegFirstFail, data, slverr);
  check(data === outcome.first_fail, $sformatf(
        "%s: FIRST_FAIL 0x%08h, expected 0x%08h", label, data, outcome.first_fail));
  if (outcome.check_last_sig) begin
    u_apb.read64(RegLastSigLo, wide);
    check(wide === outcome.last_sig, $sformatf(
          "%s: LAST_SIG 0x%016h, expected 0x%016h", label, wide, outcome.last_sig));
  end
  if (outcome.check_patterns) begin
    u_apb.read_expect(RegPatternsDone, outcome.patterns_done);
  end

  // Interrupt state, then clear it
  u_apb.read(RegIrqStatus, irq_status, slverr);
  check(irq_status === outcome.irq_status, $sformatf(
        "%s: IRQ_STATUS 0x%08h, expected 0x%08h", label, irq_status, outcome.irq_status));
  check(irq === |(irq_status & 32'h7), $sformatf("%s: irq_o does not follow IRQ_STATUS", label));
  u_apb.write_check(RegIrqStatus, 32'h7);
  u_apb.read_expect(RegIrqStatus, 32'h0);
  @(posedge clk);
  check(!irq, $sformatf("%s: irq_o still high after the clear", label));
endtask

// Check the scoreboard against the model's signatures
task automatic do_check_scoreboard(input run_cfg_t cfg, input signature_t sigs[$],
                                   input string label);
  int unsigned intervals = model::intervals(cfg);
  check(u_sb.error_count() == 0, $sformatf("%s: %0d scoreboard errors", label, u_sb.error_count()));
  check(u_sb.shifts_seen() == model::shifts(cfg), $sformatf(
        "%s: %0d shift edges, expected %0d", label, u_sb.shifts_seen(), model::shifts(cfg)));
  check(u_sb.intervals_done() == intervals, $sformatf(
        "%s: %0d intervals unloaded, expected %0d", label, u_sb.intervals_done(), intervals));
  for (int unsigned i = 0; i < sigs.size(); i++) begin
    check(u_sb.predicted_signature(i) === sigs[i], $sformatf(
          "%s: scoreboard signature %0d 0x%016h, model 0x%016h",
          label,
          i,
          u_sb.predicted_signature(
              i
          ),
          sigs[i]
          ));
  end
  check(u_cc.request_count == cfg.pattern_count, $sformatf(
        "%s: %0d capture requests, expected %0d", label, u_cc.request_count, cfg.pattern_count));
  check(u_cc.pair_count == (cfg.capture_mode == CaptureLoc ? cfg.pattern_count : 0), $sformatf(
        "%s: %0d pulse pairs", label, u_cc.pair_count));
endtask

// Compare run on the ring chains, goldens from the model
task automatic do_run_hold_compare(input run_cfg_t cfg, input string label,
                                   output signature_t sigs[$]);
  longint unsigned cycles;
  model::predict(cfg, sigs);
  $display("%s: L %0d P %0d I %0d rate %0d capture %0d S %0d N %0d RS %0d RP %0d R %0d", label,
           cfg.chain_len, cfg.pattern_count, cfg.interval_len, cfg.shift_rate, cfg.capture_mode,
           cfg.se_settle, cfg.seed_count, cfg.reseed_start, cfg.reseed_period, cfg.mask_ranges);
  do_program_config(cfg);
  do_program_tables(cfg);
  do_write_goldens(sigs);
  start_run(cfg);
  wait_run_end(cycles, 4 * longint'(model::shifts(cfg)) * 8 + 20000);
  $display("%s: run ended after %0d cycles", label, cycles);
  do_check_outcome(passed_outcome(cfg, sigs), label);
  do_check_scoreboard(cfg, sigs, label);
endtask

// Base configuration with table seeds and no masking
function automatic run_cfg_t base_cfg(input int unsigned chain_len, input int unsigned patterns,
                                      input int unsigned interval);
  run_cfg_t cfg = model::fresh();
  cfg.chain_len = chain_len;
  cfg.pattern_count = patterns;
  cfg.interval_len = interval;
  cfg.seeds.push_back({$urandom, $urandom});
  return cfg;
endfunction

function automatic logic [NumChains-1:0] random_chains(input int unsigned one_in);
  logic [NumChains-1:0] vector;
  for (int unsigned c = 0; c < NumChains; c++) begin
    vector[c] = ($urandom_range(one_in - 1, 0) == 0);
  end
  return vector;
endfunction

// Random legal configuration within a shift budget
function automatic run_cfg_t random_cfg(input int unsigned max_len,
                                        input int unsigned shift_budget);
  run_cfg_t cfg = model::fresh();
  int unsigned first;
  cfg.chain_len = $urandom_range(max_len, 1);
  cfg.pattern_count =
      $urandom_range(shift_budget / cfg.chain_len > 1 ? shift_budget / cfg.chain_len : 1, 1);
  if (cfg.pattern_count > 300) cfg.pattern_count = $urandom_range(300, 1);
  cfg.interval_len = $urandom_range(cfg.pattern_count, (cfg.pattern_count + 63) / 64);
  cfg.shift_rate = rate_e'($urandom_range(2, 0));
  cfg.capture_mode = capture_e'($urandom_range(1, 0));
  cfg.se_settle = $urandom_range(3, 1);
  cfg.seed_count = $urandom_range(cfg.pattern_count < 64 ? cfg.pattern_count : 64, 1);
  cfg.reseed_start = cfg.seed_count > 1 ? $urandom_range(cfg.pattern_count, 1) :
      $urandom_range(cfg.pattern_count, 0);
  cfg.reseed_period = $urandom_range(4, 1);
  for (int unsigned k = 0; k < cfg.seed_count; k++) begin
    cfg.seeds.push_back({$urandom, $urandom});
  end
  for (int unsigned s = 0; s < MaskSets; s++) begin
    cfg.mask_sets[s] = random_chains($urandom_range(12, 2));
  end
  cfg.mask_ranges = $urandom_range(MaskRanges, 1);
  first = 0;
  for (int unsigned d = 0; d < MaskRanges; d++) begin
    cfg.range_set[d] = $urandom_range(MaskSets - 1, 0);
    if (d == 0) begin
      cfg.range_first[d] = $urandom_range(7, 0);
    end else begin
      first += $urandom_range(cfg.pattern_count / 4 + 1, 1);
      cfg.range_first[d] = first;
    end
  end
  return cfg;
endfunction

// Library steps run in one process, so the simulator builds each body once
typedef enum int unsigned {
  StepProgramConfig,
  StepProgramTables,
  StepWriteGoldens,
  StepCheckOutcome,
  StepCheckScoreboard,
  StepRunHoldCompare,
  StepSampleRun,
  StepRefusedStart,
  StepCcTimeoutRun,
  StepRegisterResets,
  StepCheckAbortEnd,
  StepPushSeeds
} step_e;

step_e step_kind;
bit step_valid = 1'b0;
run_cfg_t step_cfg;
signature_t step_sigs[$];
outcome_t step_outcome;
string step_label;
bit step_flag;
longint unsigned step_cycle;
int unsigned step_first;
int unsigned step_count;

initial begin
  forever begin
    wait (step_valid);
    case (step_kind)
      StepProgramConfig: do_program_config(step_cfg, step_flag);
      StepProgramTables: do_program_tables(step_cfg, step_flag);
      StepWriteGoldens: do_write_goldens(step_sigs);
      StepCheckOutcome: do_check_outcome(step_outcome, step_label);
      StepCheckScoreboard: do_check_scoreboard(step_cfg, step_sigs, step_label);
      StepRunHoldCompare: do_run_hold_compare(step_cfg, step_label, step_sigs);
      StepSampleRun: do_sample_run(step_cfg, step_label);
      StepRefusedStart: do_refused_start(step_label);
      StepCcTimeoutRun: do_cc_timeout_run(step_cfg, step_label);
      StepRegisterResets: do_check_register_resets(step_label);
      StepCheckAbortEnd: do_check_abort_end(step_cycle, step_label);
      StepPushSeeds: do_tap_push_seeds(step_cfg, step_first, step_count);
      default: check(1'b0, "unknown library step");
    endcase
    step_valid = 1'b0;
  end
end

task automatic call_step(input step_e kind);
  while (step_valid) @(posedge clk);
  step_kind  = kind;
  step_valid = 1'b1;
  wait (!step_valid);
endtask

task automatic program_config(input run_cfg_t cfg, input bit readback = 1'b1);
  step_cfg  = cfg;
  step_flag = readback;
  call_step(StepProgramConfig);
endtask

task automatic program_tables(input run_cfg_t cfg, input bit readback = 1'b0);
  step_cfg  = cfg;
  step_flag = readback;
  call_step(StepProgramTables);
endtask

task automatic write_goldens(input signature_t signatures[$]);
  step_sigs = signatures;
  call_step(StepWriteGoldens);
endtask

task automatic check_outcome(input outcome_t outcome, input string label);
  step_outcome = outcome;
  step_label   = label;
  call_step(StepCheckOutcome);
endtask

task automatic check_scoreboard(input run_cfg_t cfg, input signature_t sigs[$], input string label);
  step_cfg   = cfg;
  step_sigs  = sigs;
  step_label = label;
  call_step(StepCheckScoreboard);
endtask

task automatic run_hold_compare(input run_cfg_t cfg, input string label,
                                output signature_t sigs[$]);
  step_cfg   = cfg;
  step_label = label;
  call_step(StepRunHoldCompare);
  sigs = step_sigs;
endtask

task automatic sample_run(input run_cfg_t cfg, input string label);
  step_cfg   = cfg;
  step_label = label;
  call_step(StepSampleRun);
endtask

task automatic refused_start(input string label);
  step_label = label;
  call_step(StepRefusedStart);
endtask

task automatic cc_timeout_run(input run_cfg_t cfg, input string label);
  step_cfg   = cfg;
  step_label = label;
  call_step(StepCcTimeoutRun);
endtask

task automatic check_register_resets(input string label);
  step_label = label;
  call_step(StepRegisterResets);
endtask

task automatic check_abort_end(input longint unsigned accept_cycle, input string label);
  step_cycle = accept_cycle;
  step_label = label;
  call_step(StepCheckAbortEnd);
endtask

task automatic tap_push_seeds(input run_cfg_t cfg, input int unsigned first,
                              input int unsigned count);
  step_cfg   = cfg;
  step_first = first;
  step_count = count;
  call_step(StepPushSeeds);
endtask
