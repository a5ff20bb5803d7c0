// Concurrent copies of the formal properties

`include "kl_assert.svh"

// Capture handshake and pattern spacing
module kl_seq_sva
  import kl_pkg::*;
(
    input logic    clk_i,
    input logic    rst_ni,
    input kl_cfg_t cfg_i,
    input logic    start_i,
    input logic    scan_en_o,
    input logic    scan_shift_en_o,
    input logic    cc_req_o,
    input logic    cc_loc_o,
    input logic    cc_ack_i,
    input logic    cc_timeout_o,
    input logic    idle_o,
    input logic    stalled_i
);

  logic [TimeoutWidth:0] req_cycles_q;
  logic [2:0] ack_wait_q;
  logic ack_late_q;
  logic window_q;
  logic armed_q;
  logic prompt_q;
  logic [LenWidth:0] loads_q;
  logic [15:0] since_q;
  logic [15:0] limit;
  logic first_shift;
  logic slow;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_cycles_q <= '0;
      ack_wait_q   <= '0;
      ack_late_q   <= 1'b0;
    end else begin
      ack_late_q   <= cc_ack_i && !cc_req_o;
      req_cycles_q <= cc_req_o ? req_cycles_q + 1'b1 : '0;
      ack_wait_q   <= (cc_req_o && !cc_ack_i) ? ack_wait_q + 3'd1 : '0;
    end
  end

  // Time the first shift edges of a run with one settle slot
  // The limit only holds for a clock controller that answers in the cycle
  // after the request (one later for a pair) and for a window that does not
  // wait for a seed, so any other window disarms the check.
  assign first_shift = scan_shift_en_o && (window_q || loads_q == '0);
  assign slow = stalled_i || (cc_req_o && !cc_ack_i && ack_wait_q >= (cc_loc_o ? 3'd2 : 3'd1))
              || (cc_ack_i && !cc_req_o && ack_late_q);
  assign limit = (16'(cfg_i.chain_len) + 16'd4) << cfg_i.shift_rate;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= 1'b0;
      armed_q  <= 1'b0;
      prompt_q <= 1'b0;
      loads_q  <= '0;
      since_q  <= '0;
    end else if (start_i) begin
      window_q <= 1'b0;
      armed_q  <= 1'b0;
      prompt_q <= 1'b0;
      loads_q  <= '0;
      since_q  <= '0;
    end else begin
      if (cc_req_o) window_q <= 1'b1;
      else if (scan_shift_en_o) window_q <= 1'b0;
      if (since_q != '1) since_q <= since_q + 16'd1;
      if (first_shift) begin
        loads_q  <= loads_q + 1'b1;
        since_q  <= 16'd1;
        armed_q  <= 1'b1;
        prompt_q <= cfg_i.se_settle == 2'd1 && !slow;
      end
      if (slow && !first_shift) prompt_q <= 1'b0;
      if (idle_o) armed_q <= 1'b0;
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  `KL_ASSERT(RequestRiseAckLow_A, $rose(cc_req_o) |-> $past(!cc_ack_i), clk_i, rst_ni)
  `KL_ASSERT(RequestHeld_A, cc_req_o && !cc_ack_i |=> cc_req_o || cc_timeout_o, clk_i, rst_ni)
  `KL_ASSERT(RequestDrops_A, cc_req_o && cc_ack_i |=> !cc_req_o, clk_i, rst_ni)
  `KL_ASSERT(LocStable_A, cc_req_o && $past(cc_req_o) |-> $stable(cc_loc_o), clk_i, rst_ni)
  `KL_ASSERT(RequestBound_A, cc_req_o |-> req_cycles_q < {1'b0, cfg_i.cc_timeout}, clk_i, rst_ni)
  `KL_ASSERT(RequestQuiet_A, cc_req_o |-> !scan_en_o && !scan_shift_en_o, clk_i, rst_ni)
  `KL_ASSERT(PatternSpacing_A, armed_q && prompt_q && first_shift |-> since_q <= limit, clk_i,
             rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule

// TAP seed FIFO order
module kl_prpg_sva
  import kl_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input kl_cfg_t                        cfg_i,
    input logic                           abort_i,
    input logic                           run_end_i,
    input kl_event_t                      event_i,
    input logic                           seed_push_i,
    input logic      [     PrpgWidth-1:0] seed_push_data_i,
    input logic                           seed_push_ack_o,
    input logic                           seed_push_drop_o,
    input logic      [FifoLevelWidth-1:0] fifo_level_o,
    input logic      [     PrpgWidth-1:0] prpg_q
);

  logic flush;
  logic flush_q;
  logic reseed;
  logic accept;
  logic [FifoLevelWidth:0] queued_q;
  logic [FifoLevelWidth:0] ahead_q;
  logic [FifoLevelWidth-1:0] level_q;
  logic tracking_q;
  logic check_q;
  logic [PrpgWidth-1:0] tracked_q;

  assign flush  = abort_i || run_end_i;
  assign reseed = event_i.valid && event_i.reseed && cfg_i.seed_source == SeedTap;
  assign accept = seed_push_i && seed_push_ack_o && !seed_push_drop_o && !flush_q;

  // Track the oldest seed not yet loaded, then the next one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q    <= 1'b0;
      level_q    <= '0;
      queued_q   <= '0;
      ahead_q    <= '0;
      tracking_q <= 1'b0;
      check_q    <= 1'b0;
    end else begin
      flush_q <= flush;
      level_q <= fifo_level_o;
      check_q <= 1'b0;
      if (flush) queued_q <= '0;
      else queued_q <= queued_q + (FifoLevelWidth + 1)'(accept) - (FifoLevelWidth + 1)'(reseed);
      if (flush) begin
        tracking_q <= 1'b0;
      end else if (tracking_q && reseed) begin
        if (ahead_q == '0) begin
          tracking_q <= 1'b0;
          check_q    <= 1'b1;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end else if (!tracking_q && accept) begin
        tracking_q <= 1'b1;
        ahead_q    <= queued_q - (FifoLevelWidth + 1)'(reseed);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!tracking_q && accept) tracked_q <= seed_push_data_i;
  end

  /* verilator lint_off SYNCASYNCNET */
  `KL_ASSERT(SeedInOrder_A, check_q |-> prpg_q == tracked_q, clk_i, rst_ni)
  `KL_ASSERT(NoLoadFromEmpty_A, reseed |-> queued_q != '0, clk_i, rst_ni)
  `KL_ASSERT(DropOnlyWhenFull_A,
             seed_push_ack_o && seed_push_drop_o |-> level_q == FifoLevelWidth'(FifoSeeds), clk_i,
             rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule

// Masked chains at the compactor input
module kl_xmask_sva
  import kl_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input kl_tag_t                 tag_o,
    input logic    [NumChains-1:0] masked_o,
    input logic    [NumChains-1:0] active_q
);

  /* verilator lint_off SYNCASYNCNET */
  `KL_ASSERT(MaskedChainSilent_A, tag_o.valid |-> (masked_o & ~active_q) == '0, clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule

// Abort bound and release order
module kl_abort_sva
  import kl_pkg::*;
(
    input logic    clk_i,
    input logic    rst_ni,
    input kl_cfg_t cfg,
    input logic    run_start,
    input logic    run_abort,
    input logic    run_end,
    input logic    busy,
    input logic    scan_shift_en_o,
    input logic    scan_en_o,
    input logic    scan_mode_o,
    input logic    quiesce_req_o,
    input logic    quiesce_ack_i,
    input logic    iso_en_o,
    input logic    part_rst_req_o,
    input logic    quiesce_timeout
);

  logic tracking_q;
  logic [TimeoutWidth+2:0] count_q;
  logic [TimeoutWidth+2:0] bound;
  logic scan_seen_q;
  logic ack_seen_q;

  assign bound = (TimeoutWidth + 3)'(cfg.cc_timeout) + (TimeoutWidth + 3)'(16)
               + (TimeoutWidth + 3)'((cfg.quiesce_timeout > cfg.reset_timeout) ?
                                     cfg.quiesce_timeout : cfg.reset_timeout);

  // Count from the cycle after the accepted abort to the run end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q  <= 1'b0;
      count_q     <= '0;
      scan_seen_q <= 1'b0;
      ack_seen_q  <= 1'b0;
    end else begin
      if (run_abort && !tracking_q) begin
        tracking_q <= 1'b1;
        count_q    <= 2;
      end else if (run_end || !busy) begin
        tracking_q <= 1'b0;
      end else if (tracking_q && count_q != '1) begin
        count_q <= count_q + 1'b1;
      end
      scan_seen_q <= !run_start && (scan_seen_q || scan_mode_o);
      ack_seen_q  <= !run_start && (ack_seen_q || (quiesce_req_o && quiesce_ack_i));
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  `KL_ASSERT(AbortBound_A, tracking_q && busy |-> count_q < bound, clk_i, rst_ni)
  `KL_ASSERT(AbortStopsShift_A, tracking_q && count_q > 2 |-> !scan_shift_en_o, clk_i, rst_ni)
  `KL_ASSERT(AbortNoScanEnable_A, tracking_q && count_q >= 2 |-> !$rose(scan_en_o), clk_i, rst_ni)
  `KL_ASSERT(ResetAfterScan_A, $rose(part_rst_req_o) |-> scan_seen_q && !scan_mode_o && $past
                               (!scan_mode_o), clk_i, rst_ni)
  `KL_ASSERT(ReleaseTogether_A, $fell(iso_en_o) |-> !quiesce_req_o && !part_rst_req_o, clk_i,
             rst_ni)
  `KL_ASSERT(IsolationInQuiesce_A, iso_en_o |-> quiesce_req_o, clk_i, rst_ni)
  `KL_ASSERT(QuiesceHeld_A, $fell(quiesce_req_o) |-> ack_seen_q || quiesce_timeout, clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule

// Command crossing
module kl_cdc_sva (
    input logic clk_i,
    input logic rst_ni,
    input logic tck_i,
    input logic trst_ni,
    input logic cmd_load,
    input logic seed_load,
    input logic cmd_answer,
    input logic seed_answer,
    input logic cmd_req,
    input logic seed_req,
    input logic tap_req,
    input logic seed_push,
    input logic seed_push_ack,
    input logic [63:0] cmd_bits,
    input logic [63:0] seed
);

  logic tap_req_q;
  logic seed_push_q;
  logic cmd_take;
  logic seed_take;
  logic [2:0] cmd_mark_q = 3'd0;
  logic cmd_taken_q = 1'b0;
  logic [2:0] seed_mark_q = 3'd0;
  logic seed_taken_q = 1'b0;
  logic [2:0] cmd_loaded_q = 3'd0;
  logic cmd_snap_q = 1'b0;
  logic [2:0] seed_loaded_q = 3'd0;
  logic seed_snap_q = 1'b0;
  logic [63:0] cmd_held_q;
  logic [63:0] seed_held_q;

  assign cmd_take  = rst_ni && tap_req && !tap_req_q;
  assign seed_take = rst_ni && seed_push && seed_push_ack;

  // Count what the core has taken, and everything sent before a core reset
  always_ff @(posedge clk_i) begin
    tap_req_q   <= rst_ni && tap_req;
    seed_push_q <= rst_ni && seed_push;
    if (!rst_ni) begin
      cmd_mark_q  <= cmd_loaded_q;
      seed_mark_q <= seed_loaded_q;
    end else begin
      if (cmd_take) cmd_mark_q <= cmd_mark_q + 1'b1;
      if (seed_take) seed_mark_q <= seed_mark_q + 1'b1;
    end
    if (cmd_take) cmd_taken_q <= !cmd_taken_q;
    if (seed_take) seed_taken_q <= !seed_taken_q;
    if (cmd_take) cmd_held_q <= cmd_bits;
    if (seed_push && !seed_push_q) seed_held_q <= seed;
  end

  // Count what the TAP side has sent
  always_ff @(posedge tck_i) begin
    if (trst_ni && cmd_load) begin
      cmd_loaded_q <= cmd_loaded_q + 1'b1;
      cmd_snap_q   <= cmd_taken_q;
    end
    if (trst_ni && seed_load) begin
      seed_loaded_q <= seed_loaded_q + 1'b1;
      seed_snap_q   <= seed_taken_q;
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  `KL_ASSERT(CmdNoReplay_A, cmd_take |-> cmd_loaded_q != cmd_mark_q, clk_i, 1'b1)
  `KL_ASSERT(SeedNoReplay_A, seed_take |-> seed_loaded_q != seed_mark_q, clk_i, 1'b1)
  `KL_ASSERT(CmdTakenBeforeAnswer_A, cmd_answer |-> cmd_taken_q != cmd_snap_q, tck_i, trst_ni)
  `KL_ASSERT(SeedTakenBeforeAnswer_A, seed_answer |-> seed_taken_q != seed_snap_q, tck_i, trst_ni)
  `KL_ASSERT(CmdStableInCore_A, tap_req && tap_req_q |-> cmd_bits == cmd_held_q, clk_i, rst_ni)
  `KL_ASSERT(SeedStableInCore_A, seed_push && seed_push_q |-> seed == seed_held_q, clk_i, rst_ni)
  `KL_ASSERT(CmdStableInTck_A, cmd_req && $past(cmd_req) |-> $stable(cmd_bits), tck_i, trst_ni)
  `KL_ASSERT(SeedStableInTck_A, seed_req && $past(seed_req) |-> $stable(seed), tck_i, trst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule

// Bind the copies into the RTL, never into a netlist
`ifndef KL_GATE_LEVEL
bind kl_seq kl_seq_sva u_formal_sva (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cfg_i          (cfg_i),
    .start_i        (start_i),
    .scan_en_o      (scan_en_o),
    .scan_shift_en_o(scan_shift_en_o),
    .cc_req_o       (cc_req_o),
    .cc_loc_o       (cc_loc_o),
    .cc_ack_i       (cc_ack_i),
    .cc_timeout_o   (cc_timeout_o),
    .idle_o         (idle_o),
    .stalled_i      (state_q == StSettle && count_q == '0 && event_pending_q && !event_fire)
);

bind kl_prpg kl_prpg_sva u_formal_sva (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .cfg_i           (cfg_i),
    .abort_i         (abort_i),
    .run_end_i       (run_end_i),
    .event_i         (event_i),
    .seed_push_i     (seed_push_i),
    .seed_push_data_i(seed_push_data_i),
    .seed_push_ack_o (seed_push_ack_o),
    .seed_push_drop_o(seed_push_drop_o),
    .fifo_level_o    (fifo_level_o),
    .prpg_q          (prpg_q)
);

bind kl_xmask kl_xmask_sva u_formal_sva (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .tag_o   (tag_o),
    .masked_o(masked_o),
    .active_q(active_q)
);

bind kl_top kl_abort_sva u_formal_sva (
    .clk_i          (clk_i),
    .rst_ni         (core_rst_n),
    .cfg            (cfg),
    .run_start      (run_start),
    .run_abort      (run_abort),
    .run_end        (run_end),
    .busy           (part_busy),
    .scan_shift_en_o(scan_shift_en_o),
    .scan_en_o      (scan_en_o),
    .scan_mode_o    (scan_mode_o),
    .quiesce_req_o  (quiesce_req_o),
    .quiesce_ack_i  (quiesce_ack_i),
    .iso_en_o       (iso_en_o),
    .part_rst_req_o (part_rst_req_o),
    .quiesce_timeout(quiesce_timeout)
);

bind kl_regs kl_cdc_sva u_formal_sva (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .tck_i        (tck_i),
    .trst_ni      (trst_ni),
    .cmd_load     (u_tdr.cmd_load),
    .seed_load    (u_tdr.seed_load),
    .cmd_answer   (u_tdr.cmd_answer),
    .seed_answer  (u_tdr.seed_answer),
    .cmd_req      (cmd_req),
    .seed_req     (seed_req),
    .tap_req      (tap_req),
    .seed_push    (seed_push_o),
    .seed_push_ack(seed_push_ack_i),
    .cmd_bits     (64'(cmd)),
    .seed         (seed_push_data_o)
);
`endif
