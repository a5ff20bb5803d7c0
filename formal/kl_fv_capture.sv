// Capture handshake proof

module kl_fv_capture
  import kl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic go_i,
    input logic abort_i,
    input logic cc_ack_i,
    input logic seed_ready_i,
    input logic mask_ready_i,
    input logic golden_ready_i,
    input logic diag_done_i
);

  kl_cfg_t cfg;

  logic init_q = 1'b1;

  logic scan_en;
  logic shift;
  logic cc_req;
  logic cc_loc;
  logic idle;
  logic cc_timeout;
  logic req_q;
  logic ack_q;
  logic loc_q;
  logic [TimeoutWidth:0] req_cycles_q;

  // Start in reset and hold a free configuration
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    cfg    <= cfg;
  end

  always_comb begin
    if (init_q) assume (!rst_ni);
  end

  // Keep to a legal configuration and the run protocol
  always_comb begin
    assume (cfg.shift_rate != RateIllegal);
    assume (cfg.se_settle != '0);
    assume (cfg.chain_len != '0);
    assume (cfg.pattern_count != '0);
    assume (cfg.interval_len != '0);
    assume (cfg.reseed_period != '0);
    assume (cfg.seed_count != '0);
    assume (cfg.cc_timeout != '0);
    if (start_i) assume (idle);
  end

  kl_seq dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .test_en_i      (1'b0),
      .cfg_i          (cfg),
      .start_i        (start_i),
      .go_i           (go_i),
      .abort_i        (abort_i),
      .scan_en_o      (scan_en),
      .scan_shift_en_o(shift),
      .cc_req_o       (cc_req),
      .cc_loc_o       (cc_loc),
      .cc_ack_i       (cc_ack_i),
      .shift_o        (),
      .tag_o          (),
      .event_o        (),
      .seed_ready_i   (seed_ready_i),
      .mask_ready_i   (mask_ready_i),
      .golden_ready_i (golden_ready_i),
      .diag_done_i    (diag_done_i),
      .done_o         (),
      .idle_o         (idle),
      .cc_timeout_o   (cc_timeout),
      .patterns_done_o()
  );

  // Remember the last edge and time the request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q        <= 1'b0;
      ack_q        <= 1'b0;
      loc_q        <= 1'b0;
      req_cycles_q <= '0;
    end else begin
      req_q        <= cc_req;
      ack_q        <= cc_ack_i;
      loc_q        <= cc_loc;
      req_cycles_q <= cc_req ? req_cycles_q + 1'b1 : '0;
    end
  end

  // Rise only on an edge that sampled the acknowledge low
  RequestRiseAckLow_A :
  assert property (@(posedge clk_i) !rst_ni || !(cc_req && !req_q) || !ack_q);

  // Hold until the acknowledge or the timeout
  RequestHeld_A :
  assert property (@(posedge clk_i) !rst_ni || !(req_q && !ack_q && !cc_req) || cc_timeout);

  // Drop on the acknowledge
  RequestDrops_A :
  assert property (@(posedge clk_i) !rst_ni || !(req_q && ack_q) || !cc_req);

  // Keep the capture type with the request
  LocStable_A :
  assert property (@(posedge clk_i) !rst_ni || !(req_q && cc_req) || cc_loc == loc_q);

  // End within CC_TIMEOUT cycles
  RequestBound_A :
  assert property (@(posedge clk_i) !rst_ni || req_cycles_q <= {1'b0, cfg.cc_timeout});

  // Never shift or enable scan during a request
  RequestQuiet_A :
  assert property (@(posedge clk_i) !rst_ni || !cc_req || (!scan_en && !shift));

endmodule
