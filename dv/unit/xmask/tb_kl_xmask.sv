// kl_xmask unit testbench

`timescale 1ns / 1ps

module tb_kl_xmask;
  import kl_pkg::*;

  localparam int unsigned LaneWidth = 32;
  localparam int unsigned Lanes = MaskRamDataWidth / LaneWidth;
  localparam int unsigned UpperLanes = (NumChains - MaskRamDataWidth + LaneWidth - 1) / LaneWidth;
  localparam int unsigned ReadyLimit = 40;
  localparam int unsigned StallLimit = 64;

  logic                        clk;
  logic                        rst_n;
  kl_cfg_t                     cfg;
  logic                        start;
  logic                        shift;
  kl_tag_t                     tag;
  kl_event_t                   evt;
  logic        [NumChains-1:0] scan_out;
  logic                        ready;
  logic        [NumChains-1:0] masked;
  kl_tag_t                     masked_tag;
  kl_tbl_req_t                 tbl_req;
  kl_tbl_rsp_t                 tbl_rsp;

  logic        [NumChains-1:0] set_mask    [  MaskSets];
  logic        [ PatWidth-1:0] desc_first  [MaskRanges];
  logic        [          3:0] desc_set    [MaskRanges];
  int                          range_of    [        64];

  int                          errors;
  int                          passed;
  int                          failed;
  int                          stalls;
  int                          case_errors;

  kl_xmask dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .test_en_i (1'b0),
      .cfg_i     (cfg),
      .start_i   (start),
      .shift_i   (shift),
      .tag_i     (tag),
      .event_i   (evt),
      .scan_out_i(scan_out),
      .ready_o   (ready),
      .masked_o  (masked),
      .tag_o     (masked_tag),
      .tbl_req_i (tbl_req),
      .tbl_rsp_o (tbl_rsp)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic fail(input string msg);
    $display("[%0t] ERROR: %s", $time, msg);
    errors++;
  endtask

  // Close one scenario
  task automatic finish_case(input string name);
    if (errors == case_errors) begin
      $display("tb_kl_xmask: %s passed", name);
      passed++;
    end else begin
      $display("tb_kl_xmask: %s FAILED", name);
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
        fail($sformatf("table access to %0d got no ack", addr));
        break;
      end
      @(negedge clk);
    end
    rdata = tbl_rsp.rdata;
    @(negedge clk);
    tbl_req = '0;
    if (tbl_rsp.ack) fail("ack longer than one cycle");
  endtask

  task automatic tbl_write(input int addr, input logic [31:0] wdata, input logic [3:0] strb);
    logic [31:0] unused;
    tbl_access(1'b1, addr, wdata, strb, unused);
  endtask

  task automatic tbl_read(input int addr, output logic [31:0] rdata);
    tbl_access(1'b0, addr, '0, '0, rdata);
  endtask

  // Build a random chain vector
  function automatic logic [NumChains-1:0] random_chains();
    logic [NumChains-1:0] value;
    for (int i = 0; i < NumChains; i += 32) begin
      value[i+:32] = $urandom;
    end
    return value;
  endfunction

  // Store a mask set through the window
  task automatic write_set(input int set, input logic [NumChains-1:0] mask);
    logic [2*MaskRamDataWidth-1:0] words;
    set_mask[set] = mask;
    words = '0;
    words[NumChains-1:0] = mask;
    for (int lane = 0; lane < Lanes; lane++) begin
      tbl_write((2 * set) * Lanes + lane, words[lane*LaneWidth+:LaneWidth], 4'hf);
    end
    for (int lane = 0; lane < UpperLanes; lane++) begin
      tbl_write((2 * set + 1) * Lanes + lane, words[MaskRamDataWidth+lane*LaneWidth+:LaneWidth],
                4'hf);
    end
  endtask

  task automatic write_desc(input int index, input int first, input int set);
    logic [31:0] value;
    desc_first[index] = PatWidth'(first);
    desc_set[index] = 4'(set);
    value = '0;
    value[PatWidth-1:0] = PatWidth'(first);
    value[27:24] = 4'(set);
    tbl_write(MaskDescWord * Lanes + index, value, 4'hf);
  endtask

  // Work out which range masks each pattern
  task automatic plan_ranges(input int ranges, input int patterns);
    int used;
    used = 1;
    while (used < ranges && desc_first[used] > (used == 1 ? 0 : desc_first[used-1])) begin
      used++;
    end
    for (int p = 0; p < patterns; p++) begin
      range_of[p] = 0;
      for (int d = 1; d < used; d++) begin
        if (p >= desc_first[d]) range_of[p] = d;
      end
    end
  endtask

  // Shift one unload edge and check the gated bits on the next cycle
  task automatic unload_shift(input int pattern, input logic valid);
    logic [NumChains-1:0] data;
    logic [NumChains-1:0] mask;
    logic [NumChains-1:0] expected;
    data = random_chains();
    mask = '0;
    if (valid) mask = set_mask[desc_set[range_of[pattern]]];
    shift = 1'b1;
    tag = '0;
    tag.valid = valid;
    tag.pat_last = valid;
    tag.interval = IntvWidth'(pattern);
    // Masked chains carry X to show that the gate blocks unknowns
    for (int c = 0; c < NumChains; c++) begin
      scan_out[c] = mask[c] ? 1'bx : data[c];
    end
    expected = data & ~mask;
    @(negedge clk);
    shift = 1'b0;
    tag = '0;
    scan_out = random_chains();
    if (valid) begin
      if (masked !== expected) begin
        fail($sformatf("pattern %0d: masked bits differ from range %0d", pattern, range_of[pattern]
             ));
      end
      if (masked_tag.valid !== 1'b1 || masked_tag.interval !== IntvWidth'(pattern)) begin
        fail($sformatf("pattern %0d: tag not carried", pattern));
      end
    end
  endtask

  // Raise one boundary event once the mask is ready
  task automatic boundary(input logic first, input int pattern);
    while (!ready && stalls < StallLimit) begin
      stalls++;
      @(negedge clk);
    end
    evt = '0;
    evt.valid = 1'b1;
    evt.first = first;
    evt.reseed = first;
    evt.unload_valid = !first;
    evt.unload_pattern = PatWidth'(pattern);
    @(negedge clk);
    evt = '0;
  endtask

  // Apply a run at the fastest pattern rate (L = 1, full rate)
  task automatic run(input int ranges, input int patterns);
    int waited;
    cfg = '0;
    cfg.mask_ranges = 5'(ranges);
    plan_ranges(ranges, patterns);
    stalls = 0;
    start  = 1'b1;
    @(negedge clk);
    start = 1'b0;
    if (ready) fail("ready stayed high after start");
    waited = 0;
    while (!ready && waited < ReadyLimit) begin
      waited++;
      @(negedge clk);
    end
    if (!ready) fail("preparation did not finish");
    $display("tb_kl_xmask: ready %0d cycles after start", waited + 1);

    // Shift, idle, event, idle for every pattern
    boundary(1'b1, 0);
    @(negedge clk);
    for (int p = 0; p < patterns; p++) begin
      unload_shift(p - 1, p > 0);
      @(negedge clk);
      boundary(1'b0, p);
      @(negedge clk);
    end
    unload_shift(patterns - 1, 1'b1);
    if (stalls != 0) fail($sformatf("%0d cycles of stall waiting for the mask", stalls));
  endtask

  initial begin
    logic [31:0] value;
    errors = 0;
    passed = 0;
    failed = 0;
    case_errors = 0;
    cfg = '0;
    start = 1'b0;
    shift = 1'b0;
    tag = '0;
    evt = '0;
    tbl_req = '0;
    scan_out = '0;

    // Start out of reset so the reset falls on an edge
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    $display("tb_kl_xmask: table read, merge and write");
    tbl_write(MaskDescWord * Lanes + 3, 32'ha5a5_a5a5, 4'hf);
    tbl_write(MaskDescWord * Lanes + 4, 32'h0f0f_0f0f, 4'hf);
    tbl_write(MaskDescWord * Lanes + 5, 32'h1234_5678, 4'hf);
    tbl_write(MaskDescWord * Lanes + 4, 32'hcafe_beef, 4'b0101);
    tbl_write(MaskDescWord * Lanes + 4, 32'hffff_ffff, 4'b0000);
    tbl_read(MaskDescWord * Lanes + 4, value);
    if (value !== 32'h0ffe_0fef) fail($sformatf("merged lane reads %08x", value));
    tbl_read(MaskDescWord * Lanes + 3, value);
    if (value !== 32'ha5a5_a5a5) fail($sformatf("lane below the merge reads %08x", value));
    tbl_read(MaskDescWord * Lanes + 5, value);
    if (value !== 32'h1234_5678) fail($sformatf("lane above the merge reads %08x", value));
    tbl_write(511, 32'h8000_0001, 4'hf);
    tbl_read(511, value);
    if (value !== 32'h8000_0001) fail($sformatf("last window word reads %08x", value));
    finish_case("table window");

    // Program the sets
    for (int s = 0; s < MaskSets; s++) begin
      write_set(s, random_chains());
    end
    write_set(9, '1);
    write_set(4, '0);

    $display("tb_kl_xmask: three ranges, descriptor 0 first pattern ignored");
    write_desc(0, 7, 5);
    write_desc(1, 3, 2);
    write_desc(2, 5, 9);
    write_desc(3, 6, 4);
    run(3, 10);
    finish_case("three ranges");

    $display("tb_kl_xmask: a descriptor that does not advance ends the swaps");
    write_desc(3, 4, 4);
    write_desc(4, 8, 1);
    run(5, 10);
    finish_case("descriptor not reached");

    $display("tb_kl_xmask: one range never swaps");
    write_desc(1, 2, 2);
    run(1, 6);
    finish_case("one range");

    $display("tb_kl_xmask: second range at pattern 0 is never reached");
    write_desc(1, 0, 2);
    run(2, 6);
    finish_case("range at pattern 0");

    $display("tb_kl_xmask: sixteen one-pattern ranges at the fastest rate");
    for (int d = 0; d < MaskRanges; d++) begin
      write_desc(d, d, (d * 7) % MaskSets);
    end
    run(16, 20);
    finish_case("sixteen ranges");

    $display("tb_kl_xmask: table access after a run");
    tbl_read(MaskDescWord * Lanes + 9, value);
    if (value[PatWidth-1:0] !== PatWidth'(9)) fail($sformatf("descriptor 9 reads %08x", value));
    finish_case("table after run");

    if (errors == 0) $display("tb_kl_xmask: PASS");
    else $display("tb_kl_xmask: FAIL with %0d errors", errors);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Cycle watchdog
  localparam longint unsigned WatchdogCycles = 100_000;
  `include "kl_watchdog.svh"

endmodule
