// kl_part unit testbench

// The partition model and the monitor update their own state in order inside
// one clocked process, so blocking assignments are intended there.
/* verilator lint_off BLKSEQ */

module tb_kl_part;
  import kl_pkg::*;

  localparam int unsigned QuiesceTimeout = 20;
  localparam int unsigned ResetTimeout = 15;
  localparam int unsigned Holdoff = 6;
  localparam int unsigned WaitLimit = 200;

  logic    clk;
  logic    rst_n;
  kl_cfg_t cfg;
  logic    start;
  logic    abort;
  logic    seq_done;
  logic    seq_idle;
  logic    quiesce_req;
  logic    quiesce_ack;
  logic    iso_en;
  logic    scan_mode;
  logic    part_rst_req;
  logic    part_rst_ack;
  logic    part_reset;
  logic    scan_ready;
  logic    busy;
  logic    run_end;
  phase_e  phase;
  logic    part_abort;
  logic    quiesce_timeout;
  logic    reset_timeout;

  int      cycle;
  int      errors;

  kl_part dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .start_i          (start),
      .abort_i          (abort),
      .seq_done_i       (seq_done),
      .seq_idle_i       (seq_idle),
      .quiesce_req_o    (quiesce_req),
      .quiesce_ack_i    (quiesce_ack),
      .iso_en_o         (iso_en),
      .scan_mode_o      (scan_mode),
      .part_rst_req_o   (part_rst_req),
      .part_rst_ack_i   (part_rst_ack),
      .part_reset_i     (part_reset),
      .scan_ready_o     (scan_ready),
      .busy_o           (busy),
      .run_end_o        (run_end),
      .phase_o          (phase),
      .part_abort_o     (part_abort),
      .quiesce_timeout_o(quiesce_timeout),
      .reset_timeout_o  (reset_timeout)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string msg);
    $display("[%0d] ERROR: %s", cycle, msg);
    errors++;
  endtask

  task automatic expect_bit(input string name, input logic actual, input logic expected);
    if (actual !== expected) begin
      fail($sformatf("%s is %0b, expected %0b", name, actual, expected));
    end
  endtask

  // Advance to just after the next edge; the partition model runs before this.
  task automatic tick(input int count = 1);
    repeat (count) begin
      @(posedge clk);
      #2;
    end
  endtask

  // Partition model
  // A negative delay means the acknowledge never comes.
  bit model_quiesce;
  bit model_reset;
  int quiesce_delay;
  int quiesce_count;
  int reset_delay;
  int reset_count;

  always @(posedge clk) begin
    #1;
    if (model_quiesce) begin
      if (quiesce_req) begin
        quiesce_count++;
        if (quiesce_delay >= 0 && quiesce_count > quiesce_delay) quiesce_ack = 1'b1;
      end else begin
        quiesce_count = 0;
        quiesce_ack   = 1'b0;
      end
    end
    if (model_reset) begin
      if (part_rst_req) begin
        reset_count++;
        if (reset_delay >= 0 && reset_count > reset_delay) part_rst_ack = 1'b1;
      end else begin
        reset_count  = 0;
        part_rst_ack = 1'b0;
      end
    end
  end

  // Monitor
  // Sample in the middle of the cycle, where inputs hold the values that the
  // next edge takes.
  int   low_cycles;
  int   part_abort_count;
  int   quiesce_rise_count;
  int   quiesce_fall_cycle;
  bit   iso_seen;
  bit   reset_req_seen;
  logic prev_quiesce_req;
  logic prev_quiesce_ack;
  logic prev_scan_mode;
  logic prev_part_rst_ack;
  logic prev_part_rst_req;
  logic prev_pulses        [4];

  always @(negedge clk) begin
    if (!rst_n) begin
      low_cycles = 0;
    end else begin
      if (quiesce_req && !prev_quiesce_req) begin
        if (prev_quiesce_ack) fail("quiesce_req_o rose with quiesce_ack_i high");
        if (low_cycles <= int'(cfg.holdoff)) begin
          fail($sformatf("quiesce_req_o rose after %0d low cycles", low_cycles));
        end
      end
      if (quiesce_req && !prev_quiesce_req) quiesce_rise_count++;
      if (!quiesce_req && prev_quiesce_req) quiesce_fall_cycle = cycle;
      low_cycles = quiesce_req ? 0 : low_cycles + 1;

      if (iso_en && !quiesce_req) fail("iso_en_o without quiesce_req_o");
      if (scan_mode && !iso_en) fail("scan_mode_o without iso_en_o");
      if (part_rst_req && scan_mode) fail("part_rst_req_o with scan_mode_o");
      if (part_rst_req && !prev_part_rst_req) begin
        if (prev_scan_mode) fail("part_rst_req_o rose with scan_mode_o high");
        if (prev_part_rst_ack) fail("part_rst_req_o rose with part_rst_ack_i high");
      end
      if (run_end && (busy || quiesce_req || iso_en || part_rst_req)) begin
        fail("run_end_o with the partition still held");
      end
      if (scan_ready && !scan_mode) fail("scan_ready_o without scan_mode_o");
      if (prev_pulses[0] && run_end) fail("run_end_o longer than one cycle");
      if (prev_pulses[1] && part_abort) fail("part_abort_o longer than one cycle");
      if (prev_pulses[2] && quiesce_timeout) fail("quiesce_timeout_o longer than one cycle");
      if (prev_pulses[3] && reset_timeout) fail("reset_timeout_o longer than one cycle");

      if (part_abort) part_abort_count++;
      if (iso_en) iso_seen = 1'b1;
      if (part_rst_req) reset_req_seen = 1'b1;
    end
    prev_quiesce_req  = quiesce_req;
    prev_quiesce_ack  = quiesce_ack;
    prev_scan_mode    = scan_mode;
    prev_part_rst_ack = part_rst_ack;
    prev_part_rst_req = part_rst_req;
    prev_pulses       = '{run_end, part_abort, quiesce_timeout, reset_timeout};
  end

  // Stimulus helpers
  task automatic pulse_start();
    start = 1'b1;
    tick();
    start = 1'b0;
    expect_bit("busy_o", busy, 1'b1);
    if (phase != PhaseEntry) fail("phase_o is not entry after start");
  endtask

  task automatic pulse_abort();
    abort = 1'b1;
    tick();
    abort = 1'b0;
  endtask

  task automatic pulse_seq_done();
    seq_done = 1'b1;
    tick();
    seq_done = 1'b0;
  endtask

  task automatic wait_quiesce_req();
    int waited = 0;
    while (!quiesce_req) begin
      if (waited++ > WaitLimit) begin
        fail("quiesce_req_o never rose");
        return;
      end
      tick();
    end
  endtask

  task automatic wait_part_rst_ack();
    int waited = 0;
    while (!part_rst_ack) begin
      if (waited++ > WaitLimit) begin
        fail("part_rst_ack_i never rose");
        return;
      end
      tick();
    end
  endtask

  // Walk from the quiesce request into scan mode
  task automatic enter_scan();
    int waited = 0;
    wait_quiesce_req();
    while (!quiesce_ack) begin
      if (waited++ > WaitLimit) begin
        fail("quiesce_ack_i never rose");
        return;
      end
      expect_bit("iso_en_o", iso_en, 1'b0);
      tick();
    end
    tick();
    expect_bit("iso_en_o", iso_en, 1'b1);
    expect_bit("scan_mode_o", scan_mode, 1'b0);
    tick();
    expect_bit("scan_mode_o", scan_mode, 1'b1);
    expect_bit("scan_ready_o", scan_ready, 1'b1);
    if (phase != PhaseScan) fail("phase_o is not scan");
  endtask

  // Run the exit from the fall of scan_mode_o to the end of the run
  task automatic exit_with_ack();
    expect_bit("scan_mode_o", scan_mode, 1'b0);
    expect_bit("scan_ready_o", scan_ready, 1'b0);
    expect_bit("part_rst_req_o", part_rst_req, 1'b0);
    if (phase != PhaseExit) fail("phase_o is not exit");
    tick();
    expect_bit("part_rst_req_o", part_rst_req, 1'b1);
    wait_part_rst_ack();
    expect_bit("iso_en_o", iso_en, 1'b1);
    tick();
    expect_bit("part_rst_req_o", part_rst_req, 1'b0);
    expect_bit("iso_en_o", iso_en, 1'b0);
    expect_bit("quiesce_req_o", quiesce_req, 1'b0);
    expect_bit("run_end_o", run_end, 1'b1);
    expect_bit("busy_o", busy, 1'b0);
    expect_bit("reset_timeout_o", reset_timeout, 1'b0);
    if (phase != PhaseIdle) fail("phase_o is not idle after the run");
    tick();
    expect_bit("run_end_o", run_end, 1'b0);
  endtask

  // Close the previous case and open the next
  int case_errors;
  int cases_passed;
  int cases_failed;
  string case_name;

  task automatic close_case();
    if (case_name == "") return;
    if (errors == case_errors) begin
      cases_passed++;
      $display("tb_kl_part: PASS %s", case_name);
    end else begin
      cases_failed++;
      $display("tb_kl_part: FAIL %s", case_name);
    end
  endtask

  task automatic open_case(input string name);
    close_case();
    case_name   = name;
    case_errors = errors;
    $display("tb_kl_part: %s", name);
  endtask

  task automatic clear_seen();
    iso_seen = 1'b0;
    reset_req_seen = 1'b0;
  endtask

  // Start with quiesce_ack_i held high and time the end of the run
  task automatic stuck_ack_run(input int unsigned timeout);
    int start_cycle;
    int rises_before;
    clear_seen();
    cfg.quiesce_timeout = TimeoutWidth'(timeout);
    model_quiesce = 1'b0;
    quiesce_ack = 1'b1;
    rises_before = quiesce_rise_count;
    pulse_start();
    start_cycle = cycle;
    while (busy && cycle - start_cycle <= int'(timeout) + 2) begin
      expect_bit("quiesce_timeout_o", quiesce_timeout, 1'b0);
      tick();
    end
    if (cycle - start_cycle != int'(timeout)) begin
      fail($sformatf(
           "busy_o fell %0d cycles after start_i, expected %0d", cycle - start_cycle, timeout));
    end
    expect_bit("busy_o", busy, 1'b0);
    expect_bit("run_end_o", run_end, 1'b1);
    expect_bit("quiesce_timeout_o", quiesce_timeout, 1'b1);
    expect_bit("quiesce_req_o", quiesce_req, 1'b0);
    if (quiesce_rise_count != rises_before) fail("quiesce_req_o rose with quiesce_ack_i held high");
    if (iso_seen || reset_req_seen) fail("partition isolated or reset with a stuck acknowledge");
    tick();
    expect_bit("quiesce_timeout_o", quiesce_timeout, 1'b0);
    cfg.quiesce_timeout = TimeoutWidth'(QuiesceTimeout);
  endtask

  initial begin
    int rise_cycle;
    int fall_cycle;
    int expected_cycle;
    int aborts_before;

    errors = 0;
    cases_passed = 0;
    cases_failed = 0;
    case_name = "";
    cycle = 0;
    rst_n = 1'b1;
    cfg = '0;
    cfg.quiesce_timeout = TimeoutWidth'(QuiesceTimeout);
    cfg.reset_timeout = TimeoutWidth'(ResetTimeout);
    cfg.holdoff = HoldoffWidth'(Holdoff);
    start = 1'b0;
    abort = 1'b0;
    seq_done = 1'b0;
    seq_idle = 1'b1;
    quiesce_ack = 1'b0;
    part_rst_ack = 1'b0;
    part_reset = 1'b0;
    model_quiesce = 1'b1;
    model_reset = 1'b1;
    quiesce_delay = 3;
    reset_delay = 4;
    clear_seen();

    // Start out of reset so the reset falls on an edge
    #1;
    rst_n = 1'b0;
    tick(3);
    rst_n = 1'b1;
    tick(2);

    // Check the idle state
    open_case("reset values");
    expect_bit("busy_o", busy, 1'b0);
    expect_bit("quiesce_req_o", quiesce_req, 1'b0);
    if (phase != PhaseIdle) fail("phase_o is not idle after reset");

    // Run one normal pass
    open_case("entry and exit");
    tick(Holdoff);
    pulse_start();
    enter_scan();
    tick(5);
    expect_bit("scan_ready_o", scan_ready, 1'b1);
    pulse_seq_done();
    exit_with_ack();

    // Time out the quiesce acknowledge
    open_case("quiesce timeout");
    clear_seen();
    quiesce_delay = -1;
    tick(Holdoff + 2);
    pulse_start();
    wait_quiesce_req();
    rise_cycle = cycle;
    while (quiesce_req && cycle - rise_cycle <= int'(QuiesceTimeout) + 2) tick();
    if (cycle - rise_cycle != int'(QuiesceTimeout)) begin
      fail($sformatf("quiesce wait lasted %0d cycles", cycle - rise_cycle));
    end
    expect_bit("quiesce_timeout_o", quiesce_timeout, 1'b1);
    expect_bit("run_end_o", run_end, 1'b1);
    expect_bit("busy_o", busy, 1'b0);
    if (iso_seen || reset_req_seen) fail("partition isolated or reset after a quiesce timeout");
    fall_cycle = cycle;

    // Restart while a late acknowledge is still on its way
    open_case("holdoff with a late acknowledge and a restart");
    model_quiesce = 1'b0;
    pulse_start();
    tick();
    quiesce_ack = 1'b1;
    tick(Holdoff + 2);
    expect_bit("quiesce_req_o", quiesce_req, 1'b0);
    quiesce_ack = 1'b0;
    expected_cycle = cycle + 1;
    if (expected_cycle < fall_cycle + int'(Holdoff) + 1) begin
      expected_cycle = fall_cycle + int'(Holdoff) + 1;
    end
    wait_quiesce_req();
    if (cycle != expected_cycle) begin
      fail($sformatf("quiesce_req_o rose at %0d, expected %0d", cycle, expected_cycle));
    end
    model_quiesce = 1'b1;
    quiesce_delay = 2;
    enter_scan();
    pulse_seq_done();
    exit_with_ack();

    // Release a short late acknowledge inside the holdoff
    open_case("late acknowledge inside the holdoff");
    fall_cycle = quiesce_fall_cycle;
    model_quiesce = 1'b0;
    quiesce_ack = 1'b1;
    pulse_start();
    quiesce_ack = 1'b0;
    wait_quiesce_req();
    if (cycle != fall_cycle + int'(Holdoff) + 1) begin
      fail($sformatf("quiesce_req_o rose %0d cycles after its fall", cycle - fall_cycle));
    end
    model_quiesce = 1'b1;
    enter_scan();
    pulse_seq_done();
    exit_with_ack();

    // Time out the reset acknowledge
    open_case("reset timeout");
    reset_delay = -1;
    pulse_start();
    enter_scan();
    pulse_seq_done();
    tick();
    expect_bit("part_rst_req_o", part_rst_req, 1'b1);
    rise_cycle = cycle;
    while (part_rst_req && cycle - rise_cycle <= int'(ResetTimeout) + 2) tick();
    if (cycle - rise_cycle != int'(ResetTimeout)) begin
      fail($sformatf("reset wait lasted %0d cycles", cycle - rise_cycle));
    end
    expect_bit("reset_timeout_o", reset_timeout, 1'b1);
    expect_bit("iso_en_o", iso_en, 1'b0);
    expect_bit("quiesce_req_o", quiesce_req, 1'b0);
    expect_bit("run_end_o", run_end, 1'b1);
    expect_bit("busy_o", busy, 1'b0);
    reset_delay = 4;

    // Bound the wait for a stale reset acknowledge
    open_case("stale reset acknowledge");
    pulse_start();
    enter_scan();
    model_reset  = 1'b0;
    part_rst_ack = 1'b1;
    pulse_seq_done();
    tick(2);
    expect_bit("part_rst_req_o", part_rst_req, 1'b0);
    part_rst_ack = 1'b0;
    model_reset  = 1'b1;
    tick();
    expect_bit("part_rst_req_o", part_rst_req, 1'b1);
    wait_part_rst_ack();
    tick();
    expect_bit("run_end_o", run_end, 1'b1);
    expect_bit("reset_timeout_o", reset_timeout, 1'b0);

    // Time out a reset acknowledge that never falls
    open_case("stuck reset acknowledge");
    clear_seen();
    pulse_start();
    enter_scan();
    model_reset  = 1'b0;
    part_rst_ack = 1'b1;
    pulse_seq_done();
    fall_cycle = cycle;
    while (busy && cycle - fall_cycle <= int'(ResetTimeout) + 2) tick();
    if (cycle - fall_cycle != int'(ResetTimeout)) begin
      fail($sformatf("stuck acknowledge wait lasted %0d cycles", cycle - fall_cycle));
    end
    expect_bit("reset_timeout_o", reset_timeout, 1'b1);
    expect_bit("run_end_o", run_end, 1'b1);
    expect_bit("iso_en_o", iso_en, 1'b0);
    if (reset_req_seen) fail("part_rst_req_o rose with part_rst_ack_i high");
    part_rst_ack = 1'b0;
    model_reset  = 1'b1;

    // Share one reset timeout between a stale acknowledge and the new one
    open_case("stale acknowledge and reset timeout after an abort");
    clear_seen();
    pulse_start();
    enter_scan();
    seq_idle = 1'b0;
    model_reset = 1'b0;
    part_rst_ack = 1'b1;
    pulse_abort();
    seq_idle = 1'b1;
    while (scan_mode) tick();
    fall_cycle = cycle;
    tick(ResetTimeout - 5);
    expect_bit("part_rst_req_o", part_rst_req, 1'b0);
    part_rst_ack = 1'b0;
    while (busy && cycle - fall_cycle <= 2 * int'(ResetTimeout) + 2) tick();
    if (cycle - fall_cycle > int'(ResetTimeout) + 1) begin
      fail($sformatf(
           "exit after a stale acknowledge lasted %0d cycles, limit %0d",
           cycle - fall_cycle,
           ResetTimeout + 1
           ));
    end
    if (!reset_req_seen) fail("part_rst_req_o never rose after the stale acknowledge fell");
    expect_bit("reset_timeout_o", reset_timeout, 1'b1);
    expect_bit("run_end_o", run_end, 1'b1);
    expect_bit("part_rst_req_o", part_rst_req, 1'b0);
    expect_bit("iso_en_o", iso_en, 1'b0);
    model_reset = 1'b1;

    // Abort while the quiesce acknowledge is pending
    open_case("abort during entry");
    clear_seen();
    quiesce_delay = 8;
    pulse_start();
    wait_quiesce_req();
    tick(2);
    pulse_abort();
    while (quiesce_req && !run_end) begin
      expect_bit("iso_en_o", iso_en, 1'b0);
      tick();
    end
    expect_bit("run_end_o", run_end, 1'b1);
    expect_bit("quiesce_timeout_o", quiesce_timeout, 1'b0);
    if (iso_seen || reset_req_seen) fail("partition isolated or reset after an entry abort");

    // Abort into a quiesce timeout
    open_case("abort during entry with a timeout");
    clear_seen();
    quiesce_delay = -1;
    pulse_start();
    wait_quiesce_req();
    rise_cycle = cycle;
    pulse_abort();
    while (quiesce_req && cycle - rise_cycle <= int'(QuiesceTimeout) + 2) tick();
    if (cycle - rise_cycle != int'(QuiesceTimeout)) begin
      fail($sformatf("aborted quiesce wait lasted %0d cycles", cycle - rise_cycle));
    end
    expect_bit("quiesce_timeout_o", quiesce_timeout, 1'b1);
    expect_bit("run_end_o", run_end, 1'b1);
    if (iso_seen || reset_req_seen) fail("partition isolated or reset after an entry abort");

    // Abort in the cycle between isolation and scan mode
    open_case("abort while isolating");
    clear_seen();
    quiesce_delay = 3;
    tick(Holdoff + 2);
    pulse_start();
    wait_quiesce_req();
    while (!quiesce_ack) tick();
    tick();
    expect_bit("iso_en_o", iso_en, 1'b1);
    pulse_abort();
    expect_bit("iso_en_o", iso_en, 1'b0);
    expect_bit("quiesce_req_o", quiesce_req, 1'b0);
    expect_bit("scan_mode_o", scan_mode, 1'b0);
    expect_bit("run_end_o", run_end, 1'b1);
    if (reset_req_seen) fail("partition reset after an abort before scan mode");

    // Abort before the request is raised
    open_case("abort during the holdoff");
    quiesce_delay = 3;
    pulse_start();
    expect_bit("quiesce_req_o", quiesce_req, 1'b0);
    pulse_abort();
    expect_bit("run_end_o", run_end, 1'b1);
    expect_bit("busy_o", busy, 1'b0);
    expect_bit("quiesce_req_o", quiesce_req, 1'b0);

    // Abort in scan and wait for the sequencer to stop
    open_case("abort during scan");
    tick(Holdoff + 2);
    pulse_start();
    enter_scan();
    seq_idle = 1'b0;
    tick(3);
    pulse_abort();
    expect_bit("scan_ready_o", scan_ready, 1'b0);
    tick(4);
    expect_bit("scan_mode_o", scan_mode, 1'b1);
    seq_idle = 1'b1;
    tick();
    exit_with_ack();

    // Abort during exit
    open_case("abort during exit");
    reset_delay = 6;
    pulse_start();
    enter_scan();
    pulse_seq_done();
    tick();
    expect_bit("part_rst_req_o", part_rst_req, 1'b1);
    pulse_abort();
    expect_bit("part_rst_req_o", part_rst_req, 1'b1);
    wait_part_rst_ack();
    tick();
    expect_bit("run_end_o", run_end, 1'b1);
    expect_bit("reset_timeout_o", reset_timeout, 1'b0);
    reset_delay = 4;

    // Count part_reset_i only inside its window
    open_case("part_reset_i window");
    aborts_before = part_abort_count;
    part_reset = 1'b1;
    tick(3);
    part_reset = 1'b0;
    tick(Holdoff + 4);
    if (part_abort_count != aborts_before) fail("part_reset_i counted while idle");
    quiesce_delay = 12;
    pulse_start();
    wait_quiesce_req();
    part_reset = 1'b1;
    tick(4);
    part_reset = 1'b0;
    tick(2);
    part_reset = 1'b1;
    tick();
    part_reset = 1'b0;
    tick(4);
    if (part_abort_count != aborts_before + 2) begin
      fail($sformatf("%0d aborts counted during entry, expected 2", part_abort_count - aborts_before
           ));
    end
    enter_scan();
    part_reset = 1'b1;
    tick();
    part_reset = 1'b0;
    tick(4);
    if (part_abort_count != aborts_before + 3) fail("part_reset_i not counted in scan");
    reset_delay = 8;
    pulse_seq_done();
    tick();
    expect_bit("part_rst_req_o", part_rst_req, 1'b1);
    part_reset = 1'b1;
    wait_part_rst_ack();
    part_reset = 1'b0;
    tick(5);
    if (part_abort_count != aborts_before + 3) fail("part_reset_i counted after the reset request");

    // Time out an acknowledge that is high before the request
    open_case("acknowledge held high at start");
    tick(Holdoff + 2);
    stuck_ack_run(QuiesceTimeout);
    stuck_ack_run(1);

    // Abort on the edge that takes the last high sample
    open_case("abort meeting a stuck acknowledge timeout");
    clear_seen();
    pulse_start();
    tick(QuiesceTimeout - 1);
    expect_bit("busy_o", busy, 1'b1);
    pulse_abort();
    expect_bit("run_end_o", run_end, 1'b1);
    expect_bit("busy_o", busy, 1'b0);
    expect_bit("quiesce_timeout_o", quiesce_timeout, 1'b0);
    expect_bit("quiesce_req_o", quiesce_req, 1'b0);

    // Run cleanly once the acknowledge falls
    open_case("run after a stuck acknowledge falls");
    clear_seen();
    quiesce_ack   = 1'b0;
    model_quiesce = 1'b1;
    quiesce_delay = 3;
    reset_delay   = 4;
    tick(2);
    pulse_start();
    enter_scan();
    pulse_seq_done();
    exit_with_ack();

    // Drop the acknowledge one sample short of the timeout
    open_case("acknowledge falling inside the timeout");
    clear_seen();
    model_quiesce = 1'b0;
    quiesce_ack   = 1'b1;
    tick(Holdoff + 2);
    pulse_start();
    tick(QuiesceTimeout - 1);
    expect_bit("busy_o", busy, 1'b1);
    quiesce_ack = 1'b0;
    tick();
    expect_bit("quiesce_req_o", quiesce_req, 1'b1);
    expect_bit("quiesce_timeout_o", quiesce_timeout, 1'b0);
    model_quiesce = 1'b1;
    enter_scan();
    pulse_seq_done();
    exit_with_ack();

    tick(5);
    close_case();
    $display("%0d passed, %0d failed", cases_passed, cases_failed);
    if (cases_failed != 0) $fatal(1, "tb_kl_part: %0d errors", errors);
    $finish;
  end

  // Stop a hung test
  initial begin
    #200000;
    $fatal(1, "tb_kl_part: timeout");
  end

  // Cycle watchdog
  localparam longint unsigned WatchdogCycles = 1_000_000;
  `include "kl_watchdog.svh"

endmodule
