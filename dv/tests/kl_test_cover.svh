// Abort phases and resets under traffic

// Wait for the end of an aborted run and check its outcome
task automatic finish_aborted(input logic [31:0] sources, input string label);
  longint unsigned cycles;
  wait_run_end(cycles, abort_bound() + 4000);
  $display("%s: run ended after %0d cycles", label, cycles);
  u_cc.check_window = 1'b1;
  check_outcome(aborted_outcome(sources, 0), label);
  check(u_sb.error_count() == 0, $sformatf("%s: scoreboard errors", label));
endtask

task automatic test_abort_phases();
  run_cfg_t cfg;
  signature_t sigs[$];
  int unsigned resets_before;

  set_watchdog(2_000_000);
  cc_timeout = 64;
  quiesce_timeout = 4000;
  reset_timeout = 4000;
  // Long enough that a TAP write, about 600 cycles, lands inside the scan
  cfg = base_cfg(16, 160, 20);
  model::predict(cfg, sigs);
  program_config(cfg);
  program_tables(cfg);
  write_goldens(sigs);

  // TAP abort while the quiesce acknowledge is outstanding
  u_part.quiesce_rise_latency = 2500;
  u_part.check_entry = 1'b0;
  resets_before = u_part.reset_request_count;
  start_run(cfg);
  abort_window();
  u_tap.write_check(RegCtrl, CtrlAbort);
  check(quiesce_req && !scan_mode, "TAP entry abort: not in the entry phase any more");
  finish_aborted(bit_of(StAbortTap), "TAP entry abort");
  check(u_part.reset_request_count == resets_before, "TAP entry abort: partition reset requested");

  // part_reset_i while the quiesce acknowledge is outstanding
  start_run(cfg);
  while (!quiesce_req) @(posedge clk);
  repeat (20) @(posedge clk);
  abort_window();
  u_part.force_reset(2);
  finish_aborted(bit_of(StAbortPart), "partition entry abort");
  check(u_part.reset_request_count == resets_before, "partition entry abort: reset requested");
  u_part.quiesce_rise_latency = 2;
  u_part.check_entry = 1'b1;

  // TAP abort in the middle of the scan
  start_run(cfg);
  while (u_cc.shift_count < 100) @(posedge clk);
  abort_window();
  u_tap.write_check(RegCtrl, CtrlAbort);
  finish_aborted(bit_of(StAbortTap), "TAP scan abort");

  // TAP abort while the partition reset acknowledge is outstanding
  u_part.reset_rise_latency = 2500;
  start_run(cfg);
  while (!part_rst_req) @(posedge clk);
  u_tap.write_check(RegCtrl, CtrlAbort);
  check(part_rst_req, "TAP exit abort: reset request already answered");
  finish_aborted(bit_of(StAbortTap), "TAP exit abort");
  u_part.reset_rise_latency = 3;

  // part_reset_i while the exit waits for a stale reset acknowledge to fall
  // The acknowledge stays high for longer than the next run takes.
  u_part.reset_fall_latency = 6000;
  run_hold_compare(cfg, "slow acknowledge fall", sigs);
  start_run(cfg);
  while (!scan_mode) @(posedge clk);
  while (scan_mode) @(posedge clk);
  repeat (10) @(posedge clk);
  check(!part_rst_req && iso_en && part_rst_ack, "partition exit abort: not waiting for the ack");
  u_part.force_reset(2);
  finish_aborted(bit_of(StAbortPart), "partition exit abort");
  u_part.reset_fall_latency = 1;

  run_hold_compare(cfg, "after the phase aborts", sigs);
endtask

task automatic test_reset_traffic();
  run_cfg_t cfg;
  signature_t sigs[$];
  logic [31:0] data;
  logic [31:0] count_before;
  logic [31:0] count_after;
  logic [63:0] status;
  logic slverr;

  set_watchdog(1_000_000);

  // Core reset while an APB table read waits for its data
  u_apb.write_check(WinGoldenBase + 12'h018, 32'h5EED_0018);
  u_apb.idle_max = 0;
  fork
    u_apb.read(WinGoldenBase + 12'h018, data, slverr);
    begin
      @(posedge psel);
      @(negedge clk);
      rst_n = 1'b0;
      repeat (4) @(negedge clk);
      rst_n = 1'b1;
    end
  join
  u_apb.idle_max = 2;
  check(!slverr && data === 32'h5EED_0018, $sformatf(
        "table read across a core reset: 0x%08h err %0d", data, slverr));
  check_register_resets("after the reset under APB traffic");
  u_apb.write_check(RegIrqEnable, 32'h7);

  // TCK reset while an access command crosses to the core
  u_apb.read(RegTapCmdCount, count_before, slverr);
  u_tap.idle_cycles = 0;
  u_tap.send_access(1'b1, RegHoldoff, 32'd33, status);
  u_tap.idle(1);
  trst_n = 1'b0;
  u_tap.idle(3);
  trst_n = 1'b1;
  u_tap.idle_cycles = 6;
  u_tap.idle(8);
  u_apb.read(RegTapCmdCount, count_after, slverr);
  u_apb.read(RegHoldoff, data, slverr);
  $display("TCK reset after update: command count %0d -> %0d, HOLDOFF %0d", count_before,
           count_after, data);
  if (count_after == count_before + 1) begin
    check(data == 32'd33, $sformatf("TCK reset: command counted but HOLDOFF is %0d", data));
  end else begin
    check(count_after == count_before && data == 32'd16, $sformatf(
          "TCK reset: command count %0d -> %0d with HOLDOFF %0d", count_before, count_after, data));
  end

  // The capture shows the core counter once PENDING clears
  u_tap.access_status(status);
  for (int unsigned poll = 0; poll < 8 && status[32]; poll++) u_tap.access_status(status);
  check(!status[32] && status[51:36] == count_after[15:0], $sformatf(
        "TCK reset: capture PENDING %0d count %0d, APB count %0d",
        status[32],
        status[51:36],
        count_after
        ));
  u_apb.write_check(RegHoldoff, 32'd16);

  // Both ports work afterwards
  u_tap.read_expect(RegId, BlockId);
  cfg = base_cfg(8, 16, 4);
  run_hold_compare(cfg, "after the resets", sigs);
endtask
