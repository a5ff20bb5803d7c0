// Memory handshake model

`timescale 1ns / 1ps

module kl_mbist_sys_bfm (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic mem_req_i,
    output logic mem_ack_o,
    input  logic busy_i
);

  typedef enum int unsigned {
    HangNone      = 0,
    HangNoRise    = 1,
    HangNoFall    = 2,
    HangStuckHigh = 3
  } hang_e;

  typedef enum int unsigned {
    StIdle,
    StRising,
    StHigh,
    StWaitBusy,
    StFalling,
    StWithdrawn,
    StHung
  } state_e;

  localparam realtime DriveDelay = 200ps;

  // Settings
  // A latency of n makes the block see the new acknowledge n edges after the
  // request edge, so 1 behaves like a loop from mem_req_o to mem_ack_i.
  int unsigned rise_latency = 1;
  int unsigned fall_latency = 1;
  bit wait_busy = 1'b0;
  hang_e hang_mode = HangNone;
  longint unsigned withdraw_edge = 0;
  int unsigned withdraw_after = 0;

  // Results
  int unsigned error_count = 0;
  string first_error = "";
  int unsigned request_count = 0;
  int unsigned withdraw_count = 0;
  longint unsigned cycle = 0;
  longint unsigned req_rise_edge = 0;
  longint unsigned req_fall_edge = 0;
  longint unsigned ack_high_edge = 0;
  longint unsigned ack_low_edge = 0;
  longint unsigned busy_low_edge = 0;

  state_e state = StIdle;
  int unsigned count = 0;
  logic req_q = 1'b0;

  initial mem_ack_o = 1'b0;

  // Check the block only after its first reset, because a gate-level run
  // starts from a random state
  bit reset_seen = 1'b0;
  always @(negedge rst_ni) reset_seen = 1'b1;

  function automatic void report_error(input string message);
    if (!reset_seen) return;
    error_count++;
    if (first_error == "") begin
      first_error = message;
    end
    $display("ERROR: sys: %s (cycle %0d, t=%0t)", message, cycle, $time);
  endfunction

  // Put every setting back to its default
  task automatic defaults();
    rise_latency = 1;
    fall_latency = 1;
    wait_busy = 1'b0;
    hang_mode = HangNone;
    withdraw_edge = 0;
    withdraw_after = 0;
  endtask

  task automatic clear_stats();
    request_count  = 0;
    withdraw_count = 0;
    req_rise_edge  = 0;
    req_fall_edge  = 0;
    ack_high_edge  = 0;
    ack_low_edge   = 0;
    busy_low_edge  = 0;
  endtask

  // Drive the acknowledge; the block sees it at the next edge
  function automatic void drive(input logic value);
    if (mem_ack_o == value) return;
    mem_ack_o = value;
    if (value) ack_high_edge = cycle + 1;
    else ack_low_edge = cycle + 1;
  endfunction

  // Hold the acknowledge high from now on, or leave a hang
  task automatic stick_high();
    hang_mode = HangStuckHigh;
    @(posedge clk_i);
    #(DriveDelay);
    drive(1'b1);
    state = StHung;
  endtask

  task automatic release_hang();
    hang_mode = HangNone;
    @(posedge clk_i);
    #(DriveDelay);
    drive(1'b0);
    state = StIdle;
  endtask

  always @(posedge clk_i) cycle <= cycle + 1;

  // Answer the request a little after each edge
  always @(posedge clk_i) begin
    #(DriveDelay);
    respond();
  end

  function automatic bit withdraw_due();
    if (withdraw_edge != 0 && cycle + 1 >= withdraw_edge) return 1'b1;
    if (withdraw_after != 0 && cycle + 1 >= ack_high_edge + withdraw_after) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void respond();
    logic req;
    req = mem_req_i;

    // Record the request edges and check the rise against the acknowledge
    // that the block saw at that edge
    if (req && !req_q) begin
      request_count++;
      req_rise_edge = cycle;
      if (mem_ack_o) begin
        report_error("mem_req_o rose while mem_ack_i was seen high");
      end
    end
    if (!req && req_q) begin
      req_fall_edge = cycle;
    end
    req_q = req;

    case (state)
      StIdle: begin
        if (req && hang_mode != HangNoRise && hang_mode != HangStuckHigh) begin
          count = rise_latency == 0 ? 1 : rise_latency;
          state = StRising;
        end
      end
      StHigh: begin
        if (!req) begin
          state = StWaitBusy;
        end else if (withdraw_due()) begin
          drive(1'b0);
          withdraw_count++;
          state = StWithdrawn;
        end
      end
      StWithdrawn: begin
        if (!req) state = StIdle;
      end
      default: ;
    endcase

    // Count the latencies in the same step, so that a latency of one answers
    // in the cycle of the request edge
    if (state == StRising) begin
      if (!req) begin
        state = StIdle;
      end else begin
        count--;
        if (count == 0) begin
          drive(1'b1);
          state = StHigh;
        end
      end
    end
    if (state == StWaitBusy) begin
      if (hang_mode == HangNoFall) begin
        state = StHung;
      end else if (!wait_busy || !busy_i) begin
        busy_low_edge = cycle;
        count = fall_latency == 0 ? 1 : fall_latency;
        state = StFalling;
      end
    end
    if (state == StFalling) begin
      count--;
      if (count == 0) begin
        drive(1'b0);
        state = StIdle;
      end
    end
  endfunction

endmodule
