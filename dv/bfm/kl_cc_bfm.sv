// Clock controller model

module kl_cc_bfm (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic cc_req_i,
    input  logic cc_loc_i,
    output logic cc_ack_o,
    output logic capture_o,
    input  logic scan_en_i,
    input  logic scan_shift_en_i,
    input  logic scan_mode_i
);

  typedef enum int unsigned {
    HangNone   = 0,
    HangNoRise = 1,
    HangNoFall = 2
  } hang_e;

  // Settings
  int unsigned rise_latency = 1;
  int unsigned fall_latency = 1;
  hang_e hang_mode = HangNone;
  int unsigned settle_cycles = 1;
  int unsigned rate_cycles = 1;
  int unsigned chain_len = 0;
  bit check_window = 1'b1;

  // Results
  int unsigned error_count = 0;
  string first_error = "";
  int unsigned request_count = 0;
  int unsigned pulse_count = 0;
  int unsigned pair_count = 0;
  int unsigned timeout_count = 0;
  int unsigned shift_count = 0;
  longint unsigned cycle = 0;
  longint unsigned first_shift_cycle = 0;
  longint unsigned last_shift_cycle = 0;
  longint unsigned pattern_cycles_max = 0;
  longint unsigned pattern_cycles_min = 0;
  longint unsigned pattern_intervals = 0;
  longint unsigned pattern_cycles_max_at = 0;
  longint unsigned last_request_cycle = 0;
  longint unsigned last_pulse_cycle = 0;
  longint unsigned first_request_cycle = 0;

  // Responder state
  typedef enum int unsigned {
    StIdle,
    StActive,
    StAckHigh,
    StDrop,
    StHung
  } state_e;
  state_e state = StIdle;
  int unsigned step = 0;
  logic pair_q = 1'b0;

  // Monitor state
  logic req_q = 1'b0;
  logic ack_q = 1'b0;
  logic scan_en_q = 1'b0;
  logic loc_q = 1'b0;
  logic mode_q = 1'b0;
  bit ack_low_seen = 1'b1;
  bit ack_low_at_shift = 1'b1;
  bit expect_release = 1'b0;
  bit new_pattern = 1'b1;
  bit check_settle_low = 1'b0;
  int unsigned since_shift = 0;
  int unsigned shifts_in_pattern = 0;
  int unsigned se_low_run = 0;
  int unsigned se_high_run = 0;
  int unsigned since_last_edge = 0;
  longint unsigned pattern_start_cycle = 0;
  bit pattern_start_valid = 1'b0;

  initial begin
    cc_ack_o  = 1'b0;
    capture_o = 1'b0;
  end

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
    $display("ERROR: cc: %s (cycle %0d, t=%0t)", message, cycle, $time);
  endfunction

  // Clear the counters before a run
  task automatic clear_stats();
    request_count = 0;
    pulse_count = 0;
    pair_count = 0;
    timeout_count = 0;
    shift_count = 0;
    first_shift_cycle = 0;
    last_shift_cycle = 0;
    pattern_cycles_max = 0;
    pattern_cycles_min = 0;
    pattern_intervals = 0;
    pattern_cycles_max_at = 0;
    pattern_start_valid = 1'b0;
    last_request_cycle = 0;
    first_request_cycle = 0;
  endtask

  // Leave the hang and drop the acknowledge
  task automatic release_hang();
    hang_mode = HangNone;
    state = StIdle;
    cc_ack_o = 1'b0;
    capture_o = 1'b0;
  endtask

  // Answer requests
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cc_ack_o <= 1'b0;
      capture_o <= 1'b0;
      state <= StIdle;
      step <= 0;
    end else begin
      case (state)
        StIdle: begin
          capture_o <= 1'b0;
          if (cc_req_i) begin
            pair_q <= cc_loc_i;
            capture_o <= 1'b1;
            if (hang_mode != HangNoRise && rise_latency + (cc_loc_i ? 1 : 0) == 1) begin
              cc_ack_o <= 1'b1;
            end
            step  <= 1;
            state <= StActive;
          end
        end
        StActive: begin
          capture_o <= pair_q && step == 1;
          if (!cc_req_i && !cc_ack_o) begin
            capture_o <= 1'b0;
            state <= StIdle;
          end else if (cc_ack_o) begin
            state <= StAckHigh;
          end else if (hang_mode != HangNoRise && step + 1 >= rise_latency + (pair_q ? 1 : 0)) begin
            cc_ack_o <= 1'b1;
          end
          step <= step + 1;
        end
        StAckHigh: begin
          capture_o <= 1'b0;
          if (!cc_req_i) begin
            if (hang_mode == HangNoFall) begin
              state <= StHung;
            end else if (fall_latency <= 1) begin
              cc_ack_o <= 1'b0;
              state <= StIdle;
            end else begin
              step  <= 2;
              state <= StDrop;
            end
          end
        end
        StDrop: begin
          if (step >= fall_latency) begin
            cc_ack_o <= 1'b0;
            state <= StIdle;
          end
          step <= step + 1;
        end
        default: begin
          capture_o <= 1'b0;
        end
      endcase
    end
  end

  // Check the capture window and measure the pattern cost
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (!rst_ni) begin
      req_q <= 1'b0;
      ack_q <= 1'b0;
      mode_q <= 1'b0;
      ack_low_seen <= 1'b1;
      expect_release <= 1'b0;
    end else begin
      req_q <= cc_req_i;
      ack_q <= cc_ack_o;
      scan_en_q <= scan_en_i;
      loc_q <= cc_loc_i;
      mode_q <= scan_mode_i;

      // Start of a scan run
      if (scan_mode_i && !mode_q) begin
        new_pattern <= 1'b1;
        shifts_in_pattern <= 0;
        since_shift <= 0;
        check_settle_low <= 1'b0;
        pattern_start_valid <= 1'b0;
      end

      // Run lengths of scan_en
      se_low_run  <= scan_en_i ? 0 : se_low_run + 1;
      se_high_run <= scan_en_i ? se_high_run + 1 : 0;

      // Capture pulses
      if (capture_o) begin
        pulse_count <= pulse_count + 1;
        last_pulse_cycle <= cycle;
        if (scan_en_i || scan_shift_en_i) begin
          report_error("scan_en high during a capture pulse");
        end
        if (!(pair_q && step == 2) && se_low_run < settle_cycles) begin
          report_error($sformatf(
                       "scan_en low for %0d cycles before a capture pulse, need %0d",
                       se_low_run,
                       settle_cycles
                       ));
        end
      end

      // Request rise
      if (cc_req_i && !req_q) begin
        request_count <= request_count + 1;
        last_request_cycle <= cycle;
        if (request_count == 0) first_request_cycle <= cycle;
        if (cc_loc_i) pair_count <= pair_count + 1;
        if (!ack_low_seen || cc_ack_o) begin
          report_error("cc_req rose before cc_ack was seen low");
        end
        if (chain_len != 0 && shifts_in_pattern != chain_len) begin
          report_error(
              $sformatf(
              "capture request after %0d shifts, expected %0d", shifts_in_pattern, chain_len));
        end
        if (since_shift + 1 < settle_cycles) begin
          report_error(
              $sformatf(
              "cc_req rose in window cycle %0d, before cycle %0d", since_shift, settle_cycles - 1));
        end else if (ack_low_at_shift && since_shift + 1 != settle_cycles) begin
          report_error(
              $sformatf(
              "cc_req rose in window cycle %0d, expected cycle %0d", since_shift, settle_cycles - 1
              ));
        end
        if (scan_en_i) begin
          report_error("cc_req rose with scan_en high");
        end
        ack_low_seen <= 1'b0;
        shifts_in_pattern <= 0;
        new_pattern <= 1'b1;
      end

      // Request held with a stable capture type
      if (cc_req_i && req_q && cc_loc_i != loc_q) begin
        report_error("cc_loc changed while cc_req was high");
      end
      if (!cc_req_i && !cc_ack_o) begin
        ack_low_seen <= 1'b1;
      end

      // Request fall
      if (!cc_req_i && req_q) begin
        if (!ack_q) begin
          timeout_count <= timeout_count + 1;
          if (hang_mode == HangNone) begin
            report_error("cc_req fell without an acknowledge");
          end
        end
      end
      if (expect_release) begin
        if (cc_req_i) begin
          report_error("cc_req still high one edge after cc_ack rose");
        end
        if (check_window && !scan_en_i) begin
          report_error("scan_en did not rise with the fall of cc_req");
        end
      end
      expect_release <= cc_ack_o && !ack_q && cc_req_i;

      // Acknowledge high without a request
      if (cc_ack_o && !ack_q && !cc_req_i) begin
        report_error("model raised cc_ack without a request");
      end

      // Shift edges
      since_last_edge <= since_last_edge + 1;
      if (scan_shift_en_i) begin
        if (!scan_en_i) begin
          report_error("shift strobe with scan_en low");
        end
        if (!scan_mode_i) begin
          report_error("shift strobe outside scan mode");
        end
        if (cc_req_i) begin
          report_error("shift strobe with cc_req high");
        end
        if (!new_pattern && since_last_edge + 1 < rate_cycles) begin
          report_error(
              $sformatf(
              "shift edges %0d cycles apart, rate needs %0d", since_last_edge + 1, rate_cycles));
        end
        if (new_pattern && check_window && se_high_run + 1 < settle_cycles + rate_cycles) begin
          report_error($sformatf(
                       "scan_en high for %0d cycles before the first shift slot, need %0d",
                       se_high_run + 1 - rate_cycles,
                       settle_cycles
                       ));
        end
        if (new_pattern) begin
          if (pattern_start_valid) begin
            if (cycle - pattern_start_cycle > pattern_cycles_max) begin
              pattern_cycles_max <= cycle - pattern_start_cycle;
              pattern_cycles_max_at <= pattern_intervals + 1;
            end
            if (pattern_intervals == 0 || cycle - pattern_start_cycle < pattern_cycles_min) begin
              pattern_cycles_min <= cycle - pattern_start_cycle;
            end
            pattern_intervals <= pattern_intervals + 1;
          end
          pattern_start_cycle <= cycle;
          pattern_start_valid <= 1'b1;
        end
        if (shift_count == 0) first_shift_cycle <= cycle;
        last_shift_cycle <= cycle;
        shift_count <= shift_count + 1;
        shifts_in_pattern <= (cc_req_i && !req_q) ? 0 : shifts_in_pattern + 1;
        new_pattern <= 1'b0;
        since_shift <= 0;
        since_last_edge <= 0;
        ack_low_at_shift <= !cc_ack_o;
        check_settle_low <= chain_len != 0 && shifts_in_pattern + 1 == chain_len;
      end else begin
        since_shift <= since_shift + 1;
      end

      // Scan enable falls on the last shift edge of a pattern
      if (check_settle_low) begin
        check_settle_low <= 1'b0;
        if (scan_en_i) begin
          report_error("scan_en still high after the last shift edge of a pattern");
        end
      end
    end
  end

endmodule
