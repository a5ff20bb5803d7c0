// Partition handshake model

module kl_part_bfm (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic quiesce_req_i,
    output logic quiesce_ack_o,
    input  logic iso_en_i,
    input  logic scan_mode_i,
    input  logic part_rst_req_i,
    output logic part_rst_ack_o,
    output logic part_reset_o,
    input  logic scan_en_i,
    input  logic scan_shift_en_i,
    input  logic cc_req_i,
    input  logic cc_loc_i,
    input  logic capture_i
);

  // Quiesce acknowledge, latencies in cycles after the request is seen
  int unsigned quiesce_rise_latency = 2;
  int unsigned quiesce_fall_latency = 1;
  bit quiesce_hang = 1'b0;
  bit quiesce_late = 1'b0;
  bit quiesce_stuck = 1'b0;

  // Reset acknowledge
  int unsigned reset_rise_latency = 3;
  int unsigned reset_fall_latency = 1;
  bit reset_hang = 1'b0;

  // part_reset_i stimulus
  bit reset_on_request = 1'b0;
  int unsigned reset_request_delay = 1;
  int unsigned reset_pulse_len = 3;
  longint unsigned reset_at_cycle = 0;
  bit reset_on_pair = 1'b0;

  // Checks
  int unsigned holdoff = 16;
  bit check_entry = 1'b1;

  // Rising edges after the release of rst_ni that the order checks skip
  // Set it when the core reset outlasts rst_ni, as after a short pulse, because
  // the outputs fall at the pulse but the block is only reset some edges later.
  int unsigned reset_stretch = 0;
  int unsigned stretch_left = 0;

  // Results
  int unsigned error_count = 0;
  string first_error = "";
  int unsigned quiesce_count = 0;
  int unsigned reset_request_count = 0;
  int unsigned reset_pulse_count = 0;
  int unsigned scan_mode_count = 0;
  longint unsigned cycle = 0;
  longint unsigned reset_pulse_cycle = 0;
  longint unsigned release_cycle = 0;

  // Responder state
  longint unsigned quiesce_due = 0;
  longint unsigned quiesce_fall_due = 0;
  bit quiesce_rise_pending = 1'b0;
  bit quiesce_fall_pending = 1'b0;
  int unsigned reset_timer = 0;
  bit reset_rise_pending = 1'b0;
  bit reset_fall_pending = 1'b0;
  int unsigned pulse_timer = 0;
  int unsigned pulse_delay = 0;
  bit pulse_pending = 1'b0;

  // Monitor state
  logic quiesce_req_q = 1'b0;
  logic quiesce_ack_q = 1'b0;
  logic iso_q = 1'b0;
  logic mode_q = 1'b0;
  logic reset_req_q = 1'b0;
  logic reset_ack_q = 1'b0;
  logic capture_q = 1'b0;
  longint unsigned quiesce_fall_cycle = 0;
  bit quiesce_fell = 1'b0;
  bit expect_iso = 1'b0;
  bit expect_mode = 1'b0;
  bit expect_reset_req = 1'b0;
  bit expect_release = 1'b0;

  initial begin
    quiesce_ack_o  = 1'b0;
    part_rst_ack_o = 1'b0;
    part_reset_o   = 1'b0;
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
    $display("ERROR: part: %s (cycle %0d, t=%0t)", message, cycle, $time);
  endfunction

  // Return to the default behaviour
  task automatic defaults();
    quiesce_rise_latency = 2;
    quiesce_fall_latency = 1;
    quiesce_hang = 1'b0;
    quiesce_late = 1'b0;
    quiesce_stuck = 1'b0;
    reset_rise_latency = 3;
    reset_fall_latency = 1;
    reset_hang = 1'b0;
    reset_on_request = 1'b0;
    reset_request_delay = 1;
    reset_pulse_len = 3;
    reset_at_cycle = 0;
    reset_on_pair = 1'b0;
    check_entry = 1'b1;
    reset_stretch = 0;
  endtask

  // Assert part_reset_i from this cycle on
  task automatic force_reset(input int unsigned cycles);
    part_reset_o <= 1'b1;
    pulse_timer  <= cycles;
    reset_pulse_count++;
    reset_pulse_cycle = cycle;
  endtask

  // Quiesce acknowledge, due cycles fixed when the request is seen
  always @(posedge clk_i) begin
    if (quiesce_req_i && !quiesce_req_q && !quiesce_rise_pending) begin
      if (!quiesce_hang) begin
        if (quiesce_rise_latency <= 1) begin
          quiesce_ack_o <= 1'b1;
        end else begin
          quiesce_rise_pending <= 1'b1;
          quiesce_due <= cycle + quiesce_rise_latency;
        end
      end
    end else if (quiesce_rise_pending) begin
      if (!quiesce_req_i && !quiesce_late) begin
        quiesce_rise_pending <= 1'b0;
      end else if (cycle + 1 >= quiesce_due) begin
        quiesce_ack_o <= 1'b1;
        quiesce_rise_pending <= 1'b0;
      end
    end
    if (quiesce_ack_o && !quiesce_req_i && !quiesce_fall_pending) begin
      if (quiesce_fall_latency <= 1) begin
        quiesce_ack_o <= 1'b0;
      end else begin
        quiesce_fall_pending <= 1'b1;
        quiesce_fall_due <= cycle + quiesce_fall_latency;
      end
    end else if (quiesce_fall_pending && cycle + 1 >= quiesce_fall_due) begin
      quiesce_ack_o <= 1'b0;
      quiesce_fall_pending <= 1'b0;
    end

    // Hold the acknowledge high whatever the request does
    if (quiesce_stuck) begin
      quiesce_ack_o <= 1'b1;
      quiesce_fall_pending <= 1'b0;
    end
  end

  // Reset acknowledge
  always @(posedge clk_i) begin
    if (part_rst_req_i && !part_rst_ack_o && !reset_rise_pending && !reset_fall_pending) begin
      if (!reset_hang) begin
        reset_rise_pending <= 1'b1;
        reset_timer <= 1;
        if (reset_rise_latency <= 1) begin
          part_rst_ack_o <= 1'b1;
          reset_rise_pending <= 1'b0;
        end
      end
    end else if (reset_rise_pending) begin
      if (reset_timer + 1 >= reset_rise_latency) begin
        part_rst_ack_o <= 1'b1;
        reset_rise_pending <= 1'b0;
      end
      reset_timer <= reset_timer + 1;
    end
    if (part_rst_ack_o && !part_rst_req_i && !reset_fall_pending) begin
      reset_fall_pending <= 1'b1;
      reset_timer <= 1;
      if (reset_fall_latency <= 1) begin
        part_rst_ack_o <= 1'b0;
        reset_fall_pending <= 1'b0;
      end
    end else if (reset_fall_pending) begin
      if (reset_timer + 1 >= reset_fall_latency) begin
        part_rst_ack_o <= 1'b0;
        reset_fall_pending <= 1'b0;
      end
      reset_timer <= reset_timer + 1;
    end
  end

  // Partition reset pulses
  always @(posedge clk_i) begin
    capture_q <= capture_i;
    if (pulse_timer > 0) begin
      pulse_timer <= pulse_timer - 1;
      if (pulse_timer == 1) begin
        part_reset_o <= 1'b0;
      end
    end else if (pulse_pending) begin
      if (pulse_delay <= 1) begin
        part_reset_o <= 1'b1;
        pulse_timer <= reset_pulse_len;
        pulse_pending <= 1'b0;
        reset_pulse_count <= reset_pulse_count + 1;
        reset_pulse_cycle <= cycle + 1;
      end
      pulse_delay <= pulse_delay - 1;
    end else if (reset_on_request && part_rst_req_i && !reset_req_q) begin
      pulse_pending <= 1'b1;
      pulse_delay   <= reset_request_delay;
    end else if (reset_at_cycle != 0 && cycle + 1 == reset_at_cycle) begin
      pulse_pending <= 1'b1;
      pulse_delay   <= 1;
    end else if (reset_on_pair && capture_i && !capture_q && cc_loc_i) begin
      part_reset_o <= 1'b1;
      pulse_timer <= reset_pulse_len;
      reset_on_pair <= 1'b0;
      reset_pulse_count <= reset_pulse_count + 1;
      reset_pulse_cycle <= cycle + 1;
    end
  end

  // Count down the skipped edges
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stretch_left <= reset_stretch;
    end else if (stretch_left > 0) begin
      stretch_left <= stretch_left - 1;
    end
  end

  // Check the handshake order
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    quiesce_req_q <= quiesce_req_i;
    quiesce_ack_q <= quiesce_ack_o;
    iso_q <= iso_en_i;
    mode_q <= scan_mode_i;
    reset_req_q <= part_rst_req_i;
    reset_ack_q <= part_rst_ack_o;

    if (rst_ni && stretch_left == 0) begin
      // Quiesce request rise
      if (quiesce_req_i && !quiesce_req_q) begin
        quiesce_count <= quiesce_count + 1;
        if (quiesce_ack_q) begin
          report_error("quiesce_req rose while quiesce_ack was high");
        end
        if (quiesce_fell && cycle - quiesce_fall_cycle < holdoff) begin
          report_error($sformatf(
                       "quiesce_req rose %0d cycles after it fell, holdoff %0d",
                       cycle - quiesce_fall_cycle,
                       holdoff
                       ));
        end
      end
      if (!quiesce_req_i && quiesce_req_q) begin
        quiesce_fall_cycle <= cycle;
        quiesce_fell <= 1'b1;
        release_cycle <= cycle;
      end

      // Entry order
      if (expect_iso && check_entry && !iso_en_i) begin
        report_error("iso_en did not rise on the edge after quiesce_ack");
      end
      if (expect_mode && check_entry && !scan_mode_i) begin
        report_error("scan_mode did not rise on the edge after iso_en");
      end
      expect_iso  <= quiesce_req_i && quiesce_ack_o && !quiesce_ack_q && !iso_en_i;
      expect_mode <= iso_en_i && !iso_q && !scan_mode_i;

      // Levels that must nest
      if (iso_en_i && !quiesce_req_i) begin
        report_error("iso_en high without quiesce_req");
      end
      if (scan_mode_i && !iso_en_i) begin
        report_error("scan_mode high without iso_en");
      end
      if (scan_shift_en_i && !scan_mode_i) begin
        report_error("scan_shift_en high outside scan mode");
      end
      if (cc_req_i && !scan_mode_i) begin
        report_error("cc_req high outside scan mode");
      end
      if (part_rst_req_i && (scan_mode_i || !iso_en_i || !quiesce_req_i)) begin
        report_error("part_rst_req high outside the exit step");
      end
      if (scan_mode_i && !mode_q) begin
        scan_mode_count <= scan_mode_count + 1;
      end

      // Exit order
      if (expect_reset_req && !part_rst_req_i) begin
        report_error("part_rst_req did not rise on the edge after scan_mode fell");
      end
      expect_reset_req <= !scan_mode_i && mode_q && !part_rst_ack_o;
      if (part_rst_req_i && !reset_req_q) begin
        reset_request_count <= reset_request_count + 1;
        if (reset_ack_q) begin
          report_error("part_rst_req rose while part_rst_ack was high");
        end
      end
      if (expect_release && (part_rst_req_i || iso_en_i || quiesce_req_i)) begin
        report_error("part_rst_req, iso_en and quiesce_req did not fall after part_rst_ack");
      end
      expect_release <= part_rst_req_i && part_rst_ack_o;
      if (!part_rst_req_i && reset_req_q && (iso_en_i || quiesce_req_i)) begin
        report_error("part_rst_req fell without iso_en and quiesce_req");
      end
    end
  end

endmodule
