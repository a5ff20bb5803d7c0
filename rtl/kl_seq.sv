// Shift and capture sequencer

`include "kl_assert.svh"

module kl_seq
  import kl_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     test_en_i,
    // The seed source, diagnosis mode, mask ranges and partition timeouts
    // belong to other units.
    /* verilator lint_off UNUSEDSIGNAL */
    input  kl_cfg_t                  cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     start_i,
    input  logic                     go_i,
    input  logic                     abort_i,
    output logic                     scan_en_o,
    output logic                     scan_shift_en_o,
    output logic                     cc_req_o,
    output logic                     cc_loc_o,
    input  logic                     cc_ack_i,
    output logic                     shift_o,
    output kl_tag_t                  tag_o,
    output kl_event_t                event_o,
    input  logic                     seed_ready_i,
    input  logic                     mask_ready_i,
    input  logic                     golden_ready_i,
    input  logic                     diag_done_i,
    output logic                     done_o,
    output logic                     idle_o,
    output logic                     cc_timeout_o,
    output logic      [PatWidth-1:0] patterns_done_o
);

  typedef enum logic [2:0] {
    StIdle,
    StArmed,
    StSettle,
    StShift,
    StHold,
    StAckLow,
    StRequest,
    StDrain
  } state_e;

  state_e state_q, state_d;

  // Registered outputs
  logic scan_en_q, scan_en_d;
  logic shift_q, shift_d;
  logic req_q, req_d;
  logic loc_q, loc_d;
  // The valid flag has its own register.
  /* verilator lint_off UNUSEDSIGNAL */
  kl_tag_t tag_q;
  /* verilator lint_on UNUSEDSIGNAL */
  kl_tag_t tag_d;
  logic tag_valid_q;
  logic done_q, done_d;
  logic idle_q, idle_d;
  logic timeout_q, timeout_d;

  // Slot, shift and wait counters
  logic [1:0] slot_q, slot_d;
  logic [LenWidth-1:0] shifts_left_q;
  logic [3:0] count_q;
  logic [TimeoutWidth-1:0] timer_q;
  logic shifts_load, shifts_step, shifts_clk;
  logic count_settle, count_hold, count_step, count_wait_clk;
  logic timer_load, timer_step, timer_clk;
  logic shift_last;

  // Pattern, interval and reseed counters
  logic first_q, first_d;
  logic event_pending_q, event_pending_d;
  logic [PatWidth-1:0] pattern_q;
  logic [PatWidth-1:0] patterns_left_q;
  logic [PatWidth-1:0] captured_q;
  logic [PatWidth-1:0] interval_left_q;
  logic [IntvWidth-1:0] interval_q;
  logic [PatWidth-1:0] reseed_base_q;
  logic [PatWidth-1:0] reseed_base_next;
  logic [PatWidth-1:0] seeds_left_q;
  logic arm_go;
  logic count_load;
  logic count_clk;
  logic seeds_load;
  logic seeds_clk;
  logic captured_clear;
  logic captured_load;
  logic captured_clk;

  // Description of the response being unloaded
  logic unload_valid_q, unload_valid_d;
  logic [IntvWidth-1:0] unload_interval_q, unload_interval_d;
  logic unload_intv_last_q, unload_intv_last_d;
  logic unload_run_last_q, unload_run_last_d;

  // Run flags
  logic diag_seen_q, diag_seen_d;
  logic abort_pending_q, abort_pending_d;

  logic [1:0] slot_last;
  logic [3:0] settle_cycles;
  logic       last_pattern;
  logic       window_reseed;
  logic       event_reseed;
  logic       event_fire;
  logic       request_due;
  logic       request_raise;
  logic       reseed_due;
  logic       seed_taken;

  // Slot length K - 1 and settle time S K in cycles
  assign slot_last = {cfg_i.shift_rate[1], |cfg_i.shift_rate};

  always_comb begin
    unique case (cfg_i.shift_rate)
      RateFull: settle_cycles = {2'b00, cfg_i.se_settle};
      RateHalf: settle_cycles = {1'b0, cfg_i.se_settle, 1'b0};
      default:  settle_cycles = {cfg_i.se_settle, 2'b00};
    endcase
  end

  // Decode the pending pattern boundary event
  assign last_pattern = (patterns_left_q <= PatWidth'(1));
  assign window_reseed = (seeds_left_q != '0) && reseed_due && !last_pattern;
  assign event_reseed = first_q || window_reseed;
  // Wait for the golden prefetch only before pattern 0. Later prefetches finish
  // long before the next interval signature, and waiting on them at an
  // interval boundary would stretch the window.
  assign event_fire    = (state_q == StSettle) && event_pending_q && mask_ready_i &&
                         (golden_ready_i || !first_q) && (seed_ready_i || !event_reseed) &&
                         !abort_i;

  // Count the patterns to the next reseed
  // The register holds the distance before its decrement, so the reload needs
  // no second decrementer. The first seed counts from the start value and
  // later ones from the period. A reseed is due when the distance after the
  // decrement is zero.
  assign reseed_base_next = (reseed_base_q == '0) ? '0 : reseed_base_q - PatWidth'(1);
  assign reseed_due = (reseed_base_q <= PatWidth'(1));

  // Take a seed with the first event and with every reseed in the window
  assign seed_taken = first_q ? (seeds_left_q != '0) : window_reseed;

  always_comb begin
    state_d            = state_q;
    scan_en_d          = scan_en_q;
    req_d              = req_q;
    loc_d              = loc_q;
    done_d             = 1'b0;
    timeout_d          = 1'b0;
    slot_d             = slot_q;
    shifts_load        = 1'b0;
    shifts_step        = 1'b0;
    count_settle       = 1'b0;
    count_hold         = 1'b0;
    count_step         = 1'b0;
    timer_load         = 1'b0;
    timer_step         = 1'b0;
    first_d            = first_q;
    event_pending_d    = event_pending_q;
    unload_valid_d     = unload_valid_q;
    unload_interval_d  = unload_interval_q;
    unload_intv_last_d = unload_intv_last_q;
    unload_run_last_d  = unload_run_last_q;
    diag_seen_d        = diag_seen_q;
    abort_pending_d    = abort_pending_q;
    request_due        = 1'b0;
    request_raise      = 1'b0;

    // Remember a finished diagnosis
    if (diag_done_i) begin
      diag_seen_d = 1'b1;
    end

    // Advance the counters on a boundary event
    if (event_fire) begin
      event_pending_d = 1'b0;
      if (first_q) begin
        first_d        = 1'b0;
        unload_valid_d = 1'b0;
      end else begin
        unload_valid_d     = 1'b1;
        unload_interval_d  = interval_q;
        unload_intv_last_d = (interval_left_q <= PatWidth'(1)) || last_pattern;
        unload_run_last_d  = last_pattern;
      end
    end

    unique case (state_q)
      StIdle, StArmed: begin
        if (start_i) begin
          state_d         = StArmed;
          diag_seen_d     = 1'b0;
          abort_pending_d = 1'b0;
        end else if (state_q == StArmed && go_i) begin
          // Enter scan with the first event pending
          state_d            = StSettle;
          scan_en_d          = 1'b1;
          count_settle       = 1'b1;
          event_pending_d    = 1'b1;
          first_d            = 1'b1;
          unload_valid_d     = 1'b0;
          unload_interval_d  = '0;
          unload_intv_last_d = 1'b0;
          unload_run_last_d  = 1'b0;
        end
      end

      StSettle: begin
        if (count_q != '0) begin
          count_step = 1'b1;
        end else if (!event_pending_q || event_fire) begin
          state_d     = StShift;
          slot_d      = slot_last;
          shifts_load = 1'b1;
        end
      end

      StShift: begin
        if (slot_q != '0) begin
          slot_d = slot_q - 2'd1;
        end else if (shifts_left_q > LenWidth'(1)) begin
          slot_d      = slot_last;
          shifts_step = 1'b1;
        end else begin
          // Last shift edge of a load or of the final unload
          scan_en_d = 1'b0;
          if (unload_run_last_q) begin
            state_d = StDrain;
          end else if (settle_cycles <= 4'd1) begin
            request_due = 1'b1;
          end else begin
            state_d = StHold;
            count_hold = 1'b1;
          end
        end
      end

      StHold: begin
        if (count_q == '0) begin
          request_due = 1'b1;
        end else begin
          count_step = 1'b1;
        end
      end

      StAckLow: begin
        if (!cc_ack_i) begin
          request_raise = 1'b1;
        end else if (timer_q <= TimeoutWidth'(1)) begin
          state_d   = StIdle;
          timeout_d = 1'b1;
        end else begin
          timer_step = 1'b1;
        end
      end

      StRequest: begin
        if (cc_ack_i) begin
          req_d = 1'b0;
          loc_d = 1'b0;
          if (abort_pending_q || abort_i) begin
            state_d = StIdle;
          end else begin
            state_d         = StSettle;
            scan_en_d       = 1'b1;
            count_settle    = 1'b1;
            event_pending_d = 1'b1;
          end
        end else if (timer_q <= TimeoutWidth'(1)) begin
          req_d     = 1'b0;
          loc_d     = 1'b0;
          state_d   = StIdle;
          timeout_d = 1'b1;
        end else begin
          timer_step = 1'b1;
          if (abort_i) begin
            abort_pending_d = 1'b1;
          end
        end
      end

      StDrain: begin
        if (diag_seen_q || diag_done_i) begin
          state_d = StIdle;
          done_d  = 1'b1;
        end
      end

      default: state_d = StIdle;
    endcase

    // Raise the request only on an edge that samples the acknowledge low. This
    // is stricter than seeing it low once since the last request fell, so a
    // late acknowledge of a timed-out request is never taken for a new one.
    if (request_due) begin
      timer_load = 1'b1;
      if (!cc_ack_i) begin
        request_raise = 1'b1;
      end else begin
        state_d = StAckLow;
      end
    end
    if (request_raise) begin
      state_d = StRequest;
      req_d = 1'b1;
      loc_d = cfg_i.capture_mode;
      timer_load = 1'b1;
    end

    // Stop at once on an abort unless a request is open
    if (abort_i && state_q != StIdle && state_q != StRequest) begin
      state_d   = StIdle;
      scan_en_d = 1'b0;
      req_d     = 1'b0;
      loc_d     = 1'b0;
      done_d    = 1'b0;
    end
  end

  // Derive the strobe and its tag from the next state
  always_comb begin
    shift_d = (state_d == StShift) && (slot_d == '0);
    tag_d   = '0;
    if (shift_d && unload_valid_d) begin
      tag_d.valid     = 1'b1;
      tag_d.pat_last  = shift_last;
      tag_d.intv_last = tag_d.pat_last && unload_intv_last_d;
      tag_d.run_last  = tag_d.pat_last && unload_run_last_d;
      tag_d.interval  = unload_interval_d;
    end
    idle_d = (state_d == StIdle) || (state_d == StArmed);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q            <= StIdle;
      scan_en_q          <= 1'b0;
      shift_q            <= 1'b0;
      req_q              <= 1'b0;
      loc_q              <= 1'b0;
      tag_valid_q        <= 1'b0;
      done_q             <= 1'b0;
      idle_q             <= 1'b1;
      timeout_q          <= 1'b0;
      slot_q             <= '0;
      first_q            <= 1'b0;
      event_pending_q    <= 1'b0;
      unload_valid_q     <= 1'b0;
      unload_intv_last_q <= 1'b0;
      unload_run_last_q  <= 1'b0;
      diag_seen_q        <= 1'b0;
      abort_pending_q    <= 1'b0;
    end else begin
      state_q            <= state_d;
      scan_en_q          <= scan_en_d;
      shift_q            <= shift_d;
      req_q              <= req_d;
      loc_q              <= loc_d;
      tag_valid_q        <= tag_d.valid;
      done_q             <= done_d;
      idle_q             <= idle_d;
      timeout_q          <= timeout_d;
      slot_q             <= slot_d;
      first_q            <= first_d;
      event_pending_q    <= event_pending_d;
      unload_valid_q     <= unload_valid_d;
      unload_intv_last_q <= unload_intv_last_d;
      unload_run_last_q  <= unload_run_last_d;
      diag_seen_q        <= diag_seen_d;
      abort_pending_q    <= abort_pending_d;
    end
  end

  // Find the last shift of a pattern from the next shift count
  always_comb begin
    if (shifts_load) begin
      shift_last = (cfg_i.chain_len <= LenWidth'(1));
    end else if (shifts_step) begin
      shift_last = (shifts_left_q <= LenWidth'(2));
    end else begin
      shift_last = (shifts_left_q <= LenWidth'(1));
    end
  end

  // Load and step the wait counters on gated clocks
  // Each counter is either loaded or decremented when it changes, so clock
  // gates replace the hold multiplexers.
  kl_clock_gate u_shifts_gate (
      .clk_i    (clk_i),
      .en_i     (shifts_load || shifts_step),
      .test_en_i(test_en_i),
      .clk_o    (shifts_clk)
  );

  always_ff @(posedge shifts_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      shifts_left_q <= '0;
    end else if (shifts_load) begin
      shifts_left_q <= cfg_i.chain_len;
    end else begin
      shifts_left_q <= shifts_left_q - LenWidth'(1);
    end
  end

  kl_clock_gate u_count_wait_gate (
      .clk_i    (clk_i),
      .en_i     (count_settle || count_hold || count_step),
      .test_en_i(test_en_i),
      .clk_o    (count_wait_clk)
  );

  always_ff @(posedge count_wait_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (count_settle) begin
      count_q <= settle_cycles - 4'd1;
    end else if (count_hold) begin
      count_q <= settle_cycles - 4'd2;
    end else begin
      count_q <= count_q - 4'd1;
    end
  end

  kl_clock_gate u_timer_gate (
      .clk_i    (clk_i),
      .en_i     (timer_load || timer_step),
      .test_en_i(test_en_i),
      .clk_o    (timer_clk)
  );

  always_ff @(posedge timer_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q <= '0;
    end else if (timer_load) begin
      timer_q <= cfg_i.cc_timeout;
    end else begin
      timer_q <= timer_q - TimeoutWidth'(1);
    end
  end

  // Step the run counters on gated clocks
  // They change only when the scan is entered and on boundary events, so
  // clock gates replace their hold multiplexers. The late event strobe then
  // reaches the gate enables only.
  assign arm_go = (state_q == StArmed) && go_i && !start_i;
  assign count_load = arm_go || (event_fire && !first_q);
  assign seeds_load = arm_go || (event_fire && seed_taken);

  kl_clock_gate u_count_gate (
      .clk_i    (clk_i),
      .en_i     (count_load),
      .test_en_i(test_en_i),
      .clk_o    (count_clk)
  );

  always_ff @(posedge count_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pattern_q       <= '0;
      patterns_left_q <= '0;
      interval_left_q <= '0;
      interval_q      <= '0;
      reseed_base_q   <= '0;
    end else if (arm_go) begin
      pattern_q       <= '0;
      patterns_left_q <= cfg_i.pattern_count;
      interval_left_q <= cfg_i.interval_len;
      interval_q      <= '0;
      reseed_base_q   <= cfg_i.reseed_start;
    end else begin
      pattern_q       <= pattern_q + PatWidth'(1);
      patterns_left_q <= patterns_left_q - PatWidth'(1);
      reseed_base_q   <= window_reseed ? cfg_i.reseed_period : reseed_base_next;
      if (interval_left_q <= PatWidth'(1)) begin
        interval_left_q <= cfg_i.interval_len;
        interval_q      <= interval_q + IntvWidth'(1);
      end else begin
        interval_left_q <= interval_left_q - PatWidth'(1);
      end
    end
  end

  kl_clock_gate u_seeds_gate (
      .clk_i    (clk_i),
      .en_i     (seeds_load),
      .test_en_i(test_en_i),
      .clk_o    (seeds_clk)
  );

  always_ff @(posedge seeds_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      seeds_left_q <= '0;
    end else if (arm_go) begin
      seeds_left_q <= cfg_i.seed_count;
    end else begin
      seeds_left_q <= seeds_left_q - PatWidth'(1);
    end
  end

  // Count the captures on a gated clock
  assign captured_clear = ((state_q == StIdle) || (state_q == StArmed)) && start_i;
  assign captured_load  = captured_clear || ((state_q == StRequest) && cc_ack_i);

  kl_clock_gate u_captured_gate (
      .clk_i    (clk_i),
      .en_i     (captured_load),
      .test_en_i(test_en_i),
      .clk_o    (captured_clk)
  );

  always_ff @(posedge captured_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      captured_q <= '0;
    end else if (captured_clear) begin
      captured_q <= '0;
    end else begin
      captured_q <= captured_q + PatWidth'(1);
    end
  end

  // The tag fields only count with the valid flag, so they need no reset
  always_ff @(posedge clk_i) begin
    tag_q             <= tag_d;
    unload_interval_q <= unload_interval_d;
  end

  // Drive the ports
  assign scan_en_o       = scan_en_q;
  assign scan_shift_en_o = shift_q;
  assign shift_o         = shift_q;
  assign cc_req_o        = req_q;
  assign cc_loc_o        = loc_q;
  always_comb begin
    tag_o       = tag_q;
    tag_o.valid = tag_valid_q;
  end
  assign done_o          = done_q;
  assign idle_o          = idle_q;
  assign cc_timeout_o    = timeout_q;
  assign patterns_done_o = captured_q;

  // The event is combinational so that it only fires with the readies high
  always_comb begin
    event_o                = '0;
    event_o.valid          = event_fire;
    event_o.first          = first_q;
    event_o.reseed         = event_reseed;
    event_o.unload_valid   = !first_q;
    event_o.unload_pattern = pattern_q;
  end

  // The assertions are disabled by the reset that also clears the flops.
  /* verilator lint_off SYNCASYNCNET */

  // Strobe spacing
  `KL_ASSERT(ShiftOncePerHalfSlot_A, shift_q && cfg_i.shift_rate != RateFull |=> !shift_q, clk_i,
             rst_ni)
  `KL_ASSERT(ShiftOncePerQuarterSlot_A,
             shift_q && cfg_i.shift_rate == RateQuarter |=> !shift_q ##1 !shift_q ##1 !shift_q,
             clk_i, rst_ni)
  `KL_ASSERT(ShiftInScanEnable_A, shift_q |-> scan_en_q, clk_i, rst_ni)
  `KL_ASSERT(NoShiftInRequest_A, !(shift_q && req_q), clk_i, rst_ni)
  `KL_ASSERT(TagOnlyWithShift_A, tag_o.valid |-> shift_q, clk_i, rst_ni)
  `KL_ASSERT(EventApartFromShift_A, event_fire |-> !shift_q, clk_i, rst_ni)

  // Four-phase capture handshake
  `KL_ASSERT(RequestAfterAckLow_A, !req_q && req_d |-> !cc_ack_i, clk_i, rst_ni)
  `KL_ASSERT(RequestHeldUntilAck_A, req_q && !cc_ack_i |=> req_q || timeout_q, clk_i, rst_ni)
  `KL_ASSERT(RequestDropsOnAck_A, req_q && cc_ack_i |=> !req_q, clk_i, rst_ni)
  `KL_ASSERT(LocStableInRequest_A, req_q && $past(req_q) |-> $stable(loc_q), clk_i, rst_ni)
  `KL_ASSERT(NoScanEnableInRequest_A, req_q |-> !scan_en_q, clk_i, rst_ni)

  // Run control
  `KL_ASSERT(StartOnlyWhenIdle_A, start_i |-> idle_q, clk_i, rst_ni)
  `KL_ASSERT(IdleIsQuiet_A, idle_q |-> !scan_en_q && !shift_q && !req_q, clk_i, rst_ni)

  /* verilator lint_on SYNCASYNCNET */

endmodule
