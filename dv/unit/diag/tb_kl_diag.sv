// kl_diag unit testbench

`timescale 1ns / 1ps

module tb_kl_diag;
  import kl_pkg::*;

  localparam int unsigned ReadyLimit = 8;
  localparam int unsigned SigSpacing = 4;
  localparam int unsigned StallLimit = 64;

  logic                           clk;
  logic                           rst_n;
  kl_cfg_t                        cfg;
  logic                           start;
  logic                           abort;
  kl_sig_t                        sig;
  logic                           ready;
  logic                           done;
  logic                           fail;
  kl_diag_status_t                status;
  kl_tbl_req_t                    tbl_req;
  kl_tbl_rsp_t                    tbl_rsp;

  logic            [SigWidth-1:0] golden      [MaxIntervals];
  logic            [SigWidth-1:0] sent        [MaxIntervals];

  int                             errors;
  int                             passed;
  int                             failed;
  int                             case_errors;
  int                             done_count;
  int                             fail_count;
  int                             stalls;

  kl_diag dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .test_en_i(1'b0),
      .cfg_i    (cfg),
      .start_i  (start),
      .abort_i  (abort),
      .run_end_i(1'b0),
      .sig_i    (sig),
      .ready_o  (ready),
      .done_o   (done),
      .fail_o   (fail),
      .status_o (status),
      .tbl_req_i(tbl_req),
      .tbl_rsp_o(tbl_rsp)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Count the pulses
  always @(posedge clk) begin
    if (rst_n && done === 1'b1) done_count++;
    if (rst_n && fail === 1'b1) fail_count++;
  end

  task automatic fail_check(input string msg);
    $display("[%0t] ERROR: %s", $time, msg);
    errors++;
  endtask

  // Close one scenario
  task automatic finish_case(input string name);
    if (errors == case_errors) begin
      $display("tb_kl_diag: %s passed", name);
      passed++;
    end else begin
      $display("tb_kl_diag: %s FAILED", name);
      failed++;
    end
    case_errors = errors;
  endtask

  // Run one table access
  task automatic tbl_access(input logic write, input int addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata);
    int waited;
    tbl_req.req = 1'b1;
    tbl_req.write = write;
    tbl_req.addr = TableAddrWidth'(addr);
    tbl_req.wdata = wdata;
    tbl_req.strb = strb;
    waited = 0;
    @(negedge clk);
    while (!tbl_rsp.ack) begin
      waited++;
      if (waited > 8) begin
        fail_check($sformatf("table access to %0d got no ack", addr));
        break;
      end
      @(negedge clk);
    end
    rdata = tbl_rsp.rdata;
    @(negedge clk);
    tbl_req = '0;
    if (tbl_rsp.ack) fail_check("ack longer than one cycle");
  endtask

  task automatic tbl_write(input int addr, input logic [31:0] wdata, input logic [3:0] strb);
    logic [31:0] unused;
    tbl_access(1'b1, addr, wdata, strb, unused);
  endtask

  task automatic tbl_read(input int addr, output logic [31:0] rdata);
    tbl_access(1'b0, addr, '0, '0, rdata);
  endtask

  task automatic write_golden(input int entry, input logic [SigWidth-1:0] value);
    golden[entry] = value;
    tbl_write(2 * entry, value[31:0], 4'hf);
    tbl_write(2 * entry + 1, value[63:32], 4'hf);
  endtask

  task automatic read_golden(input int entry, output logic [SigWidth-1:0] value);
    logic [31:0] half;
    tbl_read(2 * entry, half);
    value[31:0] = half;
    tbl_read(2 * entry + 1, half);
    value[63:32] = half;
  endtask

  function automatic logic [SigWidth-1:0] random_sig();
    return {$urandom, $urandom};
  endfunction

  // Start a run and wait for the first golden value
  task automatic begin_run(input diag_mode_e mode);
    int waited;
    cfg = '0;
    cfg.diag_mode = mode;
    done_count = 0;
    fail_count = 0;
    stalls = 0;
    start = 1'b1;
    @(negedge clk);
    start  = 1'b0;
    waited = 0;
    while (!ready && waited < ReadyLimit) begin
      waited++;
      @(negedge clk);
    end
    if (!ready) fail_check("golden value not ready after start");
    if (mode == DiagDump && waited != 0) fail_check("dump mode not ready at once");
    $display("tb_kl_diag: ready %0d cycles after start", waited + 1);
    if (status.fail_map !== '0 || status.first_fail_valid !== 1'b0) begin
      fail_check("results not cleared by start");
    end
  endtask

  // Send one interval signature, then idle to the next slot
  task automatic send_sig(input int interval, input logic [SigWidth-1:0] value, input logic last);
    while (!ready && stalls < StallLimit) begin
      stalls++;
      @(negedge clk);
    end
    sent[interval] = value;
    sig.valid = 1'b1;
    sig.run_last = last;
    sig.interval = IntvWidth'(interval);
    sig.signature = value;
    @(negedge clk);
    sig = '0;
    repeat (SigSpacing - 1) @(negedge clk);
  endtask

  // Compare a run of intervals with a few planted miscompares
  task automatic compare_run(input int intervals, input int bad_a, input int bad_b);
    logic [MaxIntervals-1:0] expected_map;
    logic [SigWidth-1:0] value;
    expected_map = '0;
    begin_run(DiagCompare);
    for (int i = 0; i < intervals; i++) begin
      value = golden[i];
      if (i == bad_a || i == bad_b) begin
        value[i%SigWidth] = ~value[i%SigWidth];
        expected_map[i]   = 1'b1;
      end
      send_sig(i, value, i == intervals - 1);
    end
    repeat (2) @(negedge clk);
    if (stalls != 0) fail_check($sformatf("%0d cycles of stall waiting for golden", stalls));
    if (done_count != 1) fail_check($sformatf("done pulsed %0d times", done_count));
    if (fail_count != $countones(expected_map)) begin
      fail_check($sformatf("fail pulsed %0d times", fail_count));
    end
    if (status.fail_map !== expected_map) fail_check($sformatf("fail map %016x", status.fail_map));
    if (status.first_fail_valid !== 1'b1 || status.first_fail !== IntvWidth'(bad_a)) begin
      fail_check($sformatf("first fail %0d", status.first_fail));
    end
    if (status.last_signature !== sent[intervals-1]) fail_check("last signature not kept");
  endtask

  initial begin
    logic [31:0] value;
    logic [SigWidth-1:0] word;
    errors = 0;
    passed = 0;
    failed = 0;
    case_errors = 0;
    done_count = 0;
    fail_count = 0;
    cfg = '0;
    start = 1'b0;
    abort = 1'b0;
    sig = '0;
    tbl_req = '0;

    // Start out of reset so the reset falls on an edge
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    $display("tb_kl_diag: table read, merge and write");
    write_golden(10, 64'h0123_4567_89ab_cdef);
    tbl_write(21, 32'hdead_beef, 4'b1010);
    tbl_write(20, 32'hffff_ffff, 4'b0000);
    read_golden(10, word);
    if (word !== 64'hde23_be67_89ab_cdef) fail_check($sformatf("merged entry reads %016x", word));
    tbl_write(20, 32'h5566_7788, 4'b0011);
    tbl_read(20, value);
    if (value !== 32'h89ab_7788) fail_check($sformatf("low half reads %08x", value));
    finish_case("table window");

    // Program every golden entry
    for (int i = 0; i < MaxIntervals; i++) begin
      write_golden(i, random_sig());
    end

    $display("tb_kl_diag: compare with two miscompares at the fastest rate");
    compare_run(8, 2, 5);
    finish_case("compare");

    $display("tb_kl_diag: compare of 64 intervals");
    compare_run(MaxIntervals, 17, 63);
    finish_case("compare all intervals");

    $display("tb_kl_diag: dump writes every signature");
    begin_run(DiagDump);
    for (int i = 0; i < 6; i++) begin
      send_sig(i, random_sig(), i == 5);
    end
    repeat (2) @(negedge clk);
    if (done_count != 1) fail_check($sformatf("done pulsed %0d times", done_count));
    if (fail_count != 0) fail_check("fail pulsed in dump mode");
    for (int i = 0; i < 6; i++) begin
      read_golden(i, word);
      if (word !== sent[i]) fail_check($sformatf("entry %0d reads %016x", i, word));
      golden[i] = word;
    end
    read_golden(6, word);
    if (word !== golden[6]) fail_check("entry past the run was written");
    finish_case("dump");

    $display("tb_kl_diag: abort keeps the results");
    begin_run(DiagCompare);
    send_sig(0, golden[0], 1'b0);
    send_sig(1, ~golden[1], 1'b0);
    send_sig(2, golden[2], 1'b0);
    abort = 1'b1;
    @(negedge clk);
    abort = 1'b0;
    sig.valid = 1'b1;
    sig.run_last = 1'b1;
    sig.interval = IntvWidth'(3);
    sig.signature = ~golden[3];
    @(negedge clk);
    sig = '0;
    repeat (4) @(negedge clk);
    if (done_count != 0) fail_check("done after an abort");
    if (status.fail_map !== 64'h2) fail_check($sformatf("fail map %016x", status.fail_map));
    if (status.first_fail !== IntvWidth'(1)) fail_check("first fail lost");
    if (status.last_signature !== golden[2]) fail_check("signature taken after the abort");
    read_golden(3, word);
    if (word !== golden[3]) fail_check("table changed by the abort");
    finish_case("abort");

    $display("tb_kl_diag: a new start clears the results");
    compare_run(3, 0, 0);
    finish_case("restart");

    if (errors == 0) $display("tb_kl_diag: PASS");
    else $display("tb_kl_diag: FAIL with %0d errors", errors);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Cycle watchdog
  localparam longint unsigned WatchdogCycles = 100_000;
  `include "kl_watchdog.svh"

endmodule
