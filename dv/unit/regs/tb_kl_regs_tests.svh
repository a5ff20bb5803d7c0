// kl_regs unit tests

// Address lists
logic [11:0] ro_addrs[] = '{
    AddrId, AddrStatus, AddrFailMapLo, AddrFailMapHi, AddrFirstFail, AddrLastSigLo,
    AddrLastSigHi, AddrPatternsDone, AddrTapCmdCount, AddrTapSeedCount, AddrSeedFifo
};

logic [11:0] unmapped_addrs[] = '{12'h068, 12'h100, 12'h1FC, 12'h600, 12'h7FC};

int legal_starts;
int table_before;

// Hold pready_o low until two edges after reset
task automatic test_reset_ready();
  int edges;
  $display("[%0d] test: pready_o after reset", cycle);
  rst_n = 1'b0;
  tick(3);
  check(!pready, "pready_o low in reset");

  // Open an access in the cycle that reset ends
  psel    = 1'b1;
  penable = 1'b0;
  pwrite  = 1'b0;
  paddr   = AddrId;
  pstrb   = 4'h0;
  rst_n   = 1'b1;
  edges   = 0;
  tick();
  edges++;
  penable = 1'b1;
  while (!pready && edges < WaitLimit) begin
    tick();
    edges++;
  end
  check(edges >= 2, $sformatf("first pready_o %0d edges after reset, at least 2", edges));
  check(edges <= 3, $sformatf("first pready_o %0d edges after reset, at most 3", edges));
  check_value("ID read straight after reset", prdata, 32'h4B4C_0102);
  tick();
  psel    = 1'b0;
  penable = 1'b0;
endtask

// Check every reset value
task automatic test_reset_values();
  $display("[%0d] test: reset values", cycle);
  read_expect(AddrId, 32'h4B4C_0102);
  check(last_waits == 0, "register read has no wait state");
  read_expect(AddrCtrl, 32'h0);
  read_expect(AddrStatus, 32'h0);
  read_expect(AddrIrqEnable, 32'h0);
  read_expect(AddrIrqStatus, 32'h0);
  read_expect(AddrMode, 32'h100);
  read_expect(AddrChainLen, 32'd1);
  read_expect(AddrPatternCount, 32'd1);
  read_expect(AddrIntervalLen, 32'd1);
  read_expect(AddrReseedStart, 32'd0);
  read_expect(AddrReseedPeriod, 32'd1);
  read_expect(AddrSeedCount, 32'd1);
  read_expect(AddrMaskRanges, 32'd1);
  read_expect(AddrCcTimeout, 32'd256);
  read_expect(AddrQuiesceTimeout, 32'd4096);
  read_expect(AddrResetTimeout, 32'd4096);
  read_expect(AddrHoldoff, 32'd16);
  read_expect(AddrFailMapLo, 32'h0);
  read_expect(AddrFailMapHi, 32'h0);
  read_expect(AddrFirstFail, 32'h0);
  read_expect(AddrLastSigLo, 32'h0);
  read_expect(AddrLastSigHi, 32'h0);
  read_expect(AddrPatternsDone, 32'h0);
  read_expect(AddrTapCmdCount, 32'h0);
  read_expect(AddrTapSeedCount, 32'h0);
  read_expect(AddrSeedFifo, 32'h0);
  check(!irq && !bist_done && !bist_fail && !start && !abort, "status outputs low after reset");
endtask

// Check field widths, strobes and access types
task automatic test_access_rules();
  bit error;
  $display("[%0d] test: access rules", cycle);

  // Write all ones and read back the implemented bits
  write_ok(AddrMode, 32'hFFFF_FFFF);
  check(last_waits == 0, "register write has no wait state");
  read_expect(AddrMode, 32'h0000_031F);
  write_ok(AddrChainLen, 32'hFFFF_FFFF);
  read_expect(AddrChainLen, 32'h0000_03FF);
  write_ok(AddrPatternCount, 32'hFFFF_FFFF);
  read_expect(AddrPatternCount, 32'h001F_FFFF);
  write_ok(AddrIntervalLen, 32'hFFFF_FFFF);
  read_expect(AddrIntervalLen, 32'h001F_FFFF);
  write_ok(AddrReseedStart, 32'hFFFF_FFFF);
  read_expect(AddrReseedStart, 32'h001F_FFFF);
  write_ok(AddrReseedPeriod, 32'hFFFF_FFFF);
  read_expect(AddrReseedPeriod, 32'h001F_FFFF);
  write_ok(AddrSeedCount, 32'hFFFF_FFFF);
  read_expect(AddrSeedCount, 32'h001F_FFFF);
  write_ok(AddrMaskRanges, 32'hFFFF_FFFF);
  read_expect(AddrMaskRanges, 32'h0000_001F);
  write_ok(AddrCcTimeout, 32'hFFFF_FFFF);
  read_expect(AddrCcTimeout, 32'h0000_FFFF);
  write_ok(AddrQuiesceTimeout, 32'hFFFF_FFFF);
  read_expect(AddrQuiesceTimeout, 32'h0000_FFFF);
  write_ok(AddrResetTimeout, 32'hFFFF_FFFF);
  read_expect(AddrResetTimeout, 32'h0000_FFFF);
  write_ok(AddrHoldoff, 32'hFFFF_FFFF);
  read_expect(AddrHoldoff, 32'h0000_00FF);
  write_ok(AddrIrqEnable, 32'hFFFF_FFFF);
  read_expect(AddrIrqEnable, 32'h0000_0007);

  // Apply byte strobes
  write_ok(AddrPatternCount, 32'h0000_0000, 4'b0010);
  read_expect(AddrPatternCount, 32'h001F_00FF);
  write_ok(AddrPatternCount, 32'h0012_3456, 4'b0101);
  read_expect(AddrPatternCount, 32'h0012_0056);
  write_ok(AddrChainLen, 32'h0000_0000, 4'b0000);
  read_expect(AddrChainLen, 32'h0000_03FF);
  write_ok(AddrIrqEnable, 32'h0, 4'b1110);
  read_expect(AddrIrqEnable, 32'h0000_0007);
  write_ok(AddrIrqEnable, 32'h0);
  read_expect(AddrIrqEnable, 32'h0);

  // Refuse writes to RO registers
  foreach (ro_addrs[i]) begin
    write_err(ro_addrs[i], 32'hFFFF_FFFF);
  end
  read_expect(AddrId, 32'h4B4C_0102);
  read_expect(AddrStatus, 32'h0);
  read_expect(AddrTapCmdCount, 32'h0);

  // Refuse unmapped addresses
  foreach (unmapped_addrs[i]) begin
    read_err(unmapped_addrs[i]);
    write_err(unmapped_addrs[i], 32'hFFFF_FFFF);
  end
  read_expect(AddrCtrl, 32'h0);
  apb_write(12'h068, 32'h1, 4'h0, error);
  check(error, "unmapped write with no strobe ends with PSLVERR");

  // Ignore address bits 1:0
  write_ok(AddrHoldoff | 12'h3, 32'h0000_0055);
  read_expect(AddrHoldoff | 12'h2, 32'h0000_0055);

  // Restore the defaults
  core_reset();
endtask

// Read the inputs that STATUS and the result registers show
task automatic test_passthrough();
  $display("[%0d] test: status inputs", cycle);
  part_phase    = PhaseExit;
  patterns_done = 21'h1A_BCDE;
  stub_level    = 64;
  diag_status.fail_map = 64'h8000_0001_0000_0002;
  diag_status.first_fail_valid = 1'b1;
  diag_status.first_fail = 6'd33;
  diag_status.last_signature = 64'h0123_4567_89AB_CDEF;
  read_expect(AddrStatus, (32'd3 << 16) | (32'd1 << StFail));
  read_expect(AddrPatternsDone, 32'h001A_BCDE);
  read_expect(AddrSeedFifo, 32'd64);
  read_expect(AddrFailMapLo, 32'h0000_0002);
  read_expect(AddrFailMapHi, 32'h8000_0001);
  read_expect(AddrFirstFail, 32'h8000_0021);
  read_expect(AddrLastSigLo, 32'h89AB_CDEF);
  read_expect(AddrLastSigHi, 32'h0123_4567);
  part_phase    = PhaseIdle;
  patterns_done = '0;
  stub_level    = 0;
  diag_status   = '0;
endtask

// One START per legality rule
task automatic test_legality();
  $display("[%0d] test: configuration legality", cycle);
  program_legal();
  illegal_case("L = 0", AddrChainLen, 0, 8);
  illegal_case("L = 513", AddrChainLen, 513, 8);
  illegal_case("P = 0", AddrPatternCount, 0, 64);
  illegal_case("P = 2^20 + 1", AddrPatternCount, 32'h10_0001, 64);
  illegal_case("I = 0", AddrIntervalLen, 0, 4);
  write_ok(AddrPatternCount, 32'd129);
  illegal_case("P = 129 with I = 2", AddrIntervalLen, 2, 4);
  write_ok(AddrPatternCount, 32'd64);
  illegal_case("N = 0", AddrSeedCount, 0, 4);
  illegal_case("N = 65 from the table", AddrSeedCount, 65, 4);
  write_ok(AddrMode, 32'h0000_0108);
  illegal_case("N = 2^20 + 1 from the TAP", AddrSeedCount, 32'h10_0001, 4);
  write_ok(AddrMode, 32'h0000_0100);
  illegal_case("RP = 0", AddrReseedPeriod, 0, 8);
  illegal_case("RS = 0 with N = 4", AddrReseedStart, 0, 16);
  illegal_case("R = 0", AddrMaskRanges, 0, 2);
  illegal_case("R = 17", AddrMaskRanges, 17, 2);
  illegal_case("SHIFT_RATE = 3", AddrMode, 32'h0000_0103, 32'h100);
  illegal_case("SE_SETTLE = 0", AddrMode, 32'h0000_0000, 32'h100);
  illegal_case("CC_TIMEOUT = 0", AddrCcTimeout, 0, 100);
  illegal_case("QUIESCE_TIMEOUT = 0", AddrQuiesceTimeout, 0, 100);
  illegal_case("RESET_TIMEOUT = 0", AddrResetTimeout, 0, 100);

  // Accept the limits
  legal_case("L = 512", AddrChainLen, 512, 8);
  write_ok(AddrIntervalLen, 32'h4000);
  legal_case("P = 2^20 = 64 I", AddrPatternCount, 32'h10_0000, 64);
  write_ok(AddrIntervalLen, 32'd4);
  legal_case("N = 64 from the table", AddrSeedCount, 64, 4);
  write_ok(AddrMode, 32'h0000_0108);
  legal_case("N = 2^20 from the TAP", AddrSeedCount, 32'h10_0000, 4);
  write_ok(AddrMode, 32'h0000_0100);
  write_ok(AddrSeedCount, 32'd1);
  legal_case("RS = 0 with N = 1", AddrReseedStart, 0, 16);
  write_ok(AddrSeedCount, 32'd4);
  legal_case("rate quarter, settle 3", AddrMode, 32'h0000_031E, 32'h100);
endtask

// Lock the configuration while a run is in progress
task automatic test_lock();
  logic [31:0] data;
  bit error;
  $display("[%0d] test: lock while busy", cycle);
  program_legal();
  table_before = tbl_accepts[TableGolden] + tbl_accepts[TableSeed] + tbl_accepts[TableMask];
  start_run();
  read_expect(AddrStatus, 32'h1);
  write_err(AddrChainLen, 32'd5);
  write_err(AddrMode, 32'h200);
  write_err(AddrHoldoff, 32'd1);
  apb_write(AddrChainLen, 32'd5, 4'h0, error);
  check(error, "locked write with no strobe ends with PSLVERR");
  read_expect(AddrChainLen, 32'd8);
  read_expect(AddrMode, 32'h100);
  write_err(12'h200, 32'h1234_5678);
  read_err(12'h404);
  read_err(12'hC00);
  check(tbl_accepts[TableGolden] + tbl_accepts[TableSeed] + tbl_accepts[TableMask]
        == table_before, "no table request while busy");
  write_ok(AddrIrqEnable, 32'h5);
  read_expect(AddrIrqEnable, 32'h5);
  write_ok(AddrIrqStatus, 32'h7);
  write_err(AddrCtrl, CtrlStart);
  check(start_count == 1 + legal_starts, "START while busy does not start");
  end_run();
  write_ok(AddrChainLen, 32'd9);
  read_expect(AddrChainLen, 32'd9);
  write_ok(AddrIrqEnable, 32'h0);
  write_ok(AddrIrqStatus, 32'h7);
  apb_read(AddrStatus, data, error);
endtask

// START and ABORT in one write
task automatic test_start_abort();
  int count_before;
  logic [31:0] status;
  $display("[%0d] test: START with ABORT", cycle);
  program_legal();
  count_before = start_count;
  write_err(AddrCtrl, CtrlStart | CtrlAbort);
  tick(2);
  check(start_count == count_before, "START and ABORT while idle start nothing");
  read_reg(AddrStatus, status);
  check(!status[StBusy], "idle after START and ABORT");

  write_ok(AddrCtrl, CtrlAbort);
  tick(2);
  check(abort_count == 0, "ABORT while idle has no effect");

  start_run();
  count_before = abort_count;
  write_ok(AddrCtrl, CtrlStart | CtrlAbort);
  tick(2);
  check(abort_count == count_before + 1, "START and ABORT while busy abort the run");
  read_reg(AddrStatus, status);
  check(status[StAbortApb], "ABORT_APB recorded");
  end_run();
  read_reg(AddrStatus, status);
  check(status[StDone] && status[StAborted] && !status[StPass], "aborted run is done, not passed");
endtask

// Record every abort source, one abort_o per run
task automatic test_abort_sources();
  int count_before;
  logic [31:0] status;
  $display("[%0d] test: abort sources", cycle);
  program_legal();

  // APB abort, then every other source
  start_run();
  count_before = abort_count;
  write_ok(AddrCtrl, CtrlAbort);
  tick();
  pulse(part_abort);
  pulse(cc_timeout);
  write_ok(AddrCtrl, CtrlAbort);
  tick(3);
  check(abort_count == count_before + 1, "one abort_o for several sources");
  read_reg(AddrStatus, status);
  check(status[StAbortApb] && status[StAbortPart] && status[StAbortCc] && !status[StAbortTap],
        "APB, partition and capture sources recorded");
  check(status[StCcTimeout], "CC_TIMEOUT recorded");
  end_run();
  read_reg(AddrStatus, status);
  check(status[StAborted] && status[StDone] && !status[StPass], "run ended as aborted");

  // No abort after the run has ended
  count_before = abort_count;
  pulse(part_abort);
  write_ok(AddrCtrl, CtrlAbort);
  tick(3);
  check(abort_count == count_before, "no abort_o after the run ended");

  // A new START clears the sources
  start_run();
  read_reg(AddrStatus, status);
  check(status == 32'h1, "legal START clears the status fields");

  // Partition reset and APB abort in the same cycle
  count_before = abort_count;
  fork
    write_ok(AddrCtrl, CtrlAbort);
    begin
      tick();
      pulse(part_abort);
    end
  join
  tick(3);
  check(abort_count == count_before + 1, "APB abort with part_abort_i gives one abort_o");
  read_reg(AddrStatus, status);
  check(status[StAbortApb] && status[StAbortPart], "both sources recorded");

  // Abort in the cycle of run end is ignored
  end_run();
  start_run();
  count_before = abort_count;
  run_end    = 1'b1;
  part_busy  = 1'b0;
  part_abort = 1'b1;
  tick();
  run_end    = 1'b0;
  part_abort = 1'b0;
  tick(3);
  check(abort_count == count_before, "abort with run_end_i is ignored");
  read_reg(AddrStatus, status);
  check(status[StDone] && status[StPass] && !status[StAborted] && !status[StAbortPart],
        "run ends as it would have");
endtask

// End runs with each outcome
task automatic test_outcomes();
  logic [31:0] status;
  $display("[%0d] test: run outcomes", cycle);
  program_legal();
  write_ok(AddrIrqStatus, 32'h7);
  write_ok(AddrIrqEnable, 32'h1);

  // Passing run
  start_run();
  end_run();
  tick();
  read_reg(AddrStatus, status);
  check(status[StDone] && status[StPass] && !status[StFail], "passing run");
  check(bist_done && !bist_fail && irq, "bist_done_o, no bist_fail_o, irq_o on DONE");
  read_expect(AddrIrqStatus, 32'h1);

  // Failing run
  start_run();
  check(!bist_done, "bist_done_o falls at START");
  pulse(diag_fail);
  diag_status.fail_map = 64'h4;
  diag_status.first_fail_valid = 1'b1;
  diag_status.first_fail = 6'd2;
  end_run();
  tick();
  read_reg(AddrStatus, status);
  check(status[StDone] && !status[StPass] && status[StFail], "failing run");
  check(bist_done && bist_fail, "bist_fail_o on a failing run");
  read_expect(AddrIrqStatus, 32'h3);
  diag_status = '0;

  // Timeouts
  write_ok(AddrIrqStatus, 32'h7);
  start_run();
  pulse(quiesce_timeout);
  end_run();
  read_reg(AddrStatus, status);
  check(status[StQuiesceTimeout] && !status[StPass] && status[StDone], "quiesce timeout");
  read_expect(AddrIrqStatus, 32'h5);
  write_ok(AddrIrqStatus, 32'h7);
  start_run();
  reset_timeout = 1'b1;
  end_run();
  reset_timeout = 1'b0;
  read_reg(AddrStatus, status);
  check(status[StResetTimeout] && !status[StPass], "reset timeout with run end");
  read_expect(AddrIrqStatus, 32'h5);

  // Legal START keeps CFG_ERR and IRQ_STATUS apart
  write_ok(AddrIrqStatus, 32'h7);
  write_ok(AddrIrqEnable, 32'h0);
  start_run();
  read_expect(AddrStatus, 32'h1);
  end_run();
endtask

// W1C against a new event in the same cycle
task automatic test_w1c();
  $display("[%0d] test: W1C against a new event", cycle);
  program_legal();
  write_ok(AddrIrqStatus, 32'h7);
  write_ok(AddrIrqEnable, 32'h7);
  start_run();
  pulse(diag_fail);
  read_expect(AddrIrqStatus, 32'h2);
  check(irq, "irq_o on FAIL");

  // The write is carried out on the edge that ends the setup phase.
  fork
    write_ok(AddrIrqStatus, 32'h3);
    begin
      tick();
      run_end   = 1'b1;
      part_busy = 1'b0;
      diag_fail = 1'b1;
      tick();
      run_end   = 1'b0;
      diag_fail = 1'b0;
    end
  join
  read_expect(AddrIrqStatus, 32'h3);
  write_ok(AddrIrqStatus, 32'h1);
  read_expect(AddrIrqStatus, 32'h2);
  write_ok(AddrIrqStatus, 32'h2, 4'h0);
  read_expect(AddrIrqStatus, 32'h2);
  write_ok(AddrIrqStatus, 32'h2);
  read_expect(AddrIrqStatus, 32'h0);
  tick();
  check(!irq, "irq_o low with IRQ_STATUS clear");
  write_ok(AddrIrqEnable, 32'h0);
endtask

// Table windows with wait states
task automatic test_tables();
  logic [31:0] data;
  bit error;
  int base[3];
  $display("[%0d] test: table windows", cycle);
  base = '{32'h200, 32'h400, 32'h800};
  for (int t = 0; t < 3; t++) begin
    write_ok(12'(base[t] + 8), 32'hA5A5_0000 + t);
    check(last_waits == tbl_delay[t], $sformatf("table %0d write waits %0d, expected %0d", t,
                                                last_waits, tbl_delay[t]));
    check(tbl_mem[t].exists(2) && tbl_mem[t][2] == 32'hA5A5_0000 + t,
          $sformatf("table %0d word 2 written", t));
    read_expect(12'(base[t] + 8), 32'hA5A5_0000 + t);
    check(last_waits == tbl_delay[t], $sformatf("table %0d read waits", t));
  end

  // Highest word of each window
  write_ok(12'h3FC, 32'h1111_1111);
  check(tbl_mem[TableGolden].exists(127), "golden word 127 at 0x3FC");
  write_ok(12'h5FC, 32'h2222_2222);
  check(tbl_mem[TableSeed].exists(127), "seed word 127 at 0x5FC");
  write_ok(12'hFFC, 32'h3333_3333);
  check(tbl_mem[TableMask].exists(511), "mask word 511 at 0xFFC");
  write_ok(12'hC00, 32'h4444_4444);
  check(tbl_mem[TableMask].exists(256), "range descriptor 0 at 0xC00");

  // Byte strobes pass through
  write_ok(12'h208, 32'hFFFF_FFFF, 4'b0100);
  read_expect(12'h208, 32'hA5FF_0000);

  // A write with no strobe never reaches the table
  data = tbl_accepts[TableGolden];
  apb_write(12'h208, 32'h0, 4'h0, error);
  check(!error && last_waits == 0, "table write with no strobe ends at once");
  check(tbl_accepts[TableGolden] == data, "table write with no strobe sends no request");
  read_expect(12'h208, 32'hA5FF_0000);
endtask

task automatic run_tests();
  test_reset_ready();
  test_reset_values();
  test_access_rules();
  test_passthrough();
  test_tables();
  legal_starts = start_count;
  test_lock();
  test_legality();
  test_start_abort();
  test_abort_sources();
  test_outcomes();
  test_w1c();
  run_tap_tests();
endtask
