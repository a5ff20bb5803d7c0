// kl_regs unit testbench

`timescale 1ps / 1ps

module tb_kl_regs;
  import kl_pkg::*;

  localparam int ClkHalf = 1176;
  localparam int TckHalf = 10000;
  localparam int WaitLimit = 64;

  // Register offsets, written out from the register map
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrCtrl = 12'h004;
  localparam logic [11:0] AddrStatus = 12'h008;
  localparam logic [11:0] AddrIrqEnable = 12'h00C;
  localparam logic [11:0] AddrIrqStatus = 12'h010;
  localparam logic [11:0] AddrMode = 12'h014;
  localparam logic [11:0] AddrChainLen = 12'h018;
  localparam logic [11:0] AddrPatternCount = 12'h01C;
  localparam logic [11:0] AddrIntervalLen = 12'h020;
  localparam logic [11:0] AddrReseedStart = 12'h024;
  localparam logic [11:0] AddrReseedPeriod = 12'h028;
  localparam logic [11:0] AddrSeedCount = 12'h02C;
  localparam logic [11:0] AddrMaskRanges = 12'h030;
  localparam logic [11:0] AddrCcTimeout = 12'h034;
  localparam logic [11:0] AddrQuiesceTimeout = 12'h038;
  localparam logic [11:0] AddrResetTimeout = 12'h03C;
  localparam logic [11:0] AddrHoldoff = 12'h040;
  localparam logic [11:0] AddrFailMapLo = 12'h044;
  localparam logic [11:0] AddrFailMapHi = 12'h048;
  localparam logic [11:0] AddrFirstFail = 12'h04C;
  localparam logic [11:0] AddrLastSigLo = 12'h050;
  localparam logic [11:0] AddrLastSigHi = 12'h054;
  localparam logic [11:0] AddrPatternsDone = 12'h058;
  localparam logic [11:0] AddrTapCmdCount = 12'h05C;
  localparam logic [11:0] AddrTapSeedCount = 12'h060;
  localparam logic [11:0] AddrSeedFifo = 12'h064;

  // STATUS bits
  localparam int StBusy = 0;
  localparam int StDone = 1;
  localparam int StPass = 2;
  localparam int StFail = 3;
  localparam int StCfgErr = 4;
  localparam int StAborted = 5;
  localparam int StCcTimeout = 6;
  localparam int StQuiesceTimeout = 7;
  localparam int StResetTimeout = 8;
  localparam int StAbortApb = 9;
  localparam int StAbortTap = 10;
  localparam int StAbortPart = 11;
  localparam int StAbortCc = 12;
  localparam int StSeedOverrun = 13;

  // IRQ bits
  localparam int IrqDone = 0;
  localparam int IrqFail = 1;
  localparam int IrqError = 2;

  // CTRL bits
  localparam logic [31:0] CtrlStart = 32'h1;
  localparam logic [31:0] CtrlAbort = 32'h2;

  logic                   clk;
  logic                   rst_n;
  logic                   tck;
  logic                   trst_n;

  logic                   psel;
  logic                   penable;
  logic                   pwrite;
  logic            [11:0] paddr;
  logic            [31:0] pwdata;
  logic            [ 3:0] pstrb;
  logic            [31:0] prdata;
  logic                   pready;
  logic                   pslverr;

  logic                   tdi;
  logic                   tdo;
  logic                   tap_capture_dr;
  logic                   tap_shift_dr;
  logic                   tap_update_dr;
  logic                   tap_sel_access;
  logic                   tap_sel_seed;

  kl_cfg_t                cfg;
  logic                   start;
  logic                   abort;
  logic                   part_busy;
  phase_e                 part_phase;
  logic                   run_end;
  logic                   part_abort;
  logic                   cc_timeout;
  logic                   quiesce_timeout;
  logic                   reset_timeout;
  logic                   diag_fail;
  kl_diag_status_t        diag_status;
  logic            [20:0] patterns_done;

  kl_tbl_req_t            tbl_req         [3];
  kl_tbl_rsp_t            tbl_rsp         [3];
  logic                   seed_push;
  logic            [63:0] seed_push_data;
  logic                   seed_push_ack;
  logic                   seed_push_drop;
  logic            [ 6:0] fifo_level;

  logic                   irq;
  logic                   bist_done;
  logic                   bist_fail;

  int                     cycle;
  int                     passed;
  int                     failed;

  kl_regs dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .out_rst_ni       (rst_n),
      .tck_i            (tck),
      .trst_ni          (trst_n),
      .test_en_i        (1'b0),
      .psel_i           (psel),
      .penable_i        (penable),
      .pwrite_i         (pwrite),
      .paddr_i          (paddr),
      .pwdata_i         (pwdata),
      .pstrb_i          (pstrb),
      .pprot_i          (3'b000),
      .prdata_o         (prdata),
      .pready_o         (pready),
      .pslverr_o        (pslverr),
      .tdi_i            (tdi),
      .tdo_o            (tdo),
      .tap_capture_dr_i (tap_capture_dr),
      .tap_shift_dr_i   (tap_shift_dr),
      .tap_update_dr_i  (tap_update_dr),
      .tap_sel_access_i (tap_sel_access),
      .tap_sel_seed_i   (tap_sel_seed),
      .cfg_o            (cfg),
      .start_o          (start),
      .abort_o          (abort),
      .part_busy_i      (part_busy),
      .part_phase_i     (part_phase),
      .run_end_i        (run_end),
      .part_abort_i     (part_abort),
      .cc_timeout_i     (cc_timeout),
      .quiesce_timeout_i(quiesce_timeout),
      .reset_timeout_i  (reset_timeout),
      .diag_fail_i      (diag_fail),
      .diag_status_i    (diag_status),
      .patterns_done_i  (patterns_done),
      .seed_tbl_req_o   (tbl_req[TableSeed]),
      .seed_tbl_rsp_i   (tbl_rsp[TableSeed]),
      .mask_tbl_req_o   (tbl_req[TableMask]),
      .mask_tbl_rsp_i   (tbl_rsp[TableMask]),
      .golden_tbl_req_o (tbl_req[TableGolden]),
      .golden_tbl_rsp_i (tbl_rsp[TableGolden]),
      .seed_push_o      (seed_push),
      .seed_push_data_o (seed_push_data),
      .seed_push_ack_i  (seed_push_ack),
      .seed_push_drop_i (seed_push_drop),
      .fifo_level_i     (fifo_level),
      .irq_o            (irq),
      .bist_done_o      (bist_done),
      .bist_fail_o      (bist_fail),
      .apb_hold_o       ()
  );

  initial clk = 1'b0;
  always #(ClkHalf) clk = ~clk;

  initial tck = 1'b0;
  always #(TckHalf) tck = ~tck;

  always @(posedge clk) cycle <= cycle + 1;

  // Result bookkeeping
  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("[%0d] FAIL: %s", cycle, what);
    end
  endtask

  task automatic check_value(input string what, input logic [63:0] actual,
                             input logic [63:0] expected);
    check(actual === expected, $sformatf("%s is 0x%0h, expected 0x%0h", what, actual, expected));
  endtask

  // Step to just after the next core edge
  task automatic tick(input int count = 1);
    repeat (count) begin
      @(posedge clk);
      #1;
    end
  endtask

  // APB master
  int last_waits;

  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit error);
    tick();
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = write ? strb : 4'h0;
    tick();
    penable    = 1'b1;
    last_waits = 0;
    while (!pready) begin
      tick();
      last_waits++;
      if (last_waits > WaitLimit) begin
        check(1'b0, $sformatf("APB access to 0x%03h never completed", addr));
        break;
      end
    end
    rdata = prdata;
    error = pslverr;
    tick();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF, output bit error);
    logic [31:0] unused;
    apb_access(1'b1, addr, data, strb, unused, error);
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data, output bit error);
    apb_access(1'b0, addr, 32'h0, 4'h0, data, error);
  endtask

  // Write or read and check the outcome
  task automatic write_ok(input logic [11:0] addr, input logic [31:0] data,
                          input logic [3:0] strb = 4'hF);
    bit error;
    apb_write(addr, data, strb, error);
    check(!error, $sformatf("write 0x%08h to 0x%03h ends without PSLVERR", data, addr));
  endtask

  task automatic write_err(input logic [11:0] addr, input logic [31:0] data);
    bit error;
    apb_write(addr, data, 4'hF, error);
    check(error, $sformatf("write 0x%08h to 0x%03h ends with PSLVERR", data, addr));
  endtask

  task automatic read_expect(input logic [11:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    bit error;
    apb_read(addr, data, error);
    check(!error, $sformatf("read of 0x%03h ends without PSLVERR", addr));
    check_value($sformatf("register 0x%03h", addr), data, expected);
  endtask

  task automatic read_err(input logic [11:0] addr);
    logic [31:0] data;
    bit error;
    apb_read(addr, data, error);
    check(error, $sformatf("read of 0x%03h ends with PSLVERR", addr));
    check_value($sformatf("read data of 0x%03h", addr), data, 0);
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data);
    bit error;
    apb_read(addr, data, error);
  endtask

  // APB monitor
  always @(posedge clk) begin
    if (rst_n) begin
      if (pslverr && !pready) check(1'b0, "pslverr_o without pready_o");
      if (prdata != 0 && !(pready && psel && penable && !pwrite)) begin
        check(1'b0, "prdata_o not 0 outside a completing read");
      end
    end
  end

  // Table responders
  // Each table answers after its own delay, with its own word store.
  int                 tbl_delay  [3];
  int                 tbl_count  [3];
  int                 tbl_accepts[3];
  logic        [31:0] tbl_mem    [3] [int];
  kl_tbl_req_t        tbl_last   [3];

  for (genvar t = 0; t < 3; t++) begin : gen_table
    always @(posedge clk) begin
      #1;
      tbl_rsp[t].ack   = 1'b0;
      tbl_rsp[t].rdata = 32'h0;
      if (tbl_req[t].req) begin
        if (tbl_count[t] > 0 && tbl_req[t] !== tbl_last[t]) begin
          check(1'b0, $sformatf("table %0d request changed before its ack", t));
        end
        tbl_last[t] = tbl_req[t];
        tbl_count[t]++;
        if (tbl_count[t] >= tbl_delay[t]) begin
          logic [31:0] word;
          int addr;
          addr = int'(tbl_req[t].addr);
          word = tbl_mem[t].exists(addr) ? tbl_mem[t][addr] : 32'h0;
          if (tbl_req[t].write) begin
            for (int b = 0; b < 4; b++) begin
              if (tbl_req[t].strb[b]) word[b*8+:8] = tbl_req[t].wdata[b*8+:8];
            end
            tbl_mem[t][addr] = word;
          end else begin
            tbl_rsp[t].rdata = word;
          end
          tbl_rsp[t].ack = 1'b1;
          tbl_accepts[t]++;
          tbl_count[t] = -1;
        end
      end else begin
        tbl_count[t] = 0;
      end
      if (tbl_count[t] < 0) tbl_count[t] = 0;
    end
  end

  // Partition stub
  // BUSY follows start_o by one cycle and falls with the run_end_i pulse.
  bit start_seen;
  int start_count;
  int abort_count;

  always @(posedge clk) begin
    if (start) begin
      start_seen = 1'b1;
      start_count++;
    end
    if (abort) abort_count++;
    #1;
    if (start_seen) begin
      part_busy  = 1'b1;
      start_seen = 1'b0;
    end
  end

  task automatic end_run();
    run_end   = 1'b1;
    part_busy = 1'b0;
    tick();
    run_end = 1'b0;
  endtask

  task automatic pulse(ref logic signal_ref);
    signal_ref = 1'b1;
    tick();
    signal_ref = 1'b0;
  endtask

  // Core reset
  task automatic core_reset();
    tick();
    rst_n = 1'b0;
    part_busy = 1'b0;
    tick(3);
    rst_n = 1'b1;
  endtask

  // Program a legal configuration
  task automatic program_legal();
    write_ok(AddrMode, 32'h0000_0100);
    write_ok(AddrChainLen, 32'd8);
    write_ok(AddrPatternCount, 32'd64);
    write_ok(AddrIntervalLen, 32'd4);
    write_ok(AddrReseedStart, 32'd16);
    write_ok(AddrReseedPeriod, 32'd8);
    write_ok(AddrSeedCount, 32'd4);
    write_ok(AddrMaskRanges, 32'd2);
    write_ok(AddrCcTimeout, 32'd100);
    write_ok(AddrQuiesceTimeout, 32'd100);
    write_ok(AddrResetTimeout, 32'd100);
  endtask

  // Start a run and check that it starts
  task automatic start_run();
    int count_before;
    count_before = start_count;
    write_ok(AddrCtrl, CtrlStart);
    tick(2);
    check(start_count == count_before + 1, "a legal START pulses start_o once");
    check(part_busy, "the partition stub is busy after START");
  endtask

  // START with an illegal value in one register, then put it back
  task automatic illegal_case(input string rule, input logic [11:0] addr, input logic [31:0] value,
                              input logic [31:0] restore);
    int count_before;
    logic [31:0] status;
    count_before = start_count;
    write_ok(AddrIrqStatus, 32'h7);
    write_ok(addr, value);
    write_ok(AddrCtrl, CtrlStart);
    tick(2);
    check(start_count == count_before, {"no start_o for ", rule});
    read_reg(AddrStatus, status);
    check(status[StCfgErr], {"CFG_ERR set for ", rule});
    check(!status[StBusy], {"not busy after ", rule});
    read_reg(AddrIrqStatus, status);
    check(status[IrqError], {"IRQ ERROR set for ", rule});
    write_ok(addr, restore);
  endtask

  task automatic legal_case(input string rule, input logic [11:0] addr, input logic [31:0] value,
                            input logic [31:0] restore);
    logic [31:0] status;
    write_ok(addr, value);
    start_run();
    read_reg(AddrStatus, status);
    check(!status[StCfgErr], {"CFG_ERR clear for ", rule});
    end_run();
    write_ok(addr, restore);
  endtask

  `include "tb_kl_regs_tap.svh"
  `include "tb_kl_regs_tests.svh"

  initial begin
    rst_n           = 1'b1;
    trst_n          = 1'b1;
    psel            = 1'b0;
    penable         = 1'b0;
    pwrite          = 1'b0;
    paddr           = '0;
    pwdata          = '0;
    pstrb           = '0;
    tdi             = 1'b0;
    tap_capture_dr  = 1'b0;
    tap_shift_dr    = 1'b0;
    tap_update_dr   = 1'b0;
    tap_sel_access  = 1'b0;
    tap_sel_seed    = 1'b0;
    part_busy       = 1'b0;
    part_phase      = PhaseIdle;
    run_end         = 1'b0;
    part_abort      = 1'b0;
    cc_timeout      = 1'b0;
    quiesce_timeout = 1'b0;
    reset_timeout   = 1'b0;
    diag_fail       = 1'b0;
    diag_status     = '0;
    patterns_done   = '0;
    seed_push_ack   = 1'b0;
    seed_push_drop  = 1'b0;
    fifo_level      = '0;
    tbl_delay       = '{2, 4, 8};
    for (int t = 0; t < 3; t++) begin
      tbl_rsp[t] = '0;
      tbl_count[t] = 0;
      tbl_accepts[t] = 0;
    end

    // Start out of reset so both resets fall on an edge
    #1;
    rst_n  = 1'b0;
    trst_n = 1'b0;

    run_tests();

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Cycle watchdog
  localparam longint unsigned WatchdogCycles = 3_000_000;
  `include "kl_watchdog.svh"

endmodule
