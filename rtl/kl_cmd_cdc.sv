// Core half of the TAP crossing

`include "kl_assert.svh"

module kl_cmd_cdc
  import kl_pkg::*;
  import kl_regs_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              test_en_i,
    input  logic                              cmd_req_i,
    input  kl_tap_cmd_t                       cmd_i,
    output logic                              cmd_ack_o,
    output kl_cmd_rsp_t                       cmd_rsp_o,
    input  logic                              seed_req_i,
    input  logic         [     PrpgWidth-1:0] seed_i,
    output logic                              seed_ack_o,
    output kl_seed_rsp_t                      seed_rsp_o,
    output logic                              mirror_req_o,
    output kl_mirror_t                        mirror_o,
    input  logic                              mirror_ack_i,
    input  logic                              mirror_drop_i,
    output logic                              core_notice_o,
    input  logic                              core_echo_i,
    input  logic                              tck_notice_i,
    output logic                              tck_echo_o,
    output logic                              tap_req_o,
    input  logic                              tap_done_i,
    input  logic                              tap_error_i,
    input  logic         [  ApbDataWidth-1:0] tap_rdata_i,
    output logic                              seed_push_o,
    input  logic                              seed_push_ack_i,
    input  logic                              seed_push_drop_i,
    input  logic         [FifoLevelWidth-1:0] fifo_level_i,
    input  logic         [ TapCountWidth-1:0] cmd_count_i,
    input  logic         [SeedCountWidth-1:0] seed_count_i,
    output logic                              tap_seed_accept_o,
    output logic                              tap_seed_drop_o,
    output logic                              tap_overrun_o
);

  typedef enum logic [1:0] {
    ChanIdle   = 2'd0,
    ChanWork   = 2'd1,
    ChanFinish = 2'd2,
    ChanAck    = 2'd3
  } chan_state_e;

  localparam int unsigned SyncWidth = 5;

  logic        [     SyncWidth-1:0] sync_in;
  logic        [     SyncWidth-1:0] sync_out;
  logic                             cmd_req_s;
  logic                             seed_req_s;
  logic                             mirror_ack_s;
  logic                             core_echo_s;
  logic                             tck_notice_s;

  chan_state_e                      cmd_state_q;
  chan_state_e                      cmd_state_d;
  logic                             cmd_armed_q;
  logic                             cmd_ack_q;
  logic                             cmd_error_q;
  logic        [  ApbDataWidth-1:0] cmd_rdata_q;
  logic        [ TapCountWidth-1:0] cmd_count_q;
  logic        [    EpochWidth-1:0] cmd_epoch_q;

  chan_state_e                      seed_state_q;
  chan_state_e                      seed_state_d;
  logic                             seed_armed_q;
  logic                             seed_ack_q;
  logic                             seed_dropped_q;
  logic        [SeedCountWidth-1:0] seed_count_q;
  logic        [FifoLevelWidth-1:0] seed_level_q;
  logic        [    EpochWidth-1:0] seed_epoch_q;
  logic        [    EpochWidth-1:0] seed_epoch_late_q;

  logic                             cmd_finish;
  logic                             seed_finish;
  logic                             done_clk;
  logic                             cmd_clk;
  logic                             seed_clk;
  logic                             mirror_clk;
  logic                             mirror_req_q;
  kl_mirror_t                       mirror_q;
  logic                             core_notice_q;
  logic                             tck_echo_q;
  logic                             tck_clear;
  logic                             between_commands;
  logic                             mirror_withdraw;
  logic                             mirror_launch;
  logic                             mirror_taken;

  // Synchronize the TCK levels
  assign sync_in = {cmd_req_i, seed_req_i, mirror_ack_i, core_echo_i, tck_notice_i};
  assign {cmd_req_s, seed_req_s, mirror_ack_s, core_echo_s, tck_notice_s} = sync_out;

  kl_sync #(
      .Width(SyncWidth)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (sync_in),
      .q_o   (sync_out)
  );

  // Apply a TCK reset between commands
  // A command already under way finishes first, and its result is dropped.
  assign between_commands = cmd_state_q inside {ChanIdle, ChanAck}
                            && seed_state_q inside {ChanIdle, ChanAck};
  assign tck_clear = tck_notice_s && (between_commands || tck_echo_q);

  // Run the access command channel
  always_comb begin
    cmd_state_d = cmd_state_q;
    unique case (cmd_state_q)
      ChanIdle: begin
        if (cmd_req_s && cmd_armed_q && !core_notice_q && !tck_notice_s) cmd_state_d = ChanWork;
      end
      ChanWork: begin
        if (tap_done_i) cmd_state_d = ChanFinish;
      end
      ChanFinish: cmd_state_d = tck_notice_s ? ChanIdle : ChanAck;
      ChanAck: begin
        if (!cmd_req_s) cmd_state_d = ChanIdle;
      end
      default: cmd_state_d = ChanIdle;
    endcase
    if (tck_clear) cmd_state_d = ChanIdle;
  end

  assign tap_req_o = cmd_state_q == ChanWork;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_state_q <= ChanIdle;
      cmd_armed_q <= 1'b0;
      cmd_ack_q   <= 1'b0;
      cmd_epoch_q <= '0;
    end else begin
      cmd_state_q <= cmd_state_d;
      cmd_armed_q <= (cmd_armed_q || !cmd_req_s) && !tck_clear;
      cmd_ack_q   <= cmd_state_d == ChanAck;
      if (cmd_finish) cmd_epoch_q <= cmd_epoch_q + 1'b1;
    end
  end

  // Hold the answer
  // The TCK side reads these flops only while the acknowledge is high, so
  // they need no reset. The epoch of the answer is cmd_epoch_q itself.
  assign cmd_finish = cmd_state_q == ChanFinish;

  kl_clock_gate u_done_gate (
      .clk_i    (clk_i),
      .en_i     (tap_done_i),
      .test_en_i(test_en_i),
      .clk_o    (done_clk)
  );

  kl_clock_gate u_cmd_gate (
      .clk_i    (clk_i),
      .en_i     (cmd_finish),
      .test_en_i(test_en_i),
      .clk_o    (cmd_clk)
  );

  always_ff @(posedge done_clk) begin
    cmd_error_q <= tap_error_i;
    cmd_rdata_q <= tap_rdata_i;
  end

  always_ff @(posedge cmd_clk) begin
    cmd_count_q <= cmd_count_i;
  end

  // Run the seed channel
  always_comb begin
    seed_state_d = seed_state_q;
    unique case (seed_state_q)
      ChanIdle: begin
        if (seed_req_s && seed_armed_q && !core_notice_q && !tck_notice_s) begin
          seed_state_d = ChanWork;
        end
      end
      ChanWork: begin
        if (seed_push_ack_i) seed_state_d = ChanFinish;
      end
      ChanFinish: seed_state_d = tck_notice_s ? ChanIdle : ChanAck;
      ChanAck: begin
        if (!seed_req_s) seed_state_d = ChanIdle;
      end
      default: seed_state_d = ChanIdle;
    endcase
    if (tck_clear) seed_state_d = ChanIdle;
  end

  assign seed_push_o       = seed_state_q == ChanWork;
  assign tap_seed_accept_o = seed_push_o && seed_push_ack_i && !seed_push_drop_i;
  assign tap_seed_drop_o   = seed_push_o && seed_push_ack_i && seed_push_drop_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_state_q      <= ChanIdle;
      seed_armed_q      <= 1'b0;
      seed_ack_q        <= 1'b0;
      seed_epoch_q      <= '0;
      seed_epoch_late_q <= '0;
    end else begin
      seed_state_q      <= seed_state_d;
      seed_armed_q      <= (seed_armed_q || !seed_req_s) && !tck_clear;
      seed_ack_q        <= seed_state_d == ChanAck;
      seed_epoch_late_q <= seed_epoch_q;
      if (seed_finish) seed_epoch_q <= seed_epoch_q + 1'b1;
    end
  end

  assign seed_finish = seed_state_q == ChanFinish;

  kl_clock_gate u_seed_gate (
      .clk_i    (clk_i),
      .en_i     (seed_finish),
      .test_en_i(test_en_i),
      .clk_o    (seed_clk)
  );

  always_ff @(posedge clk_i) begin
    if (seed_push_o && seed_push_ack_i) seed_dropped_q <= seed_push_drop_i;
  end

  always_ff @(posedge seed_clk) begin
    seed_count_q <= seed_count_i;
    seed_level_q <= fifo_level_i;
  end

  // Copy the status to the TCK side
  // The seed epoch goes out one cycle late, so a copy that claims a seed
  // also shows it in the FIFO level. After a core reset the copy waits for
  // the TCK echo to fall, because the TCK side arms only on a low request.
  // A TCK reset withdraws the copy in flight, and a fresh copy marked
  // tck_cleared goes out once the clear is applied, so the TCK side has the
  // counters soon after its own reset ends.
  // A copy is also withdrawn when the echo rises while it waits. It was then
  // launched on an echo low left over from before a core reset, and the TCK
  // side, which ignores a copy that is already up when its notice falls,
  // would never take it.
  assign mirror_withdraw = (tck_notice_s && !tck_echo_q)
                           || (mirror_req_q && !mirror_ack_s && core_echo_s);
  assign mirror_launch = !mirror_req_q && !mirror_ack_s && !core_notice_q && !core_echo_s
                         && !mirror_withdraw;
  assign mirror_taken = mirror_req_q && mirror_ack_s;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mirror_req_q <= 1'b0;
    end else begin
      if (mirror_withdraw) begin
        mirror_req_q <= 1'b0;
      end else if (mirror_launch) begin
        mirror_req_q <= 1'b1;
      end else if (mirror_taken) begin
        mirror_req_q <= 1'b0;
      end
    end
  end

  kl_clock_gate u_mirror_gate (
      .clk_i    (clk_i),
      .en_i     (mirror_launch),
      .test_en_i(test_en_i),
      .clk_o    (mirror_clk)
  );

  always_ff @(posedge mirror_clk) begin
    mirror_q.tck_cleared <= tck_notice_s;
    mirror_q.cmd_count   <= cmd_count_i;
    mirror_q.cmd_epoch   <= cmd_epoch_q;
    mirror_q.seed_count  <= seed_count_i;
    mirror_q.level       <= fifo_level_i;
    mirror_q.seed_epoch  <= seed_epoch_late_q;
  end

  // Take TCK drops reported with the mirror acknowledge
  assign tap_overrun_o = mirror_taken && mirror_drop_i && !tck_notice_s;

  // Exchange reset notices
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_notice_q <= 1'b1;
      tck_echo_q    <= 1'b0;
    end else begin
      if (core_echo_s) core_notice_q <= 1'b0;
      tck_echo_q <= tck_clear;
    end
  end

  assign cmd_ack_o = cmd_ack_q;
  assign cmd_rsp_o = '{
          error: cmd_error_q,
          rdata: cmd_rdata_q,
          cmd_count: cmd_count_q,
          epoch: cmd_epoch_q
      };
  assign seed_rsp_o = '{
          dropped: seed_dropped_q,
          seed_count: seed_count_q,
          level: seed_level_q,
          epoch: seed_epoch_q
      };
  assign seed_ack_o = seed_ack_q;
  assign mirror_req_o = mirror_req_q;
  assign mirror_o = mirror_q;
  assign core_notice_o = core_notice_q;
  assign tck_echo_o = tck_echo_q;

  /* verilator lint_off SYNCASYNCNET */

  // Check the handshakes
  `KL_ASSERT(CmdAckNeedsReq_A, $rose(cmd_ack_q) |-> $past(cmd_req_s), clk_i, rst_ni)
  `KL_ASSERT(SeedAckNeedsReq_A, $rose(seed_ack_q) |-> $past(seed_req_s), clk_i, rst_ni)
  `KL_ASSERT(CmdRspStable_A, cmd_ack_q |=> !cmd_ack_q || $stable(cmd_rsp_o), clk_i, rst_ni)
  `KL_ASSERT(SeedRspStable_A, seed_ack_q |=> !seed_ack_q || $stable(seed_rsp_o), clk_i, rst_ni)
  `KL_ASSERT(MirrorStable_A, mirror_req_q |=> !mirror_req_q || $stable(mirror_q), clk_i, rst_ni)
  `KL_ASSERT(MirrorFourPhase_A, $rose(mirror_req_q) |-> $past(!mirror_ack_s), clk_i, rst_ni)
  `KL_ASSERT(PushHeld_A, seed_push_o && !seed_push_ack_i |=> seed_push_o && $stable(seed_i), clk_i,
             rst_ni)
  `KL_ASSERT(PushAckIsPulse_A, seed_push_o && seed_push_ack_i |=> !seed_push_o, clk_i, rst_ni)
  `KL_ASSERT(DropWithAck_A, seed_push_drop_i |-> seed_push_ack_i, clk_i, rst_ni)
  `KL_ASSERT(TapReqHeld_A, tap_req_o && !tap_done_i |=> tap_req_o && $stable(cmd_i), clk_i, rst_ni)
  `KL_ASSERT(ClearedCopyAfterEcho_A, mirror_launch && tck_notice_s |-> tck_echo_q, clk_i, rst_ni)
  `KL_COVER(TckClearMidCommand_C, tck_notice_s && !between_commands, clk_i, rst_ni)
  `KL_COVER(ClearedCopyLaunched_C, mirror_launch && tck_notice_s, clk_i, rst_ni)

  /* verilator lint_on SYNCASYNCNET */

endmodule
