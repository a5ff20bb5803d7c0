// Slot timing and slot change proof of a host and two nodes

module kl_fv_ssn_slots
  import kl_ssn_pkg::*;
#(
    parameter logic [GroupWidth-1:0] Group1 = 3'd0
) (
    input logic                 tck_i,
    input logic                 rst_ni,
    input logic                 src_valid_i,
    input logic                 src_first_i,
    input logic [WordWidth-1:0] src_data_i
);

  localparam int unsigned NumNodes = 2;
  localparam logic [MaxNodes-1:0][GroupWidth-1:0] NodeGroups = '{1: Group1, default: '0};
  localparam logic [WordIdxWidth-1:0] LastWord = WordIdxWidth'(SlotWords - 1);
  localparam logic [WordIdxWidth-1:0] Outside = WordIdxWidth'(SlotWords);

  logic init_q = 1'b1;
  kl_ssn_word_t [NumNodes:0] ring;
  kl_ssn_header_t [NumNodes:0] header;
  logic [WordIdxWidth-1:0] phase_q;

  // Start in reset, then leave the reset free
  always_ff @(posedge tck_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) assume (!rst_ni);
  end

  kl_fv_ssn_ring #(
      .NumNodes  (NumNodes),
      .NodeGroups(NodeGroups)
  ) u_ring (
      .tck_i      (tck_i),
      .rst_ni     (rst_ni),
      .src_valid_i(src_valid_i),
      .src_first_i(src_first_i),
      .src_data_i (src_data_i),
      .ring_o     (ring)
  );

  for (genvar j = 0; j <= NumNodes; j++) begin : gen_header
    assign header[j] = kl_ssn_header_t'(ring[j].data);
  end

  // Count the cycles since reset modulo six
  always_ff @(posedge tck_i or negedge rst_ni) begin
    if (!rst_ni) phase_q <= '0;
    else phase_q <= phase_q == LastWord ? '0 : phase_q + WordIdxWidth'(1);
  end

  // See a header at every ring register exactly every six cycles
  // The host sends its first header on the first edge after reset, and
  // register j holds it j cycles later.
  for (genvar j = 0; j <= NumNodes; j++) begin : gen_cadence
    SlotStart_A :
    assert property (@(posedge tck_i)
        !rst_ni || ring[j].first == (phase_q == WordIdxWidth'((j + 1) % SlotWords)));
  end

  HostWord_A :
  assert property (@(posedge tck_i)
      !rst_ni || u_ring.u_host.word_q == (phase_q == '0 ? LastWord : phase_q - WordIdxWidth'(1)));

  for (genvar k = 0; k < NumNodes; k++) begin : gen_node
    localparam logic [AddrWidth-1:0] NodeAddr = AddrWidth'(k);
    localparam logic [MaxNodes-1:0] CreditBit = MaxNodes'(1) << k;

    kl_ssn_word_t in_q;
    kl_ssn_header_t header_in;
    kl_ssn_header_t header_in_q;
    kl_ssn_header_t header_out;
    logic [WordIdxWidth-1:0] word_q;
    logic [WordIdxWidth-1:0] word;
    logic in_request;
    logic out_response;
    logic held_response;
    logic own_request;
    logic own_empty;
    logic ready;
    logic fill;
    logic clear;
    logic fill_q;
    logic clear_q;
    logic credit_q;
    kl_ssn_rsp_t rsp_q;
    logic [WordWidth-1:0] rsp_word;

    assign header_in = header[k];
    assign header_in_q = kl_ssn_header_t'(in_q.data);
    assign header_out = header[k+1];
    assign word = ring[k].first ? '0 : word_q == Outside ? Outside : word_q + WordIdxWidth'(1);

    // Work out from the header alone what the node may do with the slot
    // A request to the node is answered with the ready response or turned
    // into a free EMPTY slot. A free EMPTY slot or one reserved for the node
    // takes the ready response. Every other slot passes.
    assign in_request = kl_ssn_is_request(header_in.kind);
    assign out_response = kl_ssn_is_response(header_out.kind);
    assign held_response = kl_ssn_is_response(u_ring.gen_node[k].u_node.rsp_q.kind);
    assign own_request = in_request && header_in.addr == NodeAddr;
    assign own_empty = header_in.kind == KindEmpty
                       && (header_in.addr == AddrHost || header_in.addr == NodeAddr);
    assign ready = u_ring.gen_node[k].u_node.rsp_full_q;
    assign fill = ready && (own_request || own_empty);
    assign clear = !ready && own_request;

    always_ff @(posedge tck_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_q     <= '0;
        word_q   <= Outside;
        fill_q   <= 1'b0;
        clear_q  <= 1'b0;
        credit_q <= 1'b0;
      end else begin
        in_q   <= ring[k];
        word_q <= word;
        if (ring[k].first) begin
          fill_q   <= fill;
          clear_q  <= clear;
          credit_q <= u_ring.gen_node[k].u_node.credits_q != '0;
        end
      end
    end

    // Hold the response that fills the slot
    always_ff @(posedge tck_i) begin
      if (ring[k].first) rsp_q <= u_ring.gen_node[k].u_node.rsp_q;
    end

    always_comb begin
      if (word_q == 3'd1) rsp_word = rsp_q.tag;
      else rsp_word = rsp_q.data[WordWidth*(word_q-3'd2)+:WordWidth];
    end

    // Pass the first bit one cycle on
    FirstPassed_A :
    assert property (@(posedge tck_i) !rst_ni || ring[k+1].first == in_q.first);

    // Never receive the node's own credit bit, and add it alone whenever the
    // node owed a credit as the header passed
    OwnBitClear_A :
    assert property (@(posedge tck_i) !rst_ni || !ring[k].first || !header_in.credit[k]);

    CreditBits_A :
    assert property (@(posedge tck_i)
        !rst_ni || !in_q.first
        || header_out.credit == (header_in_q.credit | (credit_q ? CreditBit : '0)));

    // Change the header kind and address only as worked out above
    HeaderFilled_A :
    assert property (@(posedge tck_i)
        !rst_ni || !in_q.first || !fill_q
        || (header_out.kind == rsp_q.kind && out_response && header_out.addr == NodeAddr));

    HeaderCleared_A :
    assert property (@(posedge tck_i)
        !rst_ni || !in_q.first || !clear_q
        || (header_out.kind == KindEmpty && header_out.addr == AddrHost));

    HeaderPassed_A :
    assert property (@(posedge tck_i)
        !rst_ni || !in_q.first || fill_q || clear_q
        || (header_out.kind == header_in_q.kind && header_out.addr == header_in_q.addr));

    // Give the other five words the response, zeros, or the words that came in
    BodyFilled_A :
    assert property (@(posedge tck_i)
        !rst_ni || in_q.first || !fill_q || ring[k+1].data == rsp_word);

    BodyCleared_A :
    assert property (@(posedge tck_i) !rst_ni || in_q.first || !clear_q || ring[k+1].data == '0);

    BodyPassed_A :
    assert property (@(posedge tck_i)
        !rst_ni || in_q.first || fill_q || clear_q || ring[k+1].data == in_q.data);

    // Strengthen the induction
    // The node counts the words and decides the slot as above, and its
    // response stays in place until the slot has taken its last word.
    NodeWord_A :
    assert property (@(posedge tck_i) !rst_ni || u_ring.gen_node[k].u_node.word_q == word_q);

    WordPhase_A :
    assert property (@(posedge tck_i)
        !rst_ni || word_q == Outside
        || word_q == WordIdxWidth'((32'(phase_q) + 2 * SlotWords - k - 2) % SlotWords));

    ResponseKind_A :
    assert property (@(posedge tck_i) !rst_ni || !ready || held_response);

    OutsideSlot_A :
    assert property (@(posedge tck_i) !rst_ni || word_q != Outside || (!fill_q && !clear_q));

    OneAction_A :
    assert property (@(posedge tck_i) !rst_ni || !(fill_q && clear_q));

    NodeAction_A :
    assert property (@(posedge tck_i)
        !rst_ni || (u_ring.gen_node[k].u_node.respond_q == fill_q
                    && u_ring.gen_node[k].u_node.clear_q == clear_q));

    ResponseHeld_A :
    assert property (@(posedge tck_i)
        !rst_ni || !fill_q || word_q >= LastWord
        || (u_ring.gen_node[k].u_node.rsp_full_q && u_ring.gen_node[k].u_node.rsp_q == rsp_q));

    // Cover every outcome of a slot at the node
    RequestFilled_C :
    cover property (@(posedge tck_i) rst_ni && ring[k].first && own_request && ready);

    RequestCleared_C :
    cover property (@(posedge tck_i) rst_ni && ring[k].first && clear);

    FreeFilled_C :
    cover property (@(posedge tck_i)
        rst_ni && ring[k].first && fill && header_in.kind == KindEmpty
        && header_in.addr == AddrHost);

    ReservedFilled_C :
    cover property (@(posedge tck_i)
        rst_ni && ring[k].first && fill && header_in.kind == KindEmpty
        && header_in.addr == NodeAddr);

    GroupPassed_C :
    cover property (@(posedge tck_i)
        rst_ni && ring[k].first && in_request && header_in.addr >= AddrGroupBase);

    CreditAdded_C :
    cover property (@(posedge tck_i) rst_ni && in_q.first && credit_q && fill_q);
  end

  // Cover a response of node 0 passing node 1
  ResponsePassed_C :
  cover property (@(posedge tck_i)
      rst_ni && ring[1].first && header[1].kind inside {KindResult, KindSignature, KindError}
      && header[1].addr == '0);

endmodule
