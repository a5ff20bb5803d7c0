// Konya-LBIST test plan cover points

module kl_cover;
  import kl_pkg::*;

  typedef enum int unsigned {
    AbortApbEntry,
    AbortApbScan,
    AbortApbExit,
    AbortTapEntry,
    AbortTapScan,
    AbortTapExit,
    AbortPartEntry,
    AbortPartScan,
    AbortPartExit,
    AbortCcScan,
    AbortOther
  } abort_case_e;

  typedef enum int unsigned {
    ErrIllegalConfig,
    ErrStartBusy,
    ErrConfigBusy,
    ErrTableBusy,
    ErrUnmapped,
    ErrReadOnly,
    ErrQuiesceTimeout,
    ErrCcTimeout,
    ErrResetTimeout,
    ErrPartReset,
    ErrPartResetPair,
    ErrSeedFifoFull,
    ErrCommandInFlight,
    ErrSeedFifoEmpty,
    ErrTapInCoreReset
  } error_case_e;

  typedef enum int unsigned {
    FifoEmptySeedDue,
    FifoFullPushWaiting
  } fifo_case_e;

  typedef enum int unsigned {
    SwitchIntervalEnd,
    SwitchReseed,
    SwitchLastPattern
  } switch_case_e;

  typedef enum int unsigned {
    ResetCoreInRun,
    ResetCoreInApb,
    ResetTckInScan,
    ResetTckInCommand
  } reset_case_e;

  logic clk;
  logic tck;
  kl_cfg_t cfg;
  phase_e phase;

  assign clk   = kl_tb.clk;
  assign tck   = kl_tb.tck;
  assign cfg   = kl_tb.u_dut.cfg;
  assign phase = kl_tb.u_dut.part_phase;

  // Sampled values
  rate_e shift_rate;
  capture_e capture_mode;
  logic [1:0] se_settle;
  logic [LenWidth-1:0] chain_len;
  diag_mode_e diag_mode;
  abort_case_e abort_case;
  error_case_e error_case;
  fifo_case_e fifo_case;
  switch_case_e switch_case;
  reset_case_e reset_case;

  covergroup scan_cg;
    rate: coverpoint shift_rate {
      bins full = {RateFull}; bins half = {RateHalf}; bins quarter = {RateQuarter};
    }
    capture: coverpoint capture_mode {bins single = {CaptureStuck}; bins pair = {CaptureLoc};}
    settle: coverpoint se_settle {bins s1 = {1}; bins s2 = {2}; bins s3 = {3};}
    length: coverpoint chain_len {bins l1 = {1}; bins l8 = {8}; bins l512 = {512};}
    rate_x_capture: cross rate, capture;
    rate_x_settle: cross rate, settle;
  endgroup

  covergroup diag_cg;
    mode: coverpoint diag_mode {bins compare = {DiagCompare}; bins dump = {DiagDump};}
  endgroup

  covergroup abort_cg;
    source_phase: coverpoint abort_case {
      bins apb_entry = {AbortApbEntry};
      bins apb_scan = {AbortApbScan};
      bins apb_exit = {AbortApbExit};
      bins tap_entry = {AbortTapEntry};
      bins tap_scan = {AbortTapScan};
      bins tap_exit = {AbortTapExit};
      bins part_entry = {AbortPartEntry};
      bins part_scan = {AbortPartScan};
      bins part_exit = {AbortPartExit};
      bins cc_scan = {AbortCcScan};
    }
  endgroup

  covergroup error_cg;
    error: coverpoint error_case {
      bins illegal_config = {ErrIllegalConfig};
      bins start_busy = {ErrStartBusy};
      bins config_busy = {ErrConfigBusy};
      bins table_busy = {ErrTableBusy};
      bins unmapped = {ErrUnmapped};
      bins read_only = {ErrReadOnly};
      bins quiesce_timeout = {ErrQuiesceTimeout};
      bins cc_timeout = {ErrCcTimeout};
      bins reset_timeout = {ErrResetTimeout};
      bins part_reset = {ErrPartReset};
      bins part_reset_pair = {ErrPartResetPair};
      bins seed_fifo_full = {ErrSeedFifoFull};
      bins command_in_flight = {ErrCommandInFlight};
      bins seed_fifo_empty = {ErrSeedFifoEmpty};
      bins tap_in_core_reset = {ErrTapInCoreReset};
    }
  endgroup

  covergroup fifo_cg;
    state: coverpoint fifo_case {
      bins empty_seed_due = {FifoEmptySeedDue}; bins full_push_waiting = {FifoFullPushWaiting};
    }
  endgroup

  covergroup switch_cg;
    boundary: coverpoint switch_case {
      bins interval_end = {SwitchIntervalEnd};
      bins reseed = {SwitchReseed};
      bins last_pattern = {SwitchLastPattern};
    }
  endgroup

  covergroup reset_cg;
    alone: coverpoint reset_case {
      bins core_in_run = {ResetCoreInRun};
      bins core_in_apb = {ResetCoreInApb};
      bins tck_in_scan = {ResetTckInScan};
      bins tck_in_command = {ResetTckInCommand};
    }
  endgroup

  scan_cg   scan_cov = new;
  diag_cg   diag_cov = new;
  abort_cg  abort_cov = new;
  error_cg  error_cov = new;
  fifo_cg   fifo_cov = new;
  switch_cg switch_cov = new;
  reset_cg  reset_cov = new;

  function automatic void error_seen(input error_case_e value);
    error_case = value;
    error_cov.sample();
  endfunction

  function automatic void fifo_seen(input fifo_case_e value);
    fifo_case = value;
    fifo_cov.sample();
  endfunction

  function automatic void switch_seen(input switch_case_e value);
    switch_case = value;
    switch_cov.sample();
  endfunction

  function automatic void reset_seen(input reset_case_e value);
    reset_case = value;
    reset_cov.sample();
  endfunction

  function automatic abort_case_e abort_of(input int unsigned source, input phase_e at);
    case ({
      source[1:0], at
    })
      {2'd0, PhaseEntry} : return AbortApbEntry;
      {2'd0, PhaseScan} : return AbortApbScan;
      {2'd0, PhaseExit} : return AbortApbExit;
      {2'd1, PhaseEntry} : return AbortTapEntry;
      {2'd1, PhaseScan} : return AbortTapScan;
      {2'd1, PhaseExit} : return AbortTapExit;
      {2'd2, PhaseEntry} : return AbortPartEntry;
      {2'd2, PhaseScan} : return AbortPartScan;
      {2'd2, PhaseExit} : return AbortPartExit;
      {2'd3, PhaseScan} : return AbortCcScan;
      default: return AbortOther;
    endcase
  endfunction

  function automatic void abort_seen(input int unsigned source);
    abort_case = abort_of(source, phase);
    abort_cov.sample();
  endfunction

  // Register map as the specification gives it
  function automatic bit in_table(input logic [ApbAddrWidth-1:0] addr);
    return (addr >= WinGoldenBase && addr < 12'h600) || addr >= WinMaskBase;
  endfunction

  function automatic bit is_register(input logic [ApbAddrWidth-1:0] addr);
    return {addr[ApbAddrWidth-1:2], 2'b00} <= RegSeedFifo;
  endfunction

  function automatic bit is_read_only(input logic [ApbAddrWidth-1:0] addr);
    logic [ApbAddrWidth-1:0] word = {addr[ApbAddrWidth-1:2], 2'b00};
    return word == RegId || word == RegStatus || (word >= RegFailMapLo && word <= RegSeedFifo);
  endfunction

  function automatic bit is_locked(input logic [ApbAddrWidth-1:0] addr);
    logic [ApbAddrWidth-1:0] word = {addr[ApbAddrWidth-1:2], 2'b00};
    return word >= RegMode && word <= RegHoldoff;
  endfunction

  // Scan settings at every capture request
  logic cc_req_q = 1'b0;

  always @(posedge clk) begin
    cc_req_q <= kl_tb.cc_req;
    if (kl_tb.cc_req && !cc_req_q) begin
      shift_rate = cfg.shift_rate;
      capture_mode = cfg.capture_mode;
      se_settle = cfg.se_settle;
      chain_len = cfg.chain_len;
      scan_cov.sample();
    end
  end

  // Completed runs by diagnosis mode
  always @(posedge clk) begin
    if (kl_tb.rst_n && kl_tb.u_dut.seq_done) begin
      diag_mode = cfg.diag_mode;
      diag_cov.sample();
    end
  end

  // Register accesses that end in an error, and refused STARTs
  logic start_written = 1'b0;

  always @(posedge clk) begin
    logic [ApbAddrWidth-1:0] addr;
    logic write;
    logic [31:0] wdata;
    addr  = kl_tb.u_dut.u_regs.access.addr;
    write = kl_tb.u_dut.u_regs.access.write;
    wdata = kl_tb.u_dut.u_regs.access.wdata;

    if (start_written && !kl_tb.u_dut.run_start) begin
      error_seen(ErrIllegalConfig);
    end
    start_written <= 1'b0;

    if (kl_tb.rst_n && kl_tb.u_dut.u_regs.access_valid && kl_tb.u_dut.u_regs.access_done) begin
      if (kl_tb.u_dut.u_regs.access_error) begin
        if (!is_register(addr) && !in_table(addr)) begin
          error_seen(ErrUnmapped);
        end else if (write && is_read_only(addr)) begin
          error_seen(ErrReadOnly);
        end else if (write && addr[ApbAddrWidth-1:2] == RegCtrl[ApbAddrWidth-1:2] && wdata[0] &&
                     !wdata[1] && kl_tb.u_dut.part_busy) begin
          error_seen(ErrStartBusy);
        end else if (write && is_locked(addr) && kl_tb.u_dut.part_busy) begin
          error_seen(ErrConfigBusy);
        end else if (in_table(addr) && kl_tb.u_dut.part_busy) begin
          error_seen(ErrTableBusy);
        end
      end else if (write && addr[ApbAddrWidth-1:2] == RegCtrl[ApbAddrWidth-1:2] && wdata[0] &&
                   !wdata[1] && !kl_tb.u_dut.part_busy) begin
        start_written <= 1'b1;
      end

      // Abort written while a run is in progress
      if (write && addr[ApbAddrWidth-1:2] == RegCtrl[ApbAddrWidth-1:2] && wdata[1] &&
          kl_tb.u_dut.part_busy && !kl_tb.u_dut.u_regs.access_error) begin
        abort_seen(kl_tb.u_dut.u_regs.access_tap ? 1 : 0);
      end
    end
  end

  // Aborts and timeouts reported by the units
  logic part_reset_q = 1'b0;

  always @(posedge clk) begin
    part_reset_q <= kl_tb.part_reset;
    if (kl_tb.rst_n) begin
      if (kl_tb.u_dut.part_abort) begin
        abort_seen(2);
        error_seen(ErrPartReset);
      end
      if (kl_tb.u_dut.cc_timeout) begin
        abort_seen(3);
        error_seen(ErrCcTimeout);
      end
      if (kl_tb.u_dut.quiesce_timeout) error_seen(ErrQuiesceTimeout);
      if (kl_tb.u_dut.reset_timeout) error_seen(ErrResetTimeout);
      if (kl_tb.part_reset && !part_reset_q && kl_tb.cc_req && kl_tb.cc_loc &&
          kl_tb.u_dut.part_busy) begin
        error_seen(ErrPartResetPair);
      end
    end
  end

  // TAP seed FIFO
  logic seed_wait_q = 1'b0;
  logic seed_wait;

  assign seed_wait = kl_tb.u_dut.u_seq.event_pending_q && kl_tb.u_dut.seq_event.reseed &&
      !kl_tb.u_dut.seed_ready && kl_tb.u_dut.fifo_level == '0 && cfg.seed_source == SeedTap &&
      kl_tb.scan_mode;

  always @(posedge clk) begin
    seed_wait_q <= seed_wait;
    if (kl_tb.rst_n) begin
      if (seed_wait && !seed_wait_q) begin
        fifo_seen(FifoEmptySeedDue);
        error_seen(ErrSeedFifoEmpty);
      end
      if (kl_tb.u_dut.seed_push && !kl_tb.u_dut.seed_push_ack &&
          kl_tb.u_dut.fifo_level == FifoLevelWidth'(FifoSeeds)) begin
        fifo_seen(FifoFullPushWaiting);
      end
      if (kl_tb.u_dut.seed_push_drop) error_seen(ErrSeedFifoFull);
    end
  end

  // Mask range switches by the kind of boundary they fall on
  always @(posedge clk) begin
    kl_event_t boundary;
    boundary = kl_tb.u_dut.seq_event;
    if (kl_tb.rst_n && kl_tb.u_dut.u_xmask.swap) begin
      if (cfg.interval_len != '0 && boundary.unload_pattern % cfg.interval_len == '0) begin
        switch_seen(SwitchIntervalEnd);
      end
      if (boundary.reseed) switch_seen(SwitchReseed);
      if (boundary.unload_pattern + 1'b1 == cfg.pattern_count) switch_seen(SwitchLastPattern);
    end
  end

  // Access TDR seen at the ports: captured status and shifted command
  logic [TdrWidth-1:0] tap_captured;
  logic [TdrWidth-1:0] tap_shifted;
  int unsigned tap_bit = 0;
  int unsigned since_command = 1000;

  always @(posedge tck) begin
    if (since_command < 1000) since_command++;
    if (kl_tb.tap_sel_access) begin
      if (kl_tb.tap_capture_dr) begin
        tap_bit = 0;
      end else if (kl_tb.tap_shift_dr && tap_bit < TdrWidth) begin
        tap_captured[tap_bit] = kl_tb.tdo;
        tap_shifted = {kl_tb.tdi, tap_shifted[TdrWidth-1:1]};
        tap_bit++;
      end else if (kl_tb.tap_update_dr && tap_bit == TdrWidth && tap_shifted[45]) begin
        if (!kl_tb.rst_n) begin
          error_seen(ErrTapInCoreReset);
        end else if (kl_tb.trst_n && tap_captured[32]) begin
          error_seen(ErrCommandInFlight);
        end
        since_command = 0;
      end
    end
  end

  // Each reset alone in mid-traffic
  always @(negedge kl_tb.rst_n) begin
    if (kl_tb.trst_n) begin
      if (kl_tb.u_dut.part_busy) reset_seen(ResetCoreInRun);
      if (kl_tb.psel) reset_seen(ResetCoreInApb);
    end
  end

  always @(negedge kl_tb.trst_n) begin
    if (kl_tb.rst_n) begin
      if (kl_tb.u_tap.scan_valid) reset_seen(ResetTckInScan);
      if (since_command < 8) reset_seen(ResetTckInCommand);
    end
  end

endmodule
