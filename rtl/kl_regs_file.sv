// Register file, run control and table windows

`include "kl_assert.svh"

module kl_regs_file
  import kl_pkg::*;
  import kl_regs_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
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
    output kl_tbl_req_t                          seed_tbl_req_o,
    input  kl_tbl_rsp_t                          seed_tbl_rsp_i,
    output kl_tbl_req_t                          mask_tbl_req_o,
    input  kl_tbl_rsp_t                          mask_tbl_rsp_i,
    output kl_tbl_req_t                          golden_tbl_req_o,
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
  localparam int unsigned WindowLsb = 9;
  localparam int unsigned MaskWindowLsb = 11;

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
  kl_cfg_t                            cfg_q;
  kl_cfg_t                            cfg_d;
  logic          [      IrqWidth-1:0] irq_enable_q;
  logic          [      IrqWidth-1:0] irq_enable_d;
  logic          [      IrqWidth-1:0] irq_status_q;
  logic          [      IrqWidth-1:0] irq_status_d;
  logic                               start_q;
  logic                               abort_q;
  logic                               abort_d;
  logic                               run_q;
  logic                               abort_taken_q;
  logic                               irq_q;
  logic                               bist_fail_q;

  // Status state
  logic                               done_q;
  logic                               done_d;
  logic                               pass_q;
  logic                               pass_d;
  logic                               cfg_err_q;
  logic                               cfg_err_d;
  logic                               aborted_q;
  logic                               aborted_d;
  kl_err_t                            timeout_q;
  kl_err_t                            timeout_d;
  kl_abort_src_t                      abort_src_q;
  kl_abort_src_t                      abort_src_d;
  logic                               seed_overrun_q;
  logic                               seed_overrun_d;
  logic          [ TapCountWidth-1:0] cmd_count_q;
  logic          [SeedCountWidth-1:0] seed_count_q;

  // Table window state
  logic                               golden_req_q;
  logic                               seed_req_q;
  logic                               mask_req_q;
  logic                               tbl_write_q;
  logic          [TableAddrWidth-1:0] tbl_addr_q;
  logic          [  ApbDataWidth-1:0] tbl_wdata_q;
  logic          [     StrbWidth-1:0] tbl_strb_q;
  logic                               tbl_busy;
  logic                               tbl_done;
  logic          [  ApbDataWidth-1:0] tbl_rdata;

  // Access decode
  logic          [  ApbAddrWidth-1:0] word_addr;
  logic                               in_golden;
  logic                               in_seed;
  logic                               in_mask;
  logic                               in_table;
  logic          [TableAddrWidth-1:0] table_addr;
  logic                               reg_hit;
  logic                               reg_read_only;
  logic                               reg_locked;
  logic          [  ApbDataWidth-1:0] reg_rdata;
  logic                               lock;
  logic                               active;
  logic                               low_byte;
  logic                               ctrl_start;
  logic                               ctrl_abort;
  logic                               access_error;
  logic                               write_en;
  logic                               tbl_go;
  logic                               start_req;
  logic                               start_go;
  logic                               cfg_error;
  logic                               abort_req;
  logic                               abort_any;
  logic                               illegal;
  logic                               fail_now;
  logic          [  ApbDataWidth-1:0] merged;
  status_reg_t                        status_word;
  mode_reg_t                          mode_word;
  // The reserved bits of MODE are dropped on a write.
  /* verilator lint_off UNUSEDSIGNAL */
  mode_reg_t                          mode_new;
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

  // Decode the address
  assign word_addr = {access_i.addr[ApbAddrWidth-1:WordLsb], WordLsb'(0)};
  assign in_golden = access_i.addr[ApbAddrWidth-1:WindowLsb] == WinGoldenBase[ApbAddrWidth-1:WindowLsb];
  assign in_seed = access_i.addr[ApbAddrWidth-1:WindowLsb] == WinSeedBase[ApbAddrWidth-1:WindowLsb];
  assign in_mask = access_i.addr[ApbAddrWidth-1:MaskWindowLsb]
                   == WinMaskBase[ApbAddrWidth-1:MaskWindowLsb];
  assign in_table = in_golden || in_seed || in_mask;
  assign table_addr = in_mask ? access_i.addr[MaskWindowLsb-1:WordLsb]
                              : TableAddrWidth'(access_i.addr[WindowLsb-1:WordLsb]);

  assign lock = part_busy_i || run_q || start_q;
  assign active = run_q || start_q;
  assign fail_now = |diag_status_i.fail_map;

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
    reg_hit       = 1'b1;
    reg_read_only = 1'b0;
    reg_locked    = 1'b0;
    reg_rdata     = '0;
    case (word_addr)
      RegId: begin
        reg_read_only = 1'b1;
        reg_rdata     = BlockId;
      end
      RegCtrl:      reg_rdata = '0;
      RegStatus: begin
        reg_read_only = 1'b1;
        reg_rdata     = status_word;
      end
      RegIrqEnable: reg_rdata = ApbDataWidth'(irq_enable_q);
      RegIrqStatus: reg_rdata = ApbDataWidth'(irq_status_q);
      RegMode: begin
        reg_locked = 1'b1;
        reg_rdata  = mode_word;
      end
      RegChainLen: begin
        reg_locked = 1'b1;
        reg_rdata  = ApbDataWidth'(cfg_q.chain_len);
      end
      RegPatternCount: begin
        reg_locked = 1'b1;
        reg_rdata  = ApbDataWidth'(cfg_q.pattern_count);
      end
      RegIntervalLen: begin
        reg_locked = 1'b1;
        reg_rdata  = ApbDataWidth'(cfg_q.interval_len);
      end
      RegReseedStart: begin
        reg_locked = 1'b1;
        reg_rdata  = ApbDataWidth'(cfg_q.reseed_start);
      end
      RegReseedPeriod: begin
        reg_locked = 1'b1;
        reg_rdata  = ApbDataWidth'(cfg_q.reseed_period);
      end
      RegSeedCount: begin
        reg_locked = 1'b1;
        reg_rdata  = ApbDataWidth'(cfg_q.seed_count);
      end
      RegMaskRanges: begin
        reg_locked = 1'b1;
        reg_rdata  = ApbDataWidth'(cfg_q.mask_ranges);
      end
      RegCcTimeout: begin
        reg_locked = 1'b1;
        reg_rdata  = ApbDataWidth'(cfg_q.cc_timeout);
      end
      RegQuiesceTimeout: begin
        reg_locked = 1'b1;
        reg_rdata  = ApbDataWidth'(cfg_q.quiesce_timeout);
      end
      RegResetTimeout: begin
        reg_locked = 1'b1;
        reg_rdata  = ApbDataWidth'(cfg_q.reset_timeout);
      end
      RegHoldoff: begin
        reg_locked = 1'b1;
        reg_rdata  = ApbDataWidth'(cfg_q.holdoff);
      end
      RegFailMapLo: begin
        reg_read_only = 1'b1;
        reg_rdata     = diag_status_i.fail_map[HalfWidth-1:0];
      end
      RegFailMapHi: begin
        reg_read_only = 1'b1;
        reg_rdata     = diag_status_i.fail_map[MaxIntervals-1:HalfWidth];
      end
      RegFirstFail: begin
        reg_read_only             = 1'b1;
        reg_rdata                 = ApbDataWidth'(diag_status_i.first_fail);
        reg_rdata[FirstFailValid] = diag_status_i.first_fail_valid;
      end
      RegLastSigLo: begin
        reg_read_only = 1'b1;
        reg_rdata     = diag_status_i.last_signature[HalfWidth-1:0];
      end
      RegLastSigHi: begin
        reg_read_only = 1'b1;
        reg_rdata     = diag_status_i.last_signature[SigWidth-1:HalfWidth];
      end
      RegPatternsDone: begin
        reg_read_only = 1'b1;
        reg_rdata     = ApbDataWidth'(patterns_done_i);
      end
      RegTapCmdCount: begin
        reg_read_only = 1'b1;
        reg_rdata     = ApbDataWidth'(cmd_count_q);
      end
      RegTapSeedCount: begin
        reg_read_only = 1'b1;
        reg_rdata     = ApbDataWidth'(seed_count_q);
      end
      RegSeedFifo: begin
        reg_read_only = 1'b1;
        reg_rdata     = ApbDataWidth'(fifo_level_i);
      end
      default:      reg_hit = 1'b0;
    endcase
    if (in_table) reg_hit = 1'b0;
  end

  // Sort out errors
  assign low_byte   = access_i.strb[CtrlStart/8];
  assign ctrl_start = access_i.wdata[CtrlStart];
  assign ctrl_abort = access_i.wdata[CtrlAbort];

  always_comb begin
    access_error = 1'b0;
    if (!in_table && !reg_hit) access_error = 1'b1;
    if (in_table && lock) access_error = 1'b1;
    if (access_i.write && reg_hit && reg_read_only) access_error = 1'b1;
    if (access_i.write && reg_hit && reg_locked && lock) access_error = 1'b1;
    if (access_i.write && word_addr == RegCtrl && low_byte && ctrl_start) begin
      if (lock && !ctrl_abort) access_error = 1'b1;
      if (!lock && ctrl_abort) access_error = 1'b1;
    end
  end

  assign write_en = valid_i && access_i.write && !access_error;
  assign merged = merge_bytes(reg_rdata, access_i.wdata, access_i.strb);
  assign mode_new = merged;

  // Decode control writes
  assign start_req = write_en && word_addr == RegCtrl && low_byte && ctrl_start && !ctrl_abort;
  assign start_go = start_req && !illegal;
  assign cfg_error = start_req && illegal;
  assign abort_req = write_en && word_addr == RegCtrl && low_byte && ctrl_abort && lock;

  // Take aborts, one pulse per run
  // Sources that arrive while the abort is handled only record themselves.
  assign abort_any = active && !run_end_i && (abort_req || part_abort_i || cc_timeout_i);
  assign abort_d = abort_any && !abort_taken_q;

  // Write configuration registers
  always_comb begin
    cfg_d        = cfg_q;
    irq_enable_d = irq_enable_q;
    if (write_en) begin
      case (word_addr)
        RegIrqEnable: irq_enable_d = merged[IrqWidth-1:0];
        RegMode: begin
          cfg_d.shift_rate   = mode_new.shift_rate;
          cfg_d.capture_mode = mode_new.capture_mode;
          cfg_d.seed_source  = mode_new.seed_source;
          cfg_d.diag_mode    = mode_new.diag_mode;
          cfg_d.se_settle    = mode_new.se_settle;
        end
        RegChainLen: cfg_d.chain_len = merged[LenWidth-1:0];
        RegPatternCount: cfg_d.pattern_count = merged[PatWidth-1:0];
        RegIntervalLen: cfg_d.interval_len = merged[PatWidth-1:0];
        RegReseedStart: cfg_d.reseed_start = merged[PatWidth-1:0];
        RegReseedPeriod: cfg_d.reseed_period = merged[PatWidth-1:0];
        RegSeedCount: cfg_d.seed_count = merged[PatWidth-1:0];
        RegMaskRanges: cfg_d.mask_ranges = merged[MaskRangesWidth-1:0];
        RegCcTimeout: cfg_d.cc_timeout = merged[TimeoutWidth-1:0];
        RegQuiesceTimeout: cfg_d.quiesce_timeout = merged[TimeoutWidth-1:0];
        RegResetTimeout: cfg_d.reset_timeout = merged[TimeoutWidth-1:0];
        RegHoldoff: cfg_d.holdoff = merged[HoldoffWidth-1:0];
        default: ;
      endcase
    end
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

    if (write_en && word_addr == RegIrqStatus) begin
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
  assign tbl_busy = golden_req_q || seed_req_q || mask_req_q;
  assign tbl_go = valid_i && in_table && !access_error && !(access_i.write && access_i.strb == '0);

  always_comb begin
    tbl_done  = 1'b0;
    tbl_rdata = '0;
    if (golden_req_q && golden_tbl_rsp_i.ack) begin
      tbl_done  = 1'b1;
      tbl_rdata = golden_tbl_rsp_i.rdata;
    end
    if (seed_req_q && seed_tbl_rsp_i.ack) begin
      tbl_done  = 1'b1;
      tbl_rdata = seed_tbl_rsp_i.rdata;
    end
    if (mask_req_q && mask_tbl_rsp_i.ack) begin
      tbl_done  = 1'b1;
      tbl_rdata = mask_tbl_rsp_i.rdata;
    end
    if (tbl_write_q) tbl_rdata = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      golden_req_q <= 1'b0;
      seed_req_q   <= 1'b0;
      mask_req_q   <= 1'b0;
      tbl_write_q  <= 1'b0;
      tbl_addr_q   <= '0;
      tbl_wdata_q  <= '0;
      tbl_strb_q   <= '0;
    end else if (tbl_go) begin
      golden_req_q <= in_golden;
      seed_req_q   <= in_seed;
      mask_req_q   <= in_mask;
      tbl_write_q  <= access_i.write;
      tbl_addr_q   <= table_addr;
      tbl_wdata_q  <= access_i.wdata;
      tbl_strb_q   <= access_i.strb;
    end else if (tbl_done) begin
      golden_req_q <= 1'b0;
      seed_req_q   <= 1'b0;
      mask_req_q   <= 1'b0;
    end
  end

  always_comb begin
    golden_tbl_req_o.req   = golden_req_q;
    golden_tbl_req_o.write = tbl_write_q;
    golden_tbl_req_o.addr  = tbl_addr_q;
    golden_tbl_req_o.wdata = tbl_wdata_q;
    golden_tbl_req_o.strb  = tbl_strb_q;
    seed_tbl_req_o         = golden_tbl_req_o;
    seed_tbl_req_o.req     = seed_req_q;
    mask_tbl_req_o         = golden_tbl_req_o;
    mask_tbl_req_o.req     = mask_req_q;
  end

  // Answer the access
  assign done_o = (valid_i && !tbl_go) || tbl_done;
  assign error_o = valid_i && access_error;
  assign rdata_o = tbl_done ? tbl_rdata
                 : (valid_i && !access_i.write && !access_error) ? reg_rdata : '0;

  // Register control and status
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q                 <= '0;
      cfg_q.se_settle       <= 2'd1;
      cfg_q.chain_len       <= LenWidth'(1);
      cfg_q.pattern_count   <= PatWidth'(1);
      cfg_q.interval_len    <= PatWidth'(1);
      cfg_q.reseed_period   <= PatWidth'(1);
      cfg_q.seed_count      <= PatWidth'(1);
      cfg_q.mask_ranges     <= MaskRangesWidth'(1);
      cfg_q.cc_timeout      <= CcTimeoutReset;
      cfg_q.quiesce_timeout <= PartTimeoutReset;
      cfg_q.reset_timeout   <= PartTimeoutReset;
      cfg_q.holdoff         <= HoldoffReset;
      irq_enable_q          <= '0;
      irq_status_q          <= '0;
      start_q               <= 1'b0;
      abort_q               <= 1'b0;
      run_q                 <= 1'b0;
      abort_taken_q         <= 1'b0;
      irq_q                 <= 1'b0;
      bist_fail_q           <= 1'b0;
      done_q                <= 1'b0;
      pass_q                <= 1'b0;
      cfg_err_q             <= 1'b0;
      aborted_q             <= 1'b0;
      timeout_q             <= '0;
      abort_src_q           <= '0;
      seed_overrun_q        <= 1'b0;
      cmd_count_q           <= '0;
      seed_count_q          <= '0;
    end else begin
      cfg_q          <= cfg_d;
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
  `KL_ASSERT(TableOneAtATime_A, $onehot0({golden_req_q, seed_req_q, mask_req_q}), clk_i, rst_ni)
  `KL_ASSERT(TableNoNewAccess_A, tbl_busy |-> !valid_i, clk_i, rst_ni)
  `KL_ASSERT(TableHold_A, tbl_busy && !tbl_done |=> tbl_busy && $stable(tbl_addr_q) && $stable
                          (tbl_write_q) && $stable(tbl_wdata_q), clk_i, rst_ni)
  `KL_ASSERT(TableDrop_A, tbl_done |=> !tbl_busy, clk_i, rst_ni)
  `KL_ASSERT(TableIdleOnly_A, $rose(tbl_busy) |-> !part_busy_i, clk_i, rst_ni)
  `KL_ASSERT(GoldenAckWithReq_A, golden_tbl_rsp_i.ack |-> golden_req_q, clk_i, rst_ni)
  `KL_ASSERT(SeedAckWithReq_A, seed_tbl_rsp_i.ack |-> seed_req_q, clk_i, rst_ni)
  `KL_ASSERT(MaskAckWithReq_A, mask_tbl_rsp_i.ack |-> mask_req_q, clk_i, rst_ni)

  // Check run control
  `KL_ASSERT(StartWhenIdle_A, start_o |-> !part_busy_i && !run_q, clk_i, rst_ni)
  `KL_ASSERT(StartIsPulse_A, start_o |=> !start_o, clk_i, rst_ni)
  `KL_ASSERT(AbortInRun_A, abort_o |-> run_q, clk_i, rst_ni)
  `KL_ASSERT(AbortOncePerRun_A, abort_o |-> abort_taken_q && !$past(abort_taken_q), clk_i, rst_ni)
  `KL_ASSERT(ConfigStable_A, run_q || start_q |=> $stable(cfg_q), clk_i, rst_ni)
  `KL_ASSERT(IrqMatches_A, irq_o == |(irq_status_q & irq_enable_q), clk_i, rst_ni)
  `KL_ASSERT(FailMatches_A, bist_fail_o == (done_q && !pass_q), clk_i, rst_ni)
  `KL_COVER(AbortDuringAbort_C, abort_any && abort_taken_q, clk_i, rst_ni)
  `KL_COVER(ClearMeetsEvent_C, write_en && word_addr == RegIrqStatus && run_end_i, clk_i, rst_ni)

  /* verilator lint_on SYNCASYNCNET */

endmodule
