// TAP test data registers and TCK half of the crossing

`include "kl_assert.svh"

module kl_tdr
  import kl_pkg::*;
  import kl_regs_pkg::*;
(
    input  logic                         tck_i,
    input  logic                         trst_ni,
    input  logic                         test_en_i,
    input  logic                         tdi_i,
    output logic                         tdo_o,
    input  logic                         tap_capture_dr_i,
    input  logic                         tap_shift_dr_i,
    input  logic                         tap_update_dr_i,
    input  logic                         tap_sel_access_i,
    input  logic                         tap_sel_seed_i,
    output logic                         cmd_req_o,
    output kl_tap_cmd_t                  cmd_o,
    input  logic                         cmd_ack_i,
    input  kl_cmd_rsp_t                  cmd_rsp_i,
    output logic                         seed_req_o,
    output logic         [PrpgWidth-1:0] seed_o,
    input  logic                         seed_ack_i,
    input  kl_seed_rsp_t                 seed_rsp_i,
    input  logic                         mirror_req_i,
    input  kl_mirror_t                   mirror_i,
    output logic                         mirror_ack_o,
    output logic                         mirror_drop_o,
    input  logic                         core_notice_i,
    output logic                         core_echo_o,
    output logic                         tck_notice_o,
    input  logic                         tck_echo_i
);

  localparam int unsigned SyncWidth = 5;
  localparam int unsigned SeedCountMsb = SeedCountLsb + SeedCountWidth - 1;
  localparam int unsigned SeedLevelMsb = SeedLevelLsb + FifoLevelWidth - 1;
  localparam int unsigned AccessCountMsb = AccessCountLsb + TapCountWidth - 1;

  logic        [     SyncWidth-1:0] sync_in;
  logic        [     SyncWidth-1:0] sync_out;
  logic                             cmd_ack_s;
  logic                             seed_ack_s;
  logic                             mirror_req_s;
  logic                             core_notice_s;
  logic                             tck_echo_s;

  // Shift register, shared by both TDRs
  logic        [      TdrWidth-1:0] tdr_q;
  logic        [      TdrWidth-1:0] tdr_d;
  logic                             tdr_active;
  logic                             tdr_clk;
  logic        [      TdrWidth-1:0] access_capture;
  logic        [      TdrWidth-1:0] seed_capture;

  // Access command state
  kl_tap_cmd_t                      cmd_q;
  logic                             cmd_load;
  logic                             cmd_clk;
  logic                             cmd_req_q;
  logic                             cmd_req_d;
  logic                             cmd_pending_q;
  logic                             cmd_pending_d;
  tap_result_e                      result_q;
  tap_result_e                      result_d;
  logic        [  ApbDataWidth-1:0] rdata_q;
  logic        [  ApbDataWidth-1:0] rdata_d;
  logic        [ TapCountWidth-1:0] cmd_count_q;
  logic        [ TapCountWidth-1:0] cmd_count_d;
  logic        [    EpochWidth-1:0] cmd_epoch_q;
  logic        [    EpochWidth-1:0] cmd_epoch_d;
  logic                             cmd_known_q;
  logic                             cmd_known_d;

  // Seed state
  logic        [     PrpgWidth-1:0] seed_q;
  logic                             seed_load;
  logic                             seed_clk;
  logic                             seed_req_q;
  logic                             seed_req_d;
  logic                             seed_pending_q;
  logic                             seed_pending_d;
  logic                             seed_dropped_q;
  logic                             seed_dropped_d;
  logic        [SeedCountWidth-1:0] seed_count_q;
  logic        [SeedCountWidth-1:0] seed_count_d;
  logic        [FifoLevelWidth-1:0] level_q;
  logic        [FifoLevelWidth-1:0] level_d;
  logic        [    EpochWidth-1:0] seed_epoch_q;
  logic        [    EpochWidth-1:0] seed_epoch_d;
  logic                             seed_known_q;
  logic                             seed_known_d;

  // Shared state
  logic                             overrun_q;
  logic                             overrun_d;
  logic                             overrun_set;
  logic                             overrun_shown;
  logic                             drop_pending_q;
  logic                             drop_pending_d;
  logic                             mirror_ack_q;
  logic                             mirror_ack_d;
  logic                             mirror_drop_q;
  logic                             mirror_drop_d;
  logic                             mirror_armed_q;
  logic                             mirror_armed_d;
  logic                             tck_notice_q;
  logic                             core_echo_q;
  logic                             copy_seen_q;

  // Decoded TAP events
  logic                             access_update;
  logic                             seed_update;
  logic                             closed;
  logic                             cmd_answer;
  logic                             seed_answer;
  logic                             mirror_take;
  logic                             tdr_capture;
  logic        [FifoLevelWidth-1:0] level_shown;

  // Synchronize the core levels
  assign sync_in = {cmd_ack_i, seed_ack_i, mirror_req_i, core_notice_i, tck_echo_i};
  assign {cmd_ack_s, seed_ack_s, mirror_req_s, core_notice_s, tck_echo_s} = sync_out;

  kl_sync #(
      .Width(SyncWidth)
  ) u_sync (
      .clk_i (tck_i),
      .rst_ni(trst_ni),
      .d_i   (sync_in),
      .q_o   (sync_out)
  );

  // Decode the TAP events
  // No command is taken while either reset notice is outstanding. A status
  // copy marked tck_cleared is taken earlier, because the core launched it
  // after applying the TCK reset.
  // After a core reset notice, commands wait for the first status copy as
  // well. The core sends that copy only once it has seen the echo fall, so a
  // command taken before it can never meet a notice still on its way.
  assign access_update = tap_sel_access_i && tap_update_dr_i && tdr_q[AccessValidBit];
  assign seed_update = tap_sel_seed_i && tap_update_dr_i;
  assign closed = core_notice_s || tck_notice_q || !copy_seen_q;
  assign cmd_answer = cmd_req_q && cmd_ack_s;
  assign seed_answer = seed_req_q && seed_ack_s;
  assign mirror_take = mirror_req_s && !mirror_ack_q && mirror_armed_q && !core_notice_s
                       && (!tck_notice_q || mirror_i.tck_cleared);
  assign cmd_load = access_update && !closed && !cmd_pending_q;
  assign seed_load = seed_update && !closed && !seed_pending_q;

  // Run the access command
  always_comb begin
    cmd_req_d     = cmd_req_q;
    cmd_pending_d = cmd_pending_q;
    result_d      = result_q;
    rdata_d       = rdata_q;
    cmd_count_d   = cmd_count_q;
    cmd_epoch_d   = cmd_epoch_q;
    cmd_known_d   = cmd_known_q;

    // Take the answer
    if (cmd_answer) begin
      cmd_req_d     = 1'b0;
      cmd_pending_d = 1'b0;
      result_d      = cmd_rsp_i.error ? ResultError : ResultDone;
      rdata_d       = cmd_rsp_i.rdata;
      cmd_count_d   = cmd_rsp_i.cmd_count;
      cmd_epoch_d   = cmd_rsp_i.epoch;
      cmd_known_d   = 1'b1;
    end

    // Take the count from the status copy
    // A copy older than the last answer would show a stale count, so the
    // count is taken only when its epoch matches the last answer.
    if (mirror_take && (!cmd_known_d || mirror_i.cmd_epoch == cmd_epoch_d)) begin
      cmd_count_d = mirror_i.cmd_count;
      cmd_epoch_d = mirror_i.cmd_epoch;
      cmd_known_d = 1'b1;
    end

    // Raise the request once the last acknowledge has fallen
    if (cmd_pending_q && !cmd_req_q && !cmd_ack_s) cmd_req_d = 1'b1;

    // Accept a new command
    if (access_update) begin
      if (closed) begin
        result_d = ResultDropped;
      end else if (!cmd_pending_q) begin
        cmd_pending_d = 1'b1;
        cmd_req_d     = !cmd_ack_s;
      end
    end

    // Drop a command caught by a core reset
    if (core_notice_s) begin
      cmd_known_d = 1'b0;
      if (cmd_pending_q) begin
        cmd_req_d     = 1'b0;
        cmd_pending_d = 1'b0;
        result_d      = ResultDropped;
      end
    end
  end

  // Run the seed
  always_comb begin
    seed_req_d     = seed_req_q;
    seed_pending_d = seed_pending_q;
    seed_dropped_d = seed_dropped_q;
    seed_count_d   = seed_count_q;
    level_d        = level_q;
    seed_epoch_d   = seed_epoch_q;
    seed_known_d   = seed_known_q;

    if (seed_answer) begin
      seed_req_d     = 1'b0;
      seed_pending_d = 1'b0;
      seed_dropped_d = seed_rsp_i.dropped;
      seed_count_d   = seed_rsp_i.seed_count;
      level_d        = seed_rsp_i.level;
      seed_epoch_d   = seed_rsp_i.epoch;
      seed_known_d   = 1'b1;
    end

    if (mirror_take && (!seed_known_d || mirror_i.seed_epoch == seed_epoch_d)) begin
      seed_count_d = mirror_i.seed_count;
      level_d      = mirror_i.level;
      seed_epoch_d = mirror_i.seed_epoch;
      seed_known_d = 1'b1;
    end

    if (seed_pending_q && !seed_req_q && !seed_ack_s) seed_req_d = 1'b1;

    if (seed_update) begin
      if (closed) begin
        seed_dropped_d = 1'b1;
      end else if (!seed_pending_q) begin
        seed_pending_d = 1'b1;
        seed_req_d     = !seed_ack_s;
      end
    end

    if (core_notice_s) begin
      seed_known_d = 1'b0;
      if (seed_pending_q) begin
        seed_req_d     = 1'b0;
        seed_pending_d = 1'b0;
        seed_dropped_d = 1'b1;
      end
    end
  end

  // Take the status copy and report drops back
  always_comb begin
    drop_pending_d = drop_pending_q;
    mirror_ack_d   = mirror_ack_q;
    mirror_drop_d  = mirror_drop_q;
    mirror_armed_d = mirror_armed_q || !mirror_req_s;

    if (mirror_take) begin
      mirror_ack_d   = 1'b1;
      mirror_drop_d  = drop_pending_q;
      drop_pending_d = 1'b0;
    end else if (mirror_ack_q && !mirror_req_s) begin
      mirror_ack_d = 1'b0;
    end

    // Report drops behind a command in flight to the core
    if ((access_update && !closed && cmd_pending_q) || (seed_update && !closed && seed_pending_q))
    begin
      drop_pending_d = 1'b1;
    end

    if (core_notice_s) begin
      mirror_ack_d   = 1'b0;
      mirror_armed_d = 1'b0;
      drop_pending_d = 1'b0;
    end
  end

  // Hold OVERRUN until a capture has shown it
  // A drop on the capture edge is shown by that capture and stays set for the
  // next one, so no drop is cleared before a tester has seen it.
  assign tdr_capture = (tap_sel_access_i || tap_sel_seed_i) && tap_capture_dr_i;
  assign overrun_set = (access_update && (closed || cmd_pending_q))
                       || (seed_update && (closed || seed_pending_q))
                       || (seed_answer && seed_rsp_i.dropped);
  assign overrun_shown = overrun_q || overrun_set;
  assign overrun_d = overrun_set || (overrun_q && !tdr_capture);

  // Capture, shift and hold the TDRs
  assign level_shown = level_d + FifoLevelWidth'(seed_pending_d);

  // Only a finished command shows its read data. Errors and writes
  // return 0 from the core, so rdata_q needs no clear and no reset.
  // A count copy older than the last reset of either domain is never
  // shown. PENDING stays set until the first copy after the reset arrives.
  always_comb begin
    access_capture = '0;
    if (result_d == ResultDone) access_capture[ApbDataWidth-1:0] = rdata_d;
    access_capture[AccessPendingBit] = cmd_pending_d || !cmd_known_d;
    access_capture[AccessResultLsb+:2] = result_d;
    access_capture[AccessOverrunBit] = overrun_shown;
    access_capture[AccessCountMsb:AccessCountLsb] = cmd_count_d;

    seed_capture = '0;
    seed_capture[SeedPendingBit] = seed_pending_d || !seed_known_d;
    seed_capture[SeedDroppedBit] = seed_dropped_d;
    seed_capture[SeedOverrunBit] = overrun_shown;
    seed_capture[SeedLevelMsb:SeedLevelLsb] = level_shown;
    seed_capture[SeedCountMsb:SeedCountLsb] = seed_count_d;
  end

  // Clock the shift register only when it captures or shifts
  assign tdr_active = (tap_sel_access_i || tap_sel_seed_i) && (tap_capture_dr_i || tap_shift_dr_i);

  always_comb begin
    if (tap_capture_dr_i) begin
      tdr_d = tap_sel_seed_i ? seed_capture : access_capture;
    end else begin
      tdr_d = {tdi_i, tdr_q[TdrWidth-1:1]};
    end
  end

  kl_clock_gate u_tdr_gate (
      .clk_i    (tck_i),
      .en_i     (tdr_active),
      .test_en_i(test_en_i),
      .clk_o    (tdr_clk)
  );

  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      cmd_req_q      <= 1'b0;
      cmd_pending_q  <= 1'b0;
      result_q       <= ResultNone;
      cmd_count_q    <= '0;
      cmd_epoch_q    <= '0;
      cmd_known_q    <= 1'b0;
      seed_req_q     <= 1'b0;
      seed_pending_q <= 1'b0;
      seed_dropped_q <= 1'b0;
      seed_count_q   <= '0;
      level_q        <= '0;
      seed_epoch_q   <= '0;
      seed_known_q   <= 1'b0;
      overrun_q      <= 1'b0;
      drop_pending_q <= 1'b0;
      mirror_ack_q   <= 1'b0;
      mirror_drop_q  <= 1'b0;
      mirror_armed_q <= 1'b0;
      tck_notice_q   <= 1'b1;
      core_echo_q    <= 1'b0;
      copy_seen_q    <= 1'b0;
    end else begin
      cmd_req_q      <= cmd_req_d;
      cmd_pending_q  <= cmd_pending_d;
      result_q       <= result_d;
      cmd_count_q    <= cmd_count_d;
      cmd_epoch_q    <= cmd_epoch_d;
      cmd_known_q    <= cmd_known_d;
      seed_req_q     <= seed_req_d;
      seed_pending_q <= seed_pending_d;
      seed_dropped_q <= seed_dropped_d;
      seed_count_q   <= seed_count_d;
      level_q        <= level_d;
      seed_epoch_q   <= seed_epoch_d;
      seed_known_q   <= seed_known_d;
      overrun_q      <= overrun_d;
      drop_pending_q <= drop_pending_d;
      mirror_ack_q   <= mirror_ack_d;
      mirror_drop_q  <= mirror_drop_d;
      mirror_armed_q <= mirror_armed_d;
      if (tck_echo_s) tck_notice_q <= 1'b0;
      core_echo_q <= core_notice_s;
      copy_seen_q <= (copy_seen_q || mirror_take) && !core_notice_s;
    end
  end

  // Hold the shift register and the read data
  // The shift register is loaded at Capture-DR before every scan, so it
  // needs no reset.
  always_ff @(posedge tdr_clk) begin
    tdr_q <= tdr_d;
  end

  always_ff @(posedge tck_i) begin
    rdata_q <= rdata_d;
  end

  // Hold the bundled data
  // These registers load only while their request is low and the
  // acknowledge has fallen, so they need no reset. They sit on gated clocks
  // instead of enable multiplexers.
  kl_clock_gate u_cmd_gate (
      .clk_i    (tck_i),
      .en_i     (cmd_load),
      .test_en_i(test_en_i),
      .clk_o    (cmd_clk)
  );

  kl_clock_gate u_seed_gate (
      .clk_i    (tck_i),
      .en_i     (seed_load),
      .test_en_i(test_en_i),
      .clk_o    (seed_clk)
  );

  always_ff @(posedge cmd_clk) begin
    cmd_q.write <= tdr_q[AccessWriteBit];
    cmd_q.addr  <= tdr_q[AccessAddrLsb+:ApbAddrWidth];
    cmd_q.wdata <= tdr_q[ApbDataWidth-1:0];
  end

  always_ff @(posedge seed_clk) begin
    seed_q <= tdr_q;
  end

  assign tdo_o = tdr_q[0];
  assign cmd_req_o = cmd_req_q;
  assign cmd_o = cmd_q;
  assign seed_req_o = seed_req_q;
  assign seed_o = seed_q;
  assign mirror_ack_o = mirror_ack_q;
  assign mirror_drop_o = mirror_drop_q;
  assign core_echo_o = core_echo_q;
  assign tck_notice_o = tck_notice_q;

  /* verilator lint_off SYNCASYNCNET */

  // Check the handshakes
  `KL_ASSERT(CmdReqWithPending_A, cmd_req_q |-> cmd_pending_q, tck_i, trst_ni)
  `KL_ASSERT(CmdReqRise_A, $rose(cmd_req_q) |-> $past(!cmd_ack_s), tck_i, trst_ni)
  `KL_ASSERT(CmdHeld_A, cmd_req_q |=> !cmd_req_q || $stable(cmd_q), tck_i, trst_ni)
  `KL_ASSERT(SeedReqWithPending_A, seed_req_q |-> seed_pending_q, tck_i, trst_ni)
  `KL_ASSERT(SeedReqRise_A, $rose(seed_req_q) |-> $past(!seed_ack_s), tck_i, trst_ni)
  `KL_ASSERT(SeedHeld_A, seed_req_q |=> !seed_req_q || $stable(seed_q), tck_i, trst_ni)
  `KL_ASSERT(MirrorDropHeld_A, mirror_ack_q |=> !mirror_ack_q || $stable(mirror_drop_q), tck_i,
             trst_ni)
  `KL_ASSERT(OneSelect_A, !(tap_sel_access_i && tap_sel_seed_i), tck_i, trst_ni)
  `KL_COVER(CommandDropped_C, access_update && cmd_pending_q, tck_i, trst_ni)
  `KL_COVER(SeedInFlightCaptured_C, tap_sel_seed_i && tap_capture_dr_i && seed_pending_q, tck_i,
            trst_ni)
  `KL_COVER(CountUnknownCaptured_C, tap_sel_seed_i && tap_capture_dr_i && !seed_known_d, tck_i,
            trst_ni)
  `KL_COVER(CopyBeforeEcho_C, mirror_take && tck_notice_q, tck_i, trst_ni)

  // Check OVERRUN
  `KL_ASSERT(OverrunSetHolds_A, overrun_set |=> overrun_q, tck_i, trst_ni)
  `KL_ASSERT(OverrunClearedByCapture_A, $fell(overrun_q) |-> $past(tdr_capture), tck_i, trst_ni)
  `KL_COVER(OverrunSetOnCapture_C, overrun_set && tdr_capture && overrun_q, tck_i, trst_ni)

  /* verilator lint_on SYNCASYNCNET */

endmodule
