// Masked chain proof

module kl_fv_mask
  import kl_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      start_i,
    input logic                      go_i,
    input logic                      abort_i,
    input logic                      cc_ack_i,
    input logic                      seed_ready_i,
    input logic                      golden_ready_i,
    input logic                      diag_done_i,
    input logic                      chain_bit_i,
    input logic                      tbl_req_i,
    input logic                      tbl_write_i,
    input logic [TableAddrWidth-1:0] tbl_addr_i,
    input logic [              31:0] tbl_wdata_i,
    input logic [               3:0] tbl_strb_i
);

  localparam int unsigned ChainWidth = $clog2(NumChains);
  localparam int unsigned LaneWidth = 32;
  localparam int unsigned WordChains = MaskRamDataWidth;

  kl_cfg_t cfg;
  logic [ChainWidth-1:0] chain;
  logic init_q = 1'b1;

  logic shift;
  kl_tag_t seq_tag;
  kl_event_t seq_event;
  logic mask_ready;
  logic idle;
  logic [NumChains-1:0] scan_out;
  logic [NumChains-1:0] masked;
  kl_tag_t masked_tag;
  kl_tbl_req_t tbl_req;
  kl_tbl_rsp_t tbl_rsp;
  kl_sig_t signature;

  logic tbl_req_q;
  logic tbl_ack_q;
  kl_tbl_req_t tbl_held_q;
  logic [TableAddrWidth-2:0] chain_word;
  logic chain_lane;
  logic [4:0] chain_bit;
  logic chain_write;

  // Start in reset and hold a free configuration and chain
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    cfg    <= cfg;
    chain  <= chain;
  end

  // Drive only the chosen chain, so any signature change comes from it
  assign scan_out = NumChains'(chain_bit_i) << chain;

  always_comb begin
    tbl_req.req   = tbl_req_i;
    tbl_req.write = tbl_write_i;
    tbl_req.addr  = tbl_addr_i;
    tbl_req.wdata = tbl_wdata_i;
    tbl_req.strb  = tbl_strb_i;
  end

  // Find the window bit that blocks the chain in a mask set
  assign chain_lane = (32'(chain) % WordChains) >= LaneWidth;
  assign chain_bit = 5'(32'(chain) % LaneWidth);
  assign chain_word = tbl_addr_i[TableAddrWidth-1:1];
  assign chain_write = tbl_req_i && tbl_write_i && chain_word < (TableAddrWidth - 1)'(2 * MaskSets)
                       && chain_word[0] == (32'(chain) >= WordChains) && tbl_addr_i[0] == chain_lane
                       && tbl_strb_i[chain_bit[4:3]];

  // Keep to a legal configuration, the table protocol, and a chain that every mask set blocks
  always_comb begin
    if (init_q) assume (!rst_ni);
    assume (32'(chain) < NumChains);
    assume (cfg.shift_rate != RateIllegal);
    assume (cfg.se_settle != '0);
    assume (cfg.chain_len != '0);
    assume (cfg.pattern_count != '0);
    assume (cfg.interval_len != '0);
    assume (cfg.reseed_period != '0);
    assume (cfg.seed_count != '0);
    assume (cfg.cc_timeout != '0);
    assume (cfg.mask_ranges != '0 && cfg.mask_ranges <= 5'(MaskRanges));
    if (!rst_ni) begin
      assume (!start_i && !tbl_req_i);
    end else begin
      if (start_i) assume (idle && !tbl_req_i);
      if (tbl_req_i) assume (idle && tbl_addr_i < TableAddrWidth'(2 * MaskRamWords));
      if (tbl_req_q && !tbl_ack_q) assume (tbl_req == tbl_held_q);
      if (tbl_req_q && tbl_ack_q) assume (!tbl_req_i);
      if (chain_write) assume (tbl_wdata_i[chain_bit]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tbl_req_q <= 1'b0;
      tbl_ack_q <= 1'b0;
    end else begin
      tbl_req_q <= tbl_req_i;
      tbl_ack_q <= tbl_rsp.ack;
    end
  end

  always_ff @(posedge clk_i) begin
    tbl_held_q <= tbl_req;
  end

  kl_seq u_seq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .test_en_i      (1'b0),
      .cfg_i          (cfg),
      .start_i        (start_i),
      .go_i           (go_i),
      .abort_i        (abort_i),
      .scan_en_o      (),
      .scan_shift_en_o(),
      .cc_req_o       (),
      .cc_loc_o       (),
      .cc_ack_i       (cc_ack_i),
      .shift_o        (shift),
      .tag_o          (seq_tag),
      .event_o        (seq_event),
      .seed_ready_i   (seed_ready_i),
      .mask_ready_i   (mask_ready),
      .golden_ready_i (golden_ready_i),
      .diag_done_i    (diag_done_i),
      .done_o         (),
      .idle_o         (idle),
      .cc_timeout_o   (),
      .patterns_done_o()
  );

  kl_xmask u_xmask (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .test_en_i (1'b0),
      .cfg_i     (cfg),
      .start_i   (start_i),
      .shift_i   (shift),
      .tag_i     (seq_tag),
      .event_i   (seq_event),
      .scan_out_i(scan_out),
      .ready_o   (mask_ready),
      .masked_o  (masked),
      .tag_o     (masked_tag),
      .tbl_req_i (tbl_req),
      .tbl_rsp_o (tbl_rsp)
  );

  kl_sig u_sig (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .test_en_i(1'b0),
      .start_i (start_i),
      .masked_i(masked),
      .tag_i   (masked_tag),
      .sig_o   (signature)
  );

  // Keep the signature at zero, as it would be without the chain
  MaskedChainSilent_A :
  assert property (@(posedge clk_i) !rst_ni || signature.signature == '0);

endmodule
