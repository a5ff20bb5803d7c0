// Node response order proof

module kl_fv_ssn_order
  import kl_ssn_pkg::*;
#(
    parameter int unsigned NodeIndex = 1,
    parameter logic [GroupWidth-1:0] NodeGroup = 0
) (
    input logic             tck_i,
    input logic             rst_ni,
    input logic             ssn_en_i,
    input kl_ssn_word_t     ring_i,
    input kl_ssn_tdr_port_t chip_i,
    input logic             inst_tdo_i
);

  localparam logic [AddrWidth-1:0] NodeAddr = AddrWidth'(NodeIndex);
  localparam logic [2:0] LastWord = 3'd5;

  logic           init_q = 1'b1;
  logic           rst_n;
  logic           tdr_rst_sync_n;
  kl_ssn_word_t   ring_o;
  kl_ssn_header_t header_in;
  kl_ssn_header_t header_out;

  // Start in reset
  always_ff @(posedge tck_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_ni);
  end

  // Make the resets as kl_ssn_top does, with test_en_i low
  kl_rst_sync u_rst_sync (
      .clk_i    (tck_i),
      .rst_ni   (rst_ni),
      .test_en_i(1'b0),
      .rst_no   (rst_n)
  );

  kl_sync #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_tdr_rst_sync (
      .clk_i (tck_i),
      .rst_ni(1'b1),
      .d_i   (rst_ni),
      .q_o   (tdr_rst_sync_n)
  );

  kl_ssn_node #(
      .NodeIndex(NodeIndex),
      .NodeGroup(NodeGroup)
  ) dut (
      .tck_i     (tck_i),
      .rst_ni    (rst_n),
      .tdr_rst_ni(tdr_rst_sync_n),
      .ssn_en_i  (ssn_en_i),
      .ring_i    (ring_i),
      .ring_o    (ring_o),
      .chip_i    (chip_i),
      .inst_o    (),
      .inst_tdo_i(inst_tdo_i)
  );

  assign header_in  = kl_ssn_header_t'(ring_i.data);
  assign header_out = kl_ssn_header_t'(ring_o.data);

  // Ring input: a header every six words once the first has come, and no
  // response from this node's address, which only this node makes
  logic       started_q = 1'b0;
  logic [2:0] in_word_q;

  always_ff @(posedge tck_i) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else if (ring_i.first) begin
      started_q <= 1'b1;
      in_word_q <= 3'd1;
    end else if (started_q) begin
      in_word_q <= in_word_q == LastWord ? 3'd0 : in_word_q + 3'd1;
    end
  end

  always_comb begin
    if (started_q) assume (ring_i.first == (in_word_q == 3'd0));
    if (ring_i.first && kl_ssn_is_response(header_in.kind)) assume (header_in.addr != NodeAddr);
  end

  // Follow every response the node takes into its response register
  // The engine's ERROR leaves labelled with the node's index.
  logic                 take;
  kl_ssn_rsp_t          taken;
  logic                 held_q = 1'b0;
  kl_ssn_rsp_t          expect_q;
  logic                 out_q = 1'b0;
  logic [          2:0] out_word_q;
  logic                 must_q = 1'b0;
  logic [          1:0] taken_count_q;
  logic [          1:0] sent_count_q;
  logic                 ours;
  logic                 free_now;
  logic                 offered;
  logic [          1:0] data_idx;
  logic [WordWidth-1:0] expect_word;
  logic [ MaxNodes-1:0] credit_in_q;

  assign take = dut.rsp_take || dut.config_write || dut.flush_write;

  always_comb begin
    taken = dut.rsp_d;
    if (dut.rsp_take) begin
      taken = dut.rsp;
      if (dut.rsp.kind == KindError) taken.tag[AddrWidth-1:0] = NodeAddr;
    end
  end

  assign ours = ring_o.first && kl_ssn_is_response(header_out.kind) && header_out.addr == NodeAddr;
  assign free_now = !held_q || (out_q && out_word_q == LastWord);
  assign offered = ring_i.first && (header_in.addr == NodeAddr ? header_in.kind == KindEmpty
                   || kl_ssn_is_request(header_in.kind) : header_in.kind == KindEmpty
                   && header_in.addr == AddrHost);
  assign data_idx = 2'(out_word_q - 3'd2);
  assign expect_word = out_word_q == 3'd1 ? expect_q.tag :
      expect_q.data[WordWidth*data_idx+:WordWidth];

  always_ff @(posedge tck_i) begin
    credit_in_q <= header_in.credit;
    if (init_q || !rst_n) begin
      held_q        <= 1'b0;
      out_q         <= 1'b0;
      must_q        <= 1'b0;
      taken_count_q <= '0;
      sent_count_q  <= '0;
    end else begin
      must_q <= held_q && !out_q && offered;
      if (out_q) begin
        out_word_q <= out_word_q + 3'd1;
        if (out_word_q == LastWord) begin
          out_q  <= 1'b0;
          held_q <= 1'b0;
        end
      end
      if (ours) begin
        out_q        <= 1'b1;
        out_word_q   <= 3'd1;
        sent_count_q <= sent_count_q + 1'b1;
      end
      if (take) begin
        held_q        <= 1'b1;
        expect_q      <= taken;
        taken_count_q <= taken_count_q + 1'b1;
      end
    end
  end

  // Check the order
  always_comb begin
    if (!init_q && rst_n) begin
      // Take a response only once the last one has left, so none is lost
      if (take) assert (free_now);

      // Send each response once, in a whole slot, in the order taken
      if (ours) begin
        assert (held_q && !out_q);
        assert (sent_count_q + 1'b1 == taken_count_q);
        assert (header_out.kind == expect_q.kind);
        assert ((header_out.credit & ~(MaxNodes'(1) << NodeIndex))
                == (credit_in_q & ~(MaxNodes'(1) << NodeIndex)));
      end
      if (out_q) begin
        assert (!ring_o.first);
        assert (ring_o.data == expect_word);
      end

      // Fill the first slot that the node may use
      if (must_q) assert (ours);
    end
  end

  // Tie the follower to the node
  always_comb begin
    if (!init_q && rst_n) begin
      assert (!u_rst_sync.sync_q || u_rst_sync.meta_q);
      if (started_q) assert (dut.word_q == (in_word_q == 3'd0 ? LastWord : in_word_q - 3'd1));
      if (!started_q) assert (dut.word_q == 3'd6);
      if (dut.rsp_full_q) assert (kl_ssn_is_response(dut.rsp_q.kind));
      assert (held_q == (dut.rsp_full_q || (out_q && out_word_q == LastWord)));
      if (dut.rsp_full_q) assert (expect_q == dut.rsp_q);
      if (out_q && out_word_q != LastWord) begin
        assert (dut.respond_q && started_q && dut.word_q == out_word_q && dut.rsp_full_q);
      end
      if (dut.respond_q && dut.word_q < LastWord) assert (out_q || ours);
      if (ours) assert (dut.respond_q && dut.rsp_full_q && dut.word_q == 3'd0);
      assert (sent_count_q + 2'(held_q && !out_q) == taken_count_q);
    end
  end

  // Reach a response of each source, a slot filled at once and a take as
  // the last word leaves
  logic engine_q = 1'b0;

  always_ff @(posedge tck_i) begin
    if (take) engine_q <= dut.rsp_take;
  end

  always_comb begin
    if (!init_q && rst_n) begin
      cover (ours && engine_q);
      cover (ours && !engine_q);
      cover (must_q);
      cover (take && out_q && out_word_q == LastWord);
    end
  end

endmodule
