// Register file, run control and table windows

`include "kl_assert.svh"

module kl_regs_file
  import kl_pkg::*;
  import kl_regs_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 test_en_i,
    input  logic                                 valid_i,
    input  kl_access_t                           access_i,
    input  logic                                 tap_i,
    output logic                                 done_o,
    output logic                                 error_o,
    output logic            [  ApbDataWidth-1:0] rdata_o,
    output kl_cfg_t                              cfg_o,
    output logic                                 start_o,
    output logic                                 abort_o,
    input  logic                                 part_busy_i,
    input  phase_e                               part_phase_i,
    input  logic                                 run_end_i,
    input  logic                                 part_abort_i,
    input  logic                                 cc_timeout_i,
    input  logic                                 quiesce_timeout_i,
    input  logic                                 reset_timeout_i,
    input  logic                                 diag_fail_i,
    input  kl_diag_status_t                      diag_status_i,
    input  logic            [      PatWidth-1:0] patterns_done_i,
    output logic            [    TableCount-1:0] tbl_req_o,
    output logic            [TableAddrWidth-1:0] tbl_addr_o,
    input  kl_tbl_rsp_t                          seed_tbl_rsp_i,
    input  kl_tbl_rsp_t                          mask_tbl_rsp_i,
    input  kl_tbl_rsp_t                          golden_tbl_rsp_i,
    input  logic            [FifoLevelWidth-1:0] fifo_level_i,
    input  logic                                 tap_seed_accept_i,
    input  logic                                 tap_seed_drop_i,
    input  logic                                 tap_overrun_i,
    output logic            [ TapCountWidth-1:0] tap_cmd_count_o,
    output logic            [SeedCountWidth-1:0] tap_seed_count_o,
    output logic                                 irq_o,
    output logic                                 bist_done_o,
    output logic                                 bist_fail_o
);

  // Address decode
  localparam int unsigned WordLsb = 2;
  localparam int unsigned WordWidth = 5;
  localparam int unsigned WordCount = 2 ** WordWidth;
  localparam int unsigned RegSpaceLsb = WordLsb + WordWidth;
  localparam int unsigned WindowLsb = 9;
  localparam int unsigned MaskWindowLsb = 11;

  // Register word numbers
  localparam int unsigned WordId = int'(RegId[RegSpaceLsb-1:WordLsb]);
  localparam int unsigned WordCtrl = int'(RegCtrl[RegSpaceLsb-1:WordLsb]);
  localparam int unsigned WordStatus = int'(RegStatus[RegSpaceLsb-1:WordLsb]);
  localparam int unsigned WordIrqEnable = int'(RegIrqEnable[RegSpaceLsb-1:WordLsb]);
  localparam int unsigned WordIrqStatus = int'(RegIrqStatus[RegSpaceLsb-1:WordLsb]);
  localparam int unsigned WordMode = int'(RegMode[RegSpaceLsb-1:WordLsb]);
  localparam int unsigned WordChainLen = int'(RegChainLen[RegSpaceLsb-1:WordLsb]);
  localparam int unsigned WordPatternCount = int'(RegPatternCount[RegSpaceLsb-1:WordLsb]);
  localparam int unsigned WordIntervalLen = int'(RegIntervalLen[RegSpaceLsb-1:WordLsb]);
  localparam int unsigned WordReseedStart = int'(RegReseedStart[RegSpaceLsb-1:WordLsb]);
  localparam int unsigned WordReseedPeriod = int'(RegReseedPeriod[RegSpaceLsb-1:WordLsb]);
  localparam int unsigned WordSeedCount = int'(RegSeedCount[RegSpaceLsb-1:WordLsb]);
  localparam int unsigned WordMaskRanges = int'(RegMaskRanges[RegSpaceLsb-1:WordLsb]);
  localparam int unsigned WordCcTimeout = int'(RegCcTimeout[RegSpaceLsb-1:WordLsb]);
  localparam int unsigned WordQuiesceTimeout = int'(RegQuiesceTimeout[RegSpaceLsb-1:WordLsb]);
  localparam int unsigned WordResetTimeout = int'(RegResetTimeout[RegSpaceLsb-1:WordLsb]);
  localparam int unsigned WordHoldoff = int'(RegHoldoff[RegSpaceLsb-1:WordLsb]);
  localparam int unsigned WordFailMapLo = int'(RegFailMapLo[RegSpaceLsb-1:WordLsb]);
  localparam int unsigned WordFailMapHi = int'(RegFailMapHi[RegSpaceLsb-1:WordLsb]);
  localparam int unsigned WordFirstFail = int'(RegFirstFail[RegSpaceLsb-1:WordLsb]);
  localparam int unsigned WordLastSigLo = int'(RegLastSigLo[RegSpaceLsb-1:WordLsb]);
  localparam int unsigned WordLastSigHi = int'(RegLastSigHi[RegSpaceLsb-1:WordLsb]);
  localparam int unsigned WordPatternsDone = int'(RegPatternsDone[RegSpaceLsb-1:WordLsb]);
  localparam int unsigned WordTapCmdCount = int'(RegTapCmdCount[RegSpaceLsb-1:WordLsb]);
  localparam int unsigned WordTapSeedCount = int'(RegTapSeedCount[RegSpaceLsb-1:WordLsb]);
  localparam int unsigned WordSeedFifo = int'(RegSeedFifo[RegSpaceLsb-1:WordLsb]);
  localparam int unsigned RegCount = WordSeedFifo + 1;

  // Register access types
  localparam logic [WordCount-1:0] ReadOnlyWords = WordCount'(
      (1 << WordId) | (1 << WordStatus) | (1 << WordFailMapLo) | (1 << WordFailMapHi)
      | (1 << WordFirstFail) | (1 << WordLastSigLo) | (1 << WordLastSigHi)
      | (1 << WordPatternsDone) | (1 << WordTapCmdCount) | (1 << WordTapSeedCount)
      | (1 << WordSeedFifo));
  localparam logic [WordCount-1:0] LockedWords = WordCount'(
      (1 << WordMode) | (1 << WordChainLen) | (1 << WordPatternCount) | (1 << WordIntervalLen)
      | (1 << WordReseedStart) | (1 << WordReseedPeriod) | (1 << WordSeedCount)
      | (1 << WordMaskRanges) | (1 << WordCcTimeout) | (1 << WordQuiesceTimeout)
      | (1 << WordResetTimeout) | (1 << WordHoldoff));

  // Register fields
  localparam int unsigned CtrlStart = 0;
  localparam int unsigned CtrlAbort = 1;
  localparam int unsigned IrqDone = 0;
  localparam int unsigned IrqFail = 1;
  localparam int unsigned IrqError = 2;
  localparam int unsigned IrqWidth = 3;
  localparam int unsigned FirstFailValid = 31;
  localparam int unsigned IntvShift = $clog2(MaxIntervals);
  localparam int unsigned MaskRangesWidth = 5;
  localparam int unsigned HalfWidth = SigWidth / 2;

  typedef struct packed {
    logic [13:0]   reserved_high;
    phase_e        phase;
    logic [1:0]    reserved_mid;
    logic          seed_overrun;
    kl_abort_src_t abort_src;
    logic          reset_timeout;
    logic          quiesce_timeout;
    logic          cc_timeout;
    logic          aborted;
    logic          cfg_err;
    logic          fail;
    logic          pass;
    logic          done;
    logic          busy;
  } status_reg_t;

  typedef struct packed {
    logic [21:0] reserved_high;
    logic [1:0]  se_settle;
    logic [2:0]  reserved_mid;
    diag_mode_e  diag_mode;
    seed_src_e   seed_source;
    capture_e    capture_mode;
    rate_e       shift_rate;
  } mode_reg_t;

  // Configuration and control state
  kl_cfg_t                             cfg_q;
  logic          [       RegCount-1:0] cfg_clk;
  rate_e                               shift_rate_q;
  capture_e                            capture_mode_q;
  seed_src_e                           seed_source_q;
  diag_mode_e                          diag_mode_q;
  logic          [                1:0] se_settle_q;
  logic          [       LenWidth-1:0] chain_len_q;
  logic          [       PatWidth-1:0] pattern_count_q;
  logic          [       PatWidth-1:0] interval_len_q;
  logic          [       PatWidth-1:0] reseed_start_q;
  logic          [       PatWidth-1:0] reseed_period_q;
  logic          [       PatWidth-1:0] seed_count_cfg_q;
  logic          [MaskRangesWidth-1:0] mask_ranges_q;
  logic          [   TimeoutWidth-1:0] cc_timeout_q;
  logic          [   TimeoutWidth-1:0] quiesce_timeout_q;
  logic          [   TimeoutWidth-1:0] reset_timeout_q;
  logic          [   HoldoffWidth-1:0] holdoff_q;
  logic          [       IrqWidth-1:0] irq_enable_q;
  logic          [       IrqWidth-1:0] irq_enable_d;
  logic          [       IrqWidth-1:0] irq_status_q;
  logic          [       IrqWidth-1:0] irq_status_d;
  logic                                start_q;
  logic                                abort_q;
  logic                                abort_d;
  logic                                run_q;
  logic                                abort_taken_q;
  logic                                irq_q;
  logic                                bist_fail_q;

  // Status state
  logic                                done_q;
  logic                                done_d;
  logic                                pass_q;
  logic                                pass_d;
  logic                                cfg_err_q;
  logic                                cfg_err_d;
  logic                                aborted_q;
  logic                                aborted_d;
  kl_err_t                             timeout_q;
  kl_err_t                             timeout_d;
  kl_abort_src_t                       abort_src_q;
  kl_abort_src_t                       abort_src_d;
  logic                                seed_overrun_q;
  logic                                seed_overrun_d;
  logic          [  TapCountWidth-1:0] cmd_count_q;
  logic          [ SeedCountWidth-1:0] seed_count_q;

  // Table window state
  logic          [     TableCount-1:0] tbl_req_q;
  logic          [     TableCount-1:0] tbl_ack;
  logic                                tbl_busy;
  logic                                tbl_done;
  logic          [   ApbDataWidth-1:0] tbl_rdata;

  // Access decode
  logic          [      WordWidth-1:0] word;
  logic          [      WordCount-1:0] select;
  logic          [      WordCount-1:0] write_select;
  logic          [   ApbDataWidth-1:0] word_value        [RegCount];
  logic                                in_golden;
  logic                                in_seed;
  logic                                in_mask;
  logic                                in_table;
  logic                                reg_hit;
  logic                                reg_read_only;
  logic                                reg_locked;
  logic          [   ApbDataWidth-1:0] reg_rdata;
  logic                                lock;
  logic                                active;
  logic                                low_byte;
  logic                                ctrl_start;
  logic                                ctrl_abort;
  logic                                ctrl_write;
  logic                                access_error;
  logic                                write_en;
  logic                                tbl_go;
  logic                                start_req;
  logic                                start_go;
  logic                                cfg_error;
  logic                                abort_req;
  logic                                abort_any;
  logic                                illegal;
  logic                                fail_now;
  logic          [   ApbDataWidth-1:0] merged;
  status_reg_t                         status_word;
  mode_reg_t                           mode_word;
  // The reserved bits of MODE are dropped on a write.
  /* verilator lint_off UNUSEDSIGNAL */
  mode_reg_t                           mode_new;
  /* verilator lint_on UNUSEDSIGNAL */

  // Merge write data under the byte strobes
  function automatic logic [ApbDataWidth-1:0] merge_bytes(input logic [ApbDataWidth-1:0] old_value,
                                                          input logic [ApbDataWidth-1:0] wdata,
                                                          input logic [StrbWidth-1:0] strb);
    for (int b = 0; b < StrbWidth; b++) begin
      merge_bytes[b*8+:8] = strb[b] ? wdata[b*8+:8] : old_value[b*8+:8];
    end
  endfunction

  // Check the configuration for START
  // P > 64 I is a compare against I shifted left, so no divider is needed.
  always_comb begin
    illegal = 1'b0;
    if (cfg_q.chain_len == '0 || cfg_q.chain_len > LenWidth'(MaxChainLen)) illegal = 1'b1;
    if (cfg_q.pattern_count == '0 || cfg_q.pattern_count > PatWidth'(MaxPatterns)) begin
      illegal = 1'b1;
    end
    if (cfg_q.interval_len == '0) illegal = 1'b1;
    if ({IntvShift'(0), cfg_q.pattern_count} > {cfg_q.interval_len, IntvShift'(0)}) begin
      illegal = 1'b1;
    end
    if (cfg_q.seed_count == '0) illegal = 1'b1;
    if (cfg_q.seed_source == SeedTable && cfg_q.seed_count > PatWidth'(TableSeeds)) begin
      illegal = 1'b1;
    end
    if (cfg_q.seed_source == SeedTap && cfg_q.seed_count > PatWidth'(MaxPatterns)) begin
      illegal = 1'b1;
    end
    if (cfg_q.reseed_period == '0) illegal = 1'b1;
    if (cfg_q.reseed_start == '0 && cfg_q.seed_count > PatWidth'(1)) illegal = 1'b1;
    if (cfg_q.mask_ranges == '0 || cfg_q.mask_ranges > MaskRangesWidth'(MaskRanges)) begin
      illegal = 1'b1;
    end
    if (cfg_q.shift_rate == RateIllegal || cfg_q.se_settle == '0) illegal = 1'b1;
    if (cfg_q.cc_timeout == '0 || cfg_q.quiesce_timeout == '0 || cfg_q.reset_timeout == '0) begin
      illegal = 1'b1;
    end
  end

  // Decode the address once
  // Registers sit in the first 128 bytes, so one 5-bit word number selects
  // them and the upper bits only enable the decoder.
  assign word = access_i.addr[RegSpaceLsb-1:WordLsb];
  assign in_golden = access_i.addr[ApbAddrWidth-1:WindowLsb] == WinGoldenBase[ApbAddrWidth-1:WindowLsb];
  assign in_seed = access_i.addr[ApbAddrWidth-1:WindowLsb] == WinSeedBase[ApbAddrWidth-1:WindowLsb];
  assign in_mask = access_i.addr[ApbAddrWidth-1:MaskWindowLsb]
                   == WinMaskBase[ApbAddrWidth-1:MaskWindowLsb];
  assign in_table = in_golden || in_seed || in_mask;
  assign tbl_addr_o = in_mask ? access_i.addr[MaskWindowLsb-1:WordLsb]
                              : TableAddrWidth'(access_i.addr[WindowLsb-1:WordLsb]);

  always_comb begin
    select = '0;
    if (access_i.addr[ApbAddrWidth-1:RegSpaceLsb] == '0) select[word] = 1'b1;
  end

  assign reg_hit       = |select[RegCount-1:0];
  assign reg_read_only = |(select & ReadOnlyWords);
  assign reg_locked    = |(select & LockedWords);

  assign lock          = part_busy_i || run_q || start_q;
  assign active        = run_q || start_q;
  assign fail_now      = |diag_status_i.fail_map;

  // Assemble the read values
  always_comb begin
    status_word                 = '0;
    status_word.busy            = lock;
    status_word.done            = done_q;
    status_word.pass            = pass_q;
    status_word.fail            = fail_now;
    status_word.cfg_err         = cfg_err_q;
    status_word.aborted         = aborted_q;
    status_word.cc_timeout      = timeout_q.cc_timeout;
    status_word.quiesce_timeout = timeout_q.quiesce_timeout;
    status_word.reset_timeout   = timeout_q.reset_timeout;
    status_word.abort_src       = abort_src_q;
    status_word.seed_overrun    = seed_overrun_q;
    status_word.phase           = part_phase_i;

    mode_word                   = '0;
    mode_word.shift_rate        = cfg_q.shift_rate;
    mode_word.capture_mode      = cfg_q.capture_mode;
    mode_word.seed_source       = cfg_q.seed_source;
    mode_word.diag_mode         = cfg_q.diag_mode;
    mode_word.se_settle         = cfg_q.se_settle;
  end

  always_comb begin
    word_value                                = '{default: '0};
    word_value[WordId]                        = BlockId;
    word_value[WordStatus]                    = status_word;
    word_value[WordIrqEnable]                 = ApbDataWidth'(irq_enable_q);
    word_value[WordIrqStatus]                 = ApbDataWidth'(irq_status_q);
    word_value[WordMode]                      = mode_word;
    word_value[WordChainLen]                  = ApbDataWidth'(cfg_q.chain_len);
    word_value[WordPatternCount]              = ApbDataWidth'(cfg_q.pattern_count);
    word_value[WordIntervalLen]               = ApbDataWidth'(cfg_q.interval_len);
    word_value[WordReseedStart]               = ApbDataWidth'(cfg_q.reseed_start);
    word_value[WordReseedPeriod]              = ApbDataWidth'(cfg_q.reseed_period);
    word_value[WordSeedCount]                 = ApbDataWidth'(cfg_q.seed_count);
    word_value[WordMaskRanges]                = ApbDataWidth'(cfg_q.mask_ranges);
    word_value[WordCcTimeout]                 = ApbDataWidth'(cfg_q.cc_timeout);
    word_value[WordQuiesceTimeout]            = ApbDataWidth'(cfg_q.quiesce_timeout);
    word_value[WordResetTimeout]              = ApbDataWidth'(cfg_q.reset_timeout);
    word_value[WordHoldoff]                   = ApbDataWidth'(cfg_q.holdoff);
    word_value[WordFailMapLo]                 = diag_status_i.fail_map[HalfWidth-1:0];
    word_value[WordFailMapHi]                 = diag_status_i.fail_map[MaxIntervals-1:HalfWidth];
    word_value[WordFirstFail]                 = ApbDataWidth'(diag_status_i.first_fail);
    word_value[WordFirstFail][FirstFailValid] = diag_status_i.first_fail_valid;
    word_value[WordLastSigLo]                 = diag_status_i.last_signature[HalfWidth-1:0];
    word_value[WordLastSigHi]                 = diag_status_i.last_signature[SigWidth-1:HalfWidth];
    word_value[WordPatternsDone]              = ApbDataWidth'(patterns_done_i);
    word_value[WordTapCmdCount]               = ApbDataWidth'(cmd_count_q);
    word_value[WordTapSeedCount]              = ApbDataWidth'(seed_count_q);
    word_value[WordSeedFifo]                  = ApbDataWidth'(fifo_level_i);
  end

  // Read through an AND-OR tree on the one-hot select
  always_comb begin
    reg_rdata = '0;
    for (int r = 0; r < RegCount; r++) begin
      reg_rdata |= word_value[r] & {ApbDataWidth{select[r]}};
    end
  end

  // Sort out errors
  assign low_byte   = access_i.strb[CtrlStart/8];
  assign ctrl_start = access_i.wdata[CtrlStart];
  assign ctrl_abort = access_i.wdata[CtrlAbort];
  assign ctrl_write = access_i.write && select[WordCtrl] && low_byte;

  always_comb begin
    access_error = 1'b0;
    if (!in_table && !reg_hit) access_error = 1'b1;
    if (in_table && lock) access_error = 1'b1;
    if (access_i.write && reg_read_only) access_error = 1'b1;
    if (access_i.write && reg_locked && lock) access_error = 1'b1;
    if (ctrl_write && ctrl_start) begin
      if (lock && !ctrl_abort) access_error = 1'b1;
      if (!lock && ctrl_abort) access_error = 1'b1;
    end
  end

  assign write_en = valid_i && access_i.write && !access_error;
  assign write_select = select & {WordCount{write_en}};
  assign merged = merge_bytes(reg_rdata, access_i.wdata, access_i.strb);
  assign mode_new = merged;

  // Decode control writes
  assign start_req = write_en && ctrl_write && ctrl_start && !ctrl_abort;
  assign start_go = start_req && !illegal;
  assign cfg_error = start_req && illegal;
  assign abort_req = write_en && ctrl_write && ctrl_abort && lock;

  // Take aborts, one pulse per run
  // Sources that arrive while the abort is handled only record themselves.
  assign abort_any = active && !run_end_i && (abort_req || part_abort_i || cc_timeout_i);
  assign abort_d = abort_any && !abort_taken_q;

  // Write configuration registers
  always_comb begin
    irq_enable_d = irq_enable_q;
    if (write_select[WordIrqEnable]) irq_enable_d = merged[IrqWidth-1:0];
  end

  // Gate the configuration clocks
  // Each configuration register loads on its own gated clock instead of
  // enable multiplexers. Keep the reset away from the gates, because in scan
  // the reset must never reach a clock pin.
  for (genvar w = 0; w < RegCount; w++) begin : gen_cfg_gate
    if (LockedWords[w]) begin : gen_gate
      kl_clock_gate u_gate (
          .clk_i    (clk_i),
          .en_i     (write_select[w]),
          .test_en_i(test_en_i),
          .clk_o    (cfg_clk[w])
      );
    end else begin : gen_none
      assign cfg_clk[w] = 1'b0;
    end
  end

  always_ff @(posedge cfg_clk[WordMode] or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_rate_q   <= RateFull;
      capture_mode_q <= CaptureStuck;
      seed_source_q  <= SeedTable;
      diag_mode_q    <= DiagCompare;
      se_settle_q    <= 2'd1;
    end else begin
      shift_rate_q   <= mode_new.shift_rate;
      capture_mode_q <= mode_new.capture_mode;
      seed_source_q  <= mode_new.seed_source;
      diag_mode_q    <= mode_new.diag_mode;
      se_settle_q    <= mode_new.se_settle;
    end
  end

  always_ff @(posedge cfg_clk[WordChainLen] or negedge rst_ni) begin
    if (!rst_ni) chain_len_q <= LenWidth'(1);
    else chain_len_q <= merged[LenWidth-1:0];
  end

  always_ff @(posedge cfg_clk[WordPatternCount] or negedge rst_ni) begin
    if (!rst_ni) pattern_count_q <= PatWidth'(1);
    else pattern_count_q <= merged[PatWidth-1:0];
  end

  always_ff @(posedge cfg_clk[WordIntervalLen] or negedge rst_ni) begin
    if (!rst_ni) interval_len_q <= PatWidth'(1);
    else interval_len_q <= merged[PatWidth-1:0];
  end

  always_ff @(posedge cfg_clk[WordReseedStart] or negedge rst_ni) begin
    if (!rst_ni) reseed_start_q <= '0;
    else reseed_start_q <= merged[PatWidth-1:0];
  end

  always_ff @(posedge cfg_clk[WordReseedPeriod] or negedge rst_ni) begin
    if (!rst_ni) reseed_period_q <= PatWidth'(1);
    else reseed_period_q <= merged[PatWidth-1:0];
  end

  always_ff @(posedge cfg_clk[WordSeedCount] or negedge rst_ni) begin
    if (!rst_ni) seed_count_cfg_q <= PatWidth'(1);
    else seed_count_cfg_q <= merged[PatWidth-1:0];
  end

  always_ff @(posedge cfg_clk[WordMaskRanges] or negedge rst_ni) begin
    if (!rst_ni) mask_ranges_q <= MaskRangesWidth'(1);
    else mask_ranges_q <= merged[MaskRangesWidth-1:0];
  end

  always_ff @(posedge cfg_clk[WordCcTimeout] or negedge rst_ni) begin
    if (!rst_ni) cc_timeout_q <= CcTimeoutReset;
    else cc_timeout_q <= merged[TimeoutWidth-1:0];
  end

  always_ff @(posedge cfg_clk[WordQuiesceTimeout] or negedge rst_ni) begin
    if (!rst_ni) quiesce_timeout_q <= PartTimeoutReset;
    else quiesce_timeout_q <= merged[TimeoutWidth-1:0];
  end

  always_ff @(posedge cfg_clk[WordResetTimeout] or negedge rst_ni) begin
    if (!rst_ni) reset_timeout_q <= PartTimeoutReset;
    else reset_timeout_q <= merged[TimeoutWidth-1:0];
  end

  always_ff @(posedge cfg_clk[WordHoldoff] or negedge rst_ni) begin
    if (!rst_ni) holdoff_q <= HoldoffReset;
    else holdoff_q <= merged[HoldoffWidth-1:0];
  end

  always_comb begin
    cfg_q.shift_rate      = shift_rate_q;
    cfg_q.capture_mode    = capture_mode_q;
    cfg_q.seed_source     = seed_source_q;
    cfg_q.diag_mode       = diag_mode_q;
    cfg_q.se_settle       = se_settle_q;
    cfg_q.chain_len       = chain_len_q;
    cfg_q.pattern_count   = pattern_count_q;
    cfg_q.interval_len    = interval_len_q;
    cfg_q.reseed_start    = reseed_start_q;
    cfg_q.reseed_period   = reseed_period_q;
    cfg_q.seed_count      = seed_count_cfg_q;
    cfg_q.mask_ranges     = mask_ranges_q;
    cfg_q.cc_timeout      = cc_timeout_q;
    cfg_q.quiesce_timeout = quiesce_timeout_q;
    cfg_q.reset_timeout   = reset_timeout_q;
    cfg_q.holdoff         = holdoff_q;
  end

  // Update status and interrupts
  // A new event beats a W1C clear of the same bit in the same cycle.
  always_comb begin
    done_d         = done_q;
    pass_d         = pass_q;
    cfg_err_d      = cfg_err_q;
    aborted_d      = aborted_q;
    timeout_d      = timeout_q;
    abort_src_d    = abort_src_q;
    seed_overrun_d = seed_overrun_q;
    irq_status_d   = irq_status_q;

    if (start_go) begin
      done_d         = 1'b0;
      pass_d         = 1'b0;
      cfg_err_d      = 1'b0;
      aborted_d      = 1'b0;
      timeout_d      = '0;
      abort_src_d    = '0;
      seed_overrun_d = 1'b0;
    end
    if (cfg_error) cfg_err_d = 1'b1;

    if (cc_timeout_i) timeout_d.cc_timeout = 1'b1;
    if (quiesce_timeout_i) timeout_d.quiesce_timeout = 1'b1;
    if (reset_timeout_i) timeout_d.reset_timeout = 1'b1;

    if (active && !run_end_i) begin
      if (abort_req && !tap_i) abort_src_d.apb = 1'b1;
      if (abort_req && tap_i) abort_src_d.tap = 1'b1;
      if (part_abort_i) abort_src_d.part_reset = 1'b1;
      if (cc_timeout_i) abort_src_d.cc_timeout = 1'b1;
    end

    if (run_end_i) begin
      done_d    = 1'b1;
      aborted_d = abort_taken_q;
      pass_d    = !fail_now && !abort_taken_q && (timeout_d == '0);
    end

    if (tap_seed_drop_i || tap_overrun_i) seed_overrun_d = 1'b1;

    if (write_select[WordIrqStatus]) begin
      irq_status_d = irq_status_q & ~(access_i.wdata[IrqWidth-1:0] &{IrqWidth{low_byte}});
    end
    if (run_end_i) irq_status_d[IrqDone] = 1'b1;
    if (diag_fail_i) irq_status_d[IrqFail] = 1'b1;
    if (cfg_error || cc_timeout_i || quiesce_timeout_i || reset_timeout_i) begin
      irq_status_d[IrqError] = 1'b1;
    end
  end

  // Start table accesses
  // A table write with no byte strobe ends at once and touches nothing.
  // Address, data and strobes go to the tables straight from the access,
  // which its requester holds until the table answers.
  assign tbl_busy = |tbl_req_q;
  assign tbl_go = valid_i && in_table && !access_error && !(access_i.write && access_i.strb == '0);
  assign tbl_ack[TableGolden] = golden_tbl_rsp_i.ack;
  assign tbl_ack[TableSeed] = seed_tbl_rsp_i.ack;
  assign tbl_ack[TableMask] = mask_tbl_rsp_i.ack;
  assign tbl_done = |(tbl_req_q & tbl_ack);

  always_comb begin
    tbl_rdata = '0;
    if (!access_i.write) begin
      if (tbl_req_q[TableGolden]) tbl_rdata |= golden_tbl_rsp_i.rdata;
      if (tbl_req_q[TableSeed]) tbl_rdata |= seed_tbl_rsp_i.rdata;
      if (tbl_req_q[TableMask]) tbl_rdata |= mask_tbl_rsp_i.rdata;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tbl_req_q <= '0;
    end else if (tbl_go) begin
      tbl_req_q[TableGolden] <= in_golden;
      tbl_req_q[TableSeed]   <= in_seed;
      tbl_req_q[TableMask]   <= in_mask;
    end else if (tbl_done) begin
      tbl_req_q <= '0;
    end
  end

  assign tbl_req_o = tbl_req_q;

  // Answer the access
  assign done_o = (valid_i && !tbl_go) || tbl_done;
  assign error_o = valid_i && access_error;
  assign rdata_o = tbl_done ? tbl_rdata
                 : (valid_i && !access_i.write && !access_error) ? reg_rdata : '0;

  // Register control and status
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q   <= '0;
      irq_status_q   <= '0;
      start_q        <= 1'b0;
      abort_q        <= 1'b0;
      run_q          <= 1'b0;
      abort_taken_q  <= 1'b0;
      irq_q          <= 1'b0;
      bist_fail_q    <= 1'b0;
      done_q         <= 1'b0;
      pass_q         <= 1'b0;
      cfg_err_q      <= 1'b0;
      aborted_q      <= 1'b0;
      timeout_q      <= '0;
      abort_src_q    <= '0;
      seed_overrun_q <= 1'b0;
      cmd_count_q    <= '0;
      seed_count_q   <= '0;
    end else begin
      irq_enable_q   <= irq_enable_d;
      irq_status_q   <= irq_status_d;
      start_q        <= start_go;
      abort_q        <= abort_d;
      run_q          <= start_q || (run_q && !run_end_i);
      abort_taken_q  <= !start_go && (abort_taken_q || abort_any);
      irq_q          <= |(irq_status_d & irq_enable_d);
      bist_fail_q    <= done_d && !pass_d;
      done_q         <= done_d;
      pass_q         <= pass_d;
      cfg_err_q      <= cfg_err_d;
      aborted_q      <= aborted_d;
      timeout_q      <= timeout_d;
      abort_src_q    <= abort_src_d;
      seed_overrun_q <= seed_overrun_d;
      cmd_count_q    <= (start_q ? '0 : cmd_count_q) + TapCountWidth'(done_o && tap_i);
      seed_count_q   <= (start_q ? '0 : seed_count_q) + SeedCountWidth'(tap_seed_accept_i);
    end
  end

  assign cfg_o            = cfg_q;
  assign start_o          = start_q;
  assign abort_o          = abort_q;
  assign irq_o            = irq_q;
  assign bist_done_o      = done_q;
  assign bist_fail_o      = bist_fail_q;
  assign tap_cmd_count_o  = cmd_count_q;
  assign tap_seed_count_o = seed_count_q;

  /* verilator lint_off SYNCASYNCNET */

  // Check table handshakes
  `KL_ASSERT(TableOneAtATime_A, $onehot0(tbl_req_q), clk_i, rst_ni)
  `KL_ASSERT(TableNoNewAccess_A, tbl_busy |-> !valid_i, clk_i, rst_ni)
  `KL_ASSERT(TableHold_A, tbl_busy && !tbl_done |=> tbl_busy && $stable(tbl_addr_o) && $stable
                          (access_i.write) && $stable(access_i.wdata) && $stable(access_i.strb),
             clk_i, rst_ni)
  `KL_ASSERT(TableDrop_A, tbl_done |=> !tbl_busy, clk_i, rst_ni)
  `KL_ASSERT(TableIdleOnly_A, $rose(tbl_busy) |-> !part_busy_i, clk_i, rst_ni)
  `KL_ASSERT(GoldenAckWithReq_A, golden_tbl_rsp_i.ack |-> tbl_req_q[TableGolden], clk_i, rst_ni)
  `KL_ASSERT(SeedAckWithReq_A, seed_tbl_rsp_i.ack |-> tbl_req_q[TableSeed], clk_i, rst_ni)
  `KL_ASSERT(MaskAckWithReq_A, mask_tbl_rsp_i.ack |-> tbl_req_q[TableMask], clk_i, rst_ni)

  // Check run control
  `KL_ASSERT(StartWhenIdle_A, start_o |-> !part_busy_i && !run_q, clk_i, rst_ni)
  `KL_ASSERT(StartIsPulse_A, start_o |=> !start_o, clk_i, rst_ni)
  `KL_ASSERT(AbortInRun_A, abort_o |-> run_q, clk_i, rst_ni)
  `KL_ASSERT(AbortOncePerRun_A, abort_o |-> abort_taken_q && !$past(abort_taken_q), clk_i, rst_ni)
  `KL_ASSERT(ConfigStable_A, run_q || start_q |=> $stable(cfg_q), clk_i, rst_ni)
  `KL_ASSERT(IrqMatches_A, irq_o == |(irq_status_q & irq_enable_q), clk_i, rst_ni)
  `KL_ASSERT(FailMatches_A, bist_fail_o == (done_q && !pass_q), clk_i, rst_ni)
  `KL_COVER(AbortDuringAbort_C, abort_any && abort_taken_q, clk_i, rst_ni)
  `KL_COVER(ClearMeetsEvent_C, write_select[WordIrqStatus] && run_end_i, clk_i, rst_ni)

  /* verilator lint_on SYNCASYNCNET */

endmodule
