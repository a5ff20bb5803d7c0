// Pattern spacing proof

module kl_fv_spacing
  import kl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic go_i,
    input logic diag_done_i
);

  localparam int unsigned SpanWidth = 7;

  kl_cfg_t cfg;
  logic init_q = 1'b1;

  logic scan_en;
  logic shift;
  logic cc_req;
  logic cc_loc;
  logic cc_ack_q;
  logic req_seen_q;
  logic idle;

  logic [SpanWidth-1:0] slot_cycles;
  logic [SpanWidth-1:0] limit;
  logic [SpanWidth-1:0] since_q;
  logic [PatWidth:0] loads_q;
  logic window_q;
  logic armed_q;
  logic first_shift;

  // Start in reset and hold a free configuration
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    cfg    <= cfg;
  end

  // Keep to a legal configuration with one settle slot
  // The clock controller below answers within two cycles, so a timeout of
  // three cycles never ends the run.
  always_comb begin
    if (init_q) assume (!rst_ni);
    assume (cfg.shift_rate != RateIllegal);
    assume (cfg.se_settle == 2'd1);
    assume (cfg.chain_len != '0);
    assume (cfg.pattern_count != '0);
    assume (cfg.interval_len != '0);
    assume (cfg.reseed_period != '0);
    assume (cfg.seed_count != '0);
    assume (cfg.cc_timeout >= TimeoutWidth'(3));
    if (start_i) assume (idle);
  end

  kl_seq dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .test_en_i      (1'b0),
      .cfg_i          (cfg),
      .start_i        (start_i),
      .go_i           (go_i),
      .abort_i        (1'b0),
      .scan_en_o      (scan_en),
      .scan_shift_en_o(shift),
      .cc_req_o       (cc_req),
      .cc_loc_o       (cc_loc),
      .cc_ack_i       (cc_ack_q),
      .shift_o        (),
      .tag_o          (),
      .event_o        (),
      .seed_ready_i   (1'b1),
      .mask_ready_i   (1'b1),
      .golden_ready_i (1'b1),
      .diag_done_i    (diag_done_i),
      .done_o         (),
      .idle_o         (idle),
      .cc_timeout_o   (),
      .patterns_done_o()
  );

  // Answer in the cycle after the request, or one later for a pulse pair
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cc_ack_q   <= 1'b0;
      req_seen_q <= 1'b0;
    end else begin
      cc_ack_q   <= cc_req && (!cc_loc || req_seen_q);
      req_seen_q <= cc_req;
    end
  end

  // Find the first shift edge of every load
  assign first_shift = shift && (window_q || loads_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= 1'b0;
      loads_q  <= '0;
      armed_q  <= 1'b0;
      since_q  <= '0;
    end else if (start_i) begin
      window_q <= 1'b0;
      loads_q  <= '0;
      armed_q  <= 1'b0;
      since_q  <= '0;
    end else begin
      if (cc_req) begin
        window_q <= 1'b1;
      end else if (shift) begin
        window_q <= 1'b0;
      end
      if (first_shift) begin
        loads_q <= loads_q + 1'b1;
        since_q <= SpanWidth'(1);
        // The final unload is load P, and nothing follows it
        armed_q <= (loads_q < {1'b0, cfg.pattern_count});
      end else if (since_q != '1) begin
        since_q <= since_q + 1'b1;
      end
      if (idle) begin
        armed_q <= 1'b0;
      end
    end
  end

  // Allow L + 4 slots of K cycles
  always_comb begin
    unique case (cfg.shift_rate)
      RateFull: slot_cycles = SpanWidth'(1);
      RateHalf: slot_cycles = SpanWidth'(2);
      default:  slot_cycles = SpanWidth'(4);
    endcase
    limit = (SpanWidth'(cfg.chain_len) + SpanWidth'(4)) * slot_cycles;
  end

  PatternSpacing_A :
  assert property (@(posedge clk_i) !rst_ni || !(armed_q && first_shift) || since_q <= limit);

endmodule
