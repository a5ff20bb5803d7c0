// Partition handshake

`include "kl_assert.svh"

module kl_part
  import kl_pkg::*;
(
    input  logic    clk_i,
    input  logic    rst_ni,
    // Only the three timeouts and the holdoff are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  kl_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    start_i,
    input  logic    abort_i,
    input  logic    seq_done_i,
    input  logic    seq_idle_i,
    output logic    quiesce_req_o,
    input  logic    quiesce_ack_i,
    output logic    iso_en_o,
    output logic    scan_mode_o,
    output logic    part_rst_req_o,
    input  logic    part_rst_ack_i,
    input  logic    part_reset_i,
    output logic    scan_ready_o,
    output logic    busy_o,
    output logic    run_end_o,
    output phase_e  phase_o,
    output logic    part_abort_o,
    output logic    quiesce_timeout_o,
    output logic    reset_timeout_o
);

  typedef enum logic [2:0] {
    StIdle     = 3'd0,
    StHoldoff  = 3'd1,
    StQuiesce  = 3'd2,
    StIsolate  = 3'd3,
    StScan     = 3'd4,
    StExitWait = 3'd5,
    StReset    = 3'd6
  } state_e;

  state_e                    state_q;
  state_e                    state_d;
  logic                      quiesce_req_q;
  logic                      quiesce_req_d;
  logic                      iso_en_q;
  logic                      iso_en_d;
  logic                      scan_mode_q;
  logic                      scan_mode_d;
  logic                      part_rst_req_q;
  logic                      part_rst_req_d;
  logic                      aborted_q;
  logic                      aborted_d;
  logic                      run_end_q;
  logic                      run_end_d;
  logic                      quiesce_timeout_q;
  logic                      quiesce_timeout_d;
  logic                      reset_timeout_q;
  logic                      reset_timeout_d;
  logic   [TimeoutWidth-1:0] timer_q;
  logic   [TimeoutWidth-1:0] timer_d;
  logic   [TimeoutWidth-1:0] timer_limit;
  logic                      timer_expired;
  logic   [HoldoffWidth-1:0] holdoff_q;
  logic   [HoldoffWidth-1:0] holdoff_d;
  logic                      holdoff_done;
  logic                      part_reset_sync;
  logic                      part_reset_q;
  logic                      part_abort_q;
  logic                      part_abort_d;

  // Count cycles since quiesce_req_o fell
  // The count restarts at reset as well, because a reset can drop a request
  // whose acknowledge is still on its way.
  always_comb begin
    holdoff_d = holdoff_q;
    if (quiesce_req_q) begin
      holdoff_d = '0;
    end else if (holdoff_q != '1) begin
      holdoff_d = holdoff_q + 1'b1;
    end
  end

  assign holdoff_done  = (holdoff_q >= cfg_i.holdoff);

  // Select the wait limit
  assign timer_limit   = (phase_o == PhaseEntry) ? cfg_i.quiesce_timeout : cfg_i.reset_timeout;
  assign timer_expired = (timer_q >= timer_limit);

  // Sequence the partition
  always_comb begin
    state_d = state_q;
    quiesce_req_d = quiesce_req_q;
    iso_en_d = iso_en_q;
    scan_mode_d = scan_mode_q;
    part_rst_req_d = part_rst_req_q;
    aborted_d = aborted_q;
    timer_d = timer_q;
    run_end_d = 1'b0;
    quiesce_timeout_d = 1'b0;
    reset_timeout_d = 1'b0;

    unique case (state_q)
      StIdle: begin
        if (start_i) begin
          state_d   = StHoldoff;
          aborted_d = 1'b0;
          timer_d   = TimeoutWidth'(1);
        end
      end

      // Nothing has been requested yet, so an abort ends the run at once. The
      // timer counts consecutive cycles of a high acknowledge.
      StHoldoff: begin
        if (abort_i || (quiesce_ack_i && timer_expired)) begin
          state_d = StIdle;
          quiesce_timeout_d = !abort_i;
          run_end_d = 1'b1;
        end else if (!quiesce_ack_i && holdoff_done) begin
          state_d = StQuiesce;
          quiesce_req_d = 1'b1;
          timer_d = TimeoutWidth'(1);
        end else begin
          timer_d = quiesce_ack_i ? timer_q + 1'b1 : TimeoutWidth'(1);
        end
      end

      StQuiesce: begin
        if (abort_i) begin
          aborted_d = 1'b1;
        end
        if (quiesce_ack_i) begin
          if (abort_i || aborted_q) begin
            state_d = StIdle;
            quiesce_req_d = 1'b0;
            run_end_d = 1'b1;
          end else begin
            state_d  = StIsolate;
            iso_en_d = 1'b1;
          end
        end else if (timer_expired) begin
          state_d = StIdle;
          quiesce_req_d = 1'b0;
          quiesce_timeout_d = 1'b1;
          run_end_d = 1'b1;
        end else begin
          timer_d = timer_q + 1'b1;
        end
      end

      // Scan mode has not risen, so the partition is released without a reset.
      StIsolate: begin
        if (abort_i) begin
          state_d = StIdle;
          quiesce_req_d = 1'b0;
          iso_en_d = 1'b0;
          run_end_d = 1'b1;
        end else begin
          state_d = StScan;
          scan_mode_d = 1'b1;
        end
      end

      StScan: begin
        if (abort_i) begin
          aborted_d = 1'b1;
        end
        if (seq_done_i || (aborted_q && seq_idle_i)) begin
          state_d = StExitWait;
          scan_mode_d = 1'b0;
          timer_d = TimeoutWidth'(1);
        end
      end

      // Keep the timer running into StReset, so that a stale acknowledge and
      // the new one share a single RESET_TIMEOUT. An abort cannot end the exit.
      StExitWait: begin
        if (!part_rst_ack_i) begin
          state_d = StReset;
          part_rst_req_d = 1'b1;
        end else if (timer_expired) begin
          state_d = StIdle;
          iso_en_d = 1'b0;
          quiesce_req_d = 1'b0;
          reset_timeout_d = 1'b1;
          run_end_d = 1'b1;
        end else begin
          timer_d = timer_q + 1'b1;
        end
      end

      StReset: begin
        if (part_rst_ack_i || timer_expired) begin
          state_d = StIdle;
          part_rst_req_d = 1'b0;
          iso_en_d = 1'b0;
          quiesce_req_d = 1'b0;
          reset_timeout_d = !part_rst_ack_i;
          run_end_d = 1'b1;
        end else begin
          timer_d = timer_q + 1'b1;
        end
      end

      default: begin
        state_d = StIdle;
      end
    endcase
  end

  // Synchronize part_reset_i
  kl_sync #(
      .Width(1)
  ) u_part_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (part_reset_i),
      .q_o   (part_reset_sync)
  );

  // Flag a rise between the quiesce request and the reset request
  assign part_abort_d = part_reset_sync && !part_reset_q && quiesce_req_q && !part_rst_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      quiesce_req_q <= 1'b0;
      iso_en_q <= 1'b0;
      scan_mode_q <= 1'b0;
      part_rst_req_q <= 1'b0;
      aborted_q <= 1'b0;
      run_end_q <= 1'b0;
      quiesce_timeout_q <= 1'b0;
      reset_timeout_q <= 1'b0;
      timer_q <= '0;
      holdoff_q <= '0;
      part_reset_q <= 1'b0;
      part_abort_q <= 1'b0;
    end else begin
      state_q <= state_d;
      quiesce_req_q <= quiesce_req_d;
      iso_en_q <= iso_en_d;
      scan_mode_q <= scan_mode_d;
      part_rst_req_q <= part_rst_req_d;
      aborted_q <= aborted_d;
      run_end_q <= run_end_d;
      quiesce_timeout_q <= quiesce_timeout_d;
      reset_timeout_q <= reset_timeout_d;
      timer_q <= timer_d;
      holdoff_q <= holdoff_d;
      part_reset_q <= part_reset_sync;
      part_abort_q <= part_abort_d;
    end
  end

  // Decode the phase
  always_comb begin
    unique case (state_q)
      StIdle: phase_o = PhaseIdle;
      StHoldoff, StQuiesce, StIsolate: phase_o = PhaseEntry;
      StScan: phase_o = PhaseScan;
      default: phase_o = PhaseExit;
    endcase
  end

  // Drive the outputs
  assign quiesce_req_o = quiesce_req_q;
  assign iso_en_o = iso_en_q;
  assign scan_mode_o = scan_mode_q;
  assign part_rst_req_o = part_rst_req_q;
  assign scan_ready_o = scan_mode_q && !aborted_q;
  assign busy_o = (state_q != StIdle);
  assign run_end_o = run_end_q;
  assign part_abort_o = part_abort_q;
  assign quiesce_timeout_o = quiesce_timeout_q;
  assign reset_timeout_o = reset_timeout_q;

  // The assertions are disabled by the reset that also clears the flops.
  /* verilator lint_off SYNCASYNCNET */

  // Handshake order
  `KL_ASSERT(QuiesceRiseAckLow_A, $rose(quiesce_req_o) |-> $past(!quiesce_ack_i), clk_i, rst_ni)
  `KL_ASSERT(QuiesceRiseHoldoff_A, $rose(quiesce_req_o) |-> $past(holdoff_done), clk_i, rst_ni)
  `KL_ASSERT(IsoNeedsQuiesce_A, iso_en_o |-> quiesce_req_o, clk_i, rst_ni)
  `KL_ASSERT(ScanNeedsIso_A, scan_mode_o |-> iso_en_o && quiesce_req_o, clk_i, rst_ni)
  `KL_ASSERT(ScanModeRise_A, $rose(scan_mode_o) |-> $past(iso_en_o), clk_i, rst_ni)
  `KL_ASSERT(ResetReqNoScan_A, part_rst_req_o |-> !scan_mode_o && iso_en_o, clk_i, rst_ni)
  `KL_ASSERT(ResetReqRise_A, $rose(part_rst_req_o) |-> $past(!scan_mode_o && !part_rst_ack_i),
             clk_i, rst_ni)
  `KL_ASSERT(ReadyInScan_A, scan_ready_o |-> scan_mode_o, clk_i, rst_ni)

  // Release together
  `KL_ASSERT(ReleaseTogether_A, $fell(iso_en_o) |-> !quiesce_req_o && !part_rst_req_o, clk_i,
             rst_ni)
  `KL_ASSERT(
      RunEndReleased_A,
      run_end_o |-> !busy_o && !quiesce_req_o && !iso_en_o && !scan_mode_o && !part_rst_req_o,
      clk_i, rst_ni)

  // Run control
  `KL_ASSERT(StartWhenIdle_A, start_i |-> !busy_o, clk_i, rst_ni)
  `KL_ASSERT(BusyRise_A, $rose(busy_o) |-> $past(start_i), clk_i, rst_ni)
  `KL_ASSERT(BusyFall_A, $fell(busy_o) |-> run_end_o, clk_i, rst_ni)
  `KL_ASSERT(QuiesceTimeoutEnds_A, quiesce_timeout_o |-> run_end_o && !part_rst_req_o, clk_i,
             rst_ni)
  `KL_ASSERT(ResetTimeoutEnds_A, reset_timeout_o |-> run_end_o, clk_i, rst_ni)
  `KL_ASSERT(PartAbortWindow_A, part_abort_o |-> $past(quiesce_req_o && !part_rst_req_o), clk_i,
             rst_ni)

  // Bounded waits
  `KL_ASSERT(QuiesceWaitBound_A,
             state_q inside {StHoldoff, StQuiesce} |-> timer_q <= cfg_i.quiesce_timeout, clk_i,
             rst_ni)
  `KL_ASSERT(ResetWaitBound_A,
             state_q inside {StExitWait, StReset} |-> timer_q <= cfg_i.reset_timeout, clk_i, rst_ni)
  `KL_ASSERT(HoldoffBound_A,
             state_q == StHoldoff && holdoff_done && !quiesce_ack_i |=> state_q != StHoldoff,
             clk_i, rst_ni)

  `KL_COVER(AbortInEntry_C, state_q == StQuiesce && abort_i, clk_i, rst_ni)
  `KL_COVER(LateAckHeld_C, state_q == StHoldoff && holdoff_done && quiesce_ack_i, clk_i, rst_ni)
  `KL_COVER(StuckAckTimeout_C, state_q == StHoldoff && quiesce_timeout_d, clk_i, rst_ni)

  /* verilator lint_on SYNCASYNCNET */

endmodule
