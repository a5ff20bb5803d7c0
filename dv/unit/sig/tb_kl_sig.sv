// kl_sig unit testbench

`timescale 1ns / 1ps

module tb_kl_sig;
  import kl_pkg::*;

  localparam int unsigned Intervals = 12;
  localparam int unsigned MaxBeats = 40;
  localparam int unsigned DrainCycles = 4;

  logic                    clk;
  logic                    rst_n;
  logic                    start;
  logic    [NumChains-1:0] masked;
  kl_tag_t                 tag;
  kl_sig_t                 sig;

  string                   trace_path;
  int                      trace;
  int                      signatures;
  int                      errors;

  kl_sig dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .test_en_i(1'b0),
      .start_i (start),
      .masked_i(masked),
      .tag_i   (tag),
      .sig_o   (sig)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Fill the masked vector with random bits
  function automatic logic [NumChains-1:0] random_chains();
    logic [NumChains-1:0] value;
    for (int w = 0; w < NumChains; w += 32) begin
      value = (value << 32) | NumChains'($urandom());
    end
    return value;
  endfunction

  // Drive one cycle and log it when it is absorbed
  task automatic drive(input logic valid, input logic last, input logic run_last,
                       input int interval);
    masked        = random_chains();
    tag           = '0;
    tag.valid     = valid;
    tag.pat_last  = last;
    tag.intv_last = last;
    tag.run_last  = run_last;
    tag.interval  = IntvWidth'(interval);
    if (valid) begin
      $fdisplay(trace, "B %0d %h", interval, masked);
    end
    @(posedge clk);
    #1;
  endtask

  // Send some beats that must not reach the signature
  task automatic idle_beats(input int count);
    for (int i = 0; i < count; i++) begin
      drive(1'b0, 1'b0, 1'b0, 0);
    end
  endtask

  // Record every signature handed over
  always @(posedge clk) begin
    if (rst_n && sig.valid) begin
      $fdisplay(trace, "S %0d %0d %h", sig.interval, sig.run_last, sig.signature);
      signatures++;
    end
  end

  initial begin
    if (!$value$plusargs("trace=%s", trace_path)) begin
      trace_path = "sig_trace.txt";
    end
    trace      = $fopen(trace_path, "w");
    signatures = 0;
    errors     = 0;
    void'($urandom(32'd7));
    rst_n  = 1'b1;
    start  = 1'b0;
    masked = '0;
    tag    = '0;

    // Start out of reset so the reset falls on an edge
    #1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // Abandon a partial interval with a new start
    $display("tb_kl_sig: partial interval cut by start");
    for (int i = 0; i < 5; i++) begin
      masked    = random_chains();
      tag       = '0;
      tag.valid = 1'b1;
      @(posedge clk);
      #1;
    end
    tag = '0;
    repeat (2) @(posedge clk);
    #1;
    start = 1'b1;
    @(posedge clk);
    #1;
    start = 1'b0;
    $fdisplay(trace, "R");

    // Run intervals of random length with gaps
    $display("tb_kl_sig: %0d intervals with gaps and back-to-back beats", Intervals);
    for (int n = 0; n < Intervals; n++) begin
      int beats;
      beats = 1 + int'($urandom_range(MaxBeats - 1));
      if (n == 3) begin
        beats = 1;
      end
      for (int b = 0; b < beats; b++) begin
        drive(1'b1, b == beats - 1, (n == Intervals - 1) && (b == beats - 1), n);
        if ((n % 2) == 1) begin
          idle_beats(int'($urandom_range(2)));
        end
      end
      if (n != 5) begin
        idle_beats(int'($urandom_range(3)));
      end
    end
    idle_beats(DrainCycles);

    if (signatures != Intervals) begin
      $display("tb_kl_sig: ERROR %0d signatures, expected %0d", signatures, Intervals);
      errors++;
    end
    $fclose(trace);
    if (errors == 0) begin
      $display("tb_kl_sig: trace written, %0d signatures", signatures);
    end else begin
      $display("tb_kl_sig: FAIL");
    end
    $finish;
  end

  // Cycle watchdog
  localparam longint unsigned WatchdogCycles = 100_000;
  `include "kl_watchdog.svh"

endmodule
