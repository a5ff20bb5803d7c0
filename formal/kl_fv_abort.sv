// Abort bound and release order proof

module kl_fv_abort
  import kl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic abort_req_i,
    input logic quiesce_ack_i,
    input logic part_rst_ack_i,
    input logic part_reset_i,
    input logic cc_ack_i,
    input logic seed_ready_i,
    input logic mask_ready_i,
    input logic golden_ready_i,
    input logic diag_done_i
);

  localparam int unsigned CountWidth = TimeoutWidth + 3;

  kl_cfg_t cfg;
  logic init_q = 1'b1;

  logic quiesce_req;
  logic iso_en;
  logic scan_mode;
  logic part_rst_req;
  logic scan_ready;
  logic part_busy;
  logic run_end;
  logic part_abort;
  logic quiesce_timeout;
  logic seq_done;
  logic seq_idle;
  logic cc_timeout;
  logic scan_en;
  logic shift;

  logic run_q;
  logic abort_q;
  logic abort_taken_q;
  logic abort_any;
  logic busy;
  logic tracking_q;
  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] bound;
  logic scan_seen_q;
  logic quiesce_ack_seen_q;
  logic quiesce_req_q;
  logic iso_en_q;
  logic scan_mode_q;
  logic part_rst_req_q;
  logic scan_en_q;

  // Start in reset and hold a free configuration
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    cfg    <= cfg;
  end

  always_comb begin
    if (init_q) assume (!rst_ni);
    assume (cfg.shift_rate != RateIllegal);
    assume (cfg.se_settle != '0);
    assume (cfg.chain_len != '0);
    assume (cfg.pattern_count != '0);
    assume (cfg.interval_len != '0);
    assume (cfg.reseed_period != '0);
    assume (cfg.seed_count != '0);
    assume (cfg.cc_timeout != '0);
    assume (cfg.quiesce_timeout != '0);
    assume (cfg.reset_timeout != '0);
    if (start_i) assume (!part_busy && !run_q && seq_idle);
  end

  kl_part u_part (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg),
      .start_i          (start_i),
      .abort_i          (abort_q),
      .seq_done_i       (seq_done),
      .seq_idle_i       (seq_idle),
      .quiesce_req_o    (quiesce_req),
      .quiesce_ack_i    (quiesce_ack_i),
      .iso_en_o         (iso_en),
      .scan_mode_o      (scan_mode),
      .part_rst_req_o   (part_rst_req),
      .part_rst_ack_i   (part_rst_ack_i),
      .part_reset_i     (part_reset_i),
      .scan_ready_o     (scan_ready),
      .busy_o           (part_busy),
      .run_end_o        (run_end),
      .phase_o          (),
      .part_abort_o     (part_abort),
      .quiesce_timeout_o(quiesce_timeout),
      .reset_timeout_o  ()
  );

  kl_seq u_seq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .test_en_i      (1'b0),
      .cfg_i          (cfg),
      .start_i        (start_i),
      .go_i           (scan_ready),
      .abort_i        (abort_q),
      .scan_en_o      (scan_en),
      .scan_shift_en_o(shift),
      .cc_req_o       (),
      .cc_loc_o       (),
      .cc_ack_i       (cc_ack_i),
      .shift_o        (),
      .tag_o          (),
      .event_o        (),
      .seed_ready_i   (seed_ready_i),
      .mask_ready_i   (mask_ready_i),
      .golden_ready_i (golden_ready_i),
      .diag_done_i    (diag_done_i),
      .done_o         (seq_done),
      .idle_o         (seq_idle),
      .cc_timeout_o   (cc_timeout),
      .patterns_done_o()
  );

  // Accept one abort per run from any source, never with the run end
  assign abort_any = (run_q || start_i) && !run_end && (abort_req_i || part_abort || cc_timeout);
  assign busy = part_busy || run_q || start_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q         <= 1'b0;
      abort_q       <= 1'b0;
      abort_taken_q <= 1'b0;
    end else begin
      run_q         <= start_i || (run_q && !run_end);
      abort_q       <= abort_any && !abort_taken_q;
      abort_taken_q <= (abort_taken_q && !start_i) || abort_any;
    end
  end

  // Count the cycles from the accepted abort to the run end
  // BUSY falls on the edge after run_end, unless a new START follows at once.
  always_comb begin
    bound = CountWidth'(cfg.cc_timeout) + CountWidth'(16);
    if (cfg.quiesce_timeout > cfg.reset_timeout) begin
      bound = bound + CountWidth'(cfg.quiesce_timeout);
    end else begin
      bound = bound + CountWidth'(cfg.reset_timeout);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      count_q    <= '0;
    end else if (abort_any && !abort_taken_q) begin
      tracking_q <= 1'b1;
      count_q    <= CountWidth'(1);
    end else if (run_end || !busy) begin
      tracking_q <= 1'b0;
    end else if (tracking_q && count_q != '1) begin
      count_q <= count_q + 1'b1;
    end
  end

  // Remember the outputs and the run so far
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_seen_q        <= 1'b0;
      quiesce_ack_seen_q <= 1'b0;
      quiesce_req_q      <= 1'b0;
      iso_en_q           <= 1'b0;
      scan_mode_q        <= 1'b0;
      part_rst_req_q     <= 1'b0;
      scan_en_q          <= 1'b0;
    end else begin
      scan_seen_q        <= !start_i && (scan_seen_q || scan_mode);
      quiesce_ack_seen_q <= !start_i && (quiesce_ack_seen_q || (quiesce_req && quiesce_ack_i));
      quiesce_req_q      <= quiesce_req;
      iso_en_q           <= iso_en;
      scan_mode_q        <= scan_mode;
      part_rst_req_q     <= part_rst_req;
      scan_en_q          <= scan_en;
    end
  end

  // Reach BUSY = 0 within CC_TIMEOUT + max(QUIESCE_TIMEOUT, RESET_TIMEOUT) + 16
  AbortBound_A :
  assert property (@(posedge clk_i) !rst_ni || !(tracking_q && busy) || count_q < bound);

  // Stop shifting within two cycles and keep scan enable low
  AbortStopsShift_A :
  assert property (@(posedge clk_i) !rst_ni || !(tracking_q && count_q > CountWidth'(2) && shift));

  AbortNoScanEnable_A :
  assert property (@(posedge clk_i)
      !rst_ni || !(tracking_q && count_q >= CountWidth'(2) && scan_en && !scan_en_q));

  // Request the reset only after scan mode has fallen
  ResetAfterScan_A :
  assert property (@(posedge clk_i)
      !rst_ni || !(part_rst_req && !part_rst_req_q) || (scan_seen_q && !scan_mode && !scan_mode_q));

  // Release isolation, quiesce and the reset request together
  ReleaseTogether_A :
  assert property (@(posedge clk_i)
      !rst_ni || !(iso_en_q && !iso_en) || (!quiesce_req && !part_rst_req));

  IsolationInQuiesce_A :
  assert property (@(posedge clk_i) !rst_ni || !iso_en || quiesce_req);

  // Hold the quiesce request until its acknowledge or timeout
  QuiesceHeld_A :
  assert property (@(posedge clk_i)
      !rst_ni || !(quiesce_req_q && !quiesce_req) || quiesce_ack_seen_q || quiesce_timeout);

endmodule
