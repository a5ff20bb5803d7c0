// Seed credit proof of a host and two nodes

module kl_fv_ssn_credit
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
  localparam int unsigned SumWidth = 4;
  localparam logic [WordIdxWidth-1:0] LastWord = WordIdxWidth'(SlotWords - 1);
  localparam logic [WordIdxWidth-1:0] Outside = WordIdxWidth'(SlotWords);

  typedef logic [SumWidth-1:0] sum_t;

  logic init_q = 1'b1;
  kl_ssn_word_t [NumNodes:0] ring;
  kl_ssn_header_t [NumNodes:0] header;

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

  // Check the slot cadence that the counts below rely on
  // Slot word w leaves the host with word_q at w, so the header sits in
  // ring register j while word_q reads j.
  HostWordInSlot_A :
  assert property (@(posedge tck_i) !rst_ni || u_ring.u_host.word_q <= LastWord);

  for (genvar j = 0; j <= NumNodes; j++) begin : gen_cadence
    HeaderPosition_A :
    assert property (@(posedge tck_i)
        !rst_ni || ring[j].first == (u_ring.u_host.word_q == WordIdxWidth'(j)));
  end

  for (genvar k = 0; k < NumNodes; k++) begin : gen_count
    localparam logic [AddrWidth-1:0] NodeAddr = AddrWidth'(k);
    localparam logic [AddrWidth-1:0] GroupAddr = AddrGroupBase + AddrWidth'(NodeGroups[k]);

    logic seen_q;
    logic [WordIdxWidth-1:0] word_expected;
    logic [SeedCredits-1:0] held;
    logic receiving;
    sum_t in_flight;
    sum_t returning;
    sum_t total;

    // Note when the first header has passed the node's input
    always_ff @(posedge tck_i or negedge rst_ni) begin
      if (!rst_ni) seen_q <= 1'b0;
      else if (ring[k].first) seen_q <= 1'b1;
    end

    assign word_expected = seen_q
        ? WordIdxWidth'((32'(u_ring.u_host.word_q) + SlotWords - k - 1) % SlotWords) : Outside;

    // Count the seeds on their way to the node, from the host's output up
    // to the node's input, and the credit bits on their way back, from the
    // node's output up to the tail
    always_comb begin
      in_flight = '0;
      returning = '0;
      for (int j = 0; j <= k; j++) begin
        if (ring[j].first && header[j].kind == KindSeed
            && (header[j].addr == NodeAddr || header[j].addr == GroupAddr)) begin
          in_flight = in_flight + sum_t'(1);
        end
      end
      for (int j = k + 1; j <= NumNodes; j++) begin
        if (ring[j].first && header[j].credit[k]) returning = returning + sum_t'(1);
      end
    end

    // Count what the node holds: the seed it is taking in, its entries and
    // the credits it has still to return
    for (genvar entry = 0; entry < SeedCredits; entry++) begin : gen_entry
      assign held[entry] = u_ring.gen_node[k].u_node.entry_q[entry] != 1'b0;
    end

    assign receiving = u_ring.gen_node[k].u_node.store_seed_q
                       && u_ring.gen_node[k].u_node.word_q < LastWord;

    assign total = sum_t'(u_ring.u_host.credit_q[k]) + in_flight + sum_t'(receiving)
                   + sum_t'(held[0]) + sum_t'(held[1])
                   + sum_t'(u_ring.gen_node[k].u_node.credits_q) + returning;

    // Keep every credit of the node: the host's count, the seeds on their
    // way, the seeds the node holds, the credits it owes and those on their
    // way back always add up to two
    CreditsKept_A :
    assert property (@(posedge tck_i) !rst_ni || total == sum_t'(SeedCredits));

    // Never store a seed over another
    SeedRoom_A :
    assert property (@(posedge tck_i)
        !rst_ni || !(ring[k].first && header[k].kind == KindSeed
                     && (header[k].addr == NodeAddr || header[k].addr == GroupAddr))
        || !(&held));

    SeedIntoFree_A :
    assert property (@(posedge tck_i)
        !rst_ni || !receiving
        || !held[u_ring.gen_node[k].u_node.fill_entry_q]);

    // Keep both counters within two
    HostCreditMax_A :
    assert property (@(posedge tck_i)
        !rst_ni || u_ring.u_host.credit_q[k] <= CreditWidth'(SeedCredits));

    NodeCreditMax_A :
    assert property (@(posedge tck_i)
        !rst_ni || u_ring.gen_node[k].u_node.credits_q <= CreditWidth'(SeedCredits));

    // Strengthen the induction
    // No header carries the node's credit bit before it passes the node,
    // the node counts the words as the host sends them, the queue fills
    // from its head, and the engine's updated seed is the node's.
    for (genvar j = 0; j <= k; j++) begin : gen_no_bit
      NoBitUpstream_A :
      assert property (@(posedge tck_i) !rst_ni || !ring[j].first || !header[j].credit[k]);
    end

    NodeWord_A :
    assert property (@(posedge tck_i) !rst_ni || u_ring.gen_node[k].u_node.word_q == word_expected);

    QueueOrder_A :
    assert property (@(posedge tck_i)
        !rst_ni || !held[!u_ring.gen_node[k].u_node.head_q]
        || held[u_ring.gen_node[k].u_node.head_q]);

    FillAtTail_A :
    assert property (@(posedge tck_i)
        !rst_ni || !receiving
        || u_ring.gen_node[k].u_node.fill_entry_q
           == (held[u_ring.gen_node[k].u_node.head_q] ^ u_ring.gen_node[k].u_node.head_q));

    UpdatedMirror_A :
    assert property (@(posedge tck_i)
        !rst_ni || u_ring.gen_node[k].updated_q == u_ring.gen_node[k].u_node.updated_q);

    // Cover the seed's way round
    SeedSent_C :
    cover property (@(posedge tck_i) rst_ni && u_ring.u_host.seed_take[k]);

    BufferFull_C :
    cover property (@(posedge tck_i) rst_ni && (&held) && u_ring.u_host.credit_q[k] == '0);

    SeedUpdated_C :
    cover property (@(posedge tck_i) rst_ni && u_ring.gen_node[k].u_node.seed_update);

    SeedTimedOut_C :
    cover property (@(posedge tck_i)
        rst_ni && u_ring.gen_node[k].u_node.seed_free && !u_ring.gen_node[k].u_node.updated_q);

    SeedFlushed_C :
    cover property (@(posedge tck_i)
        rst_ni && u_ring.gen_node[k].u_node.flush_write && u_ring.gen_node[k].u_node.flush_drop);

    CreditAtTail_C :
    cover property (@(posedge tck_i) rst_ni && u_ring.u_host.credit_return[k]);
  end

  // Cover a group seed taken by both nodes
  GroupSeedSent_C :
  cover property (@(posedge tck_i) rst_ni && u_ring.u_host.seed_take == MaxNodes'(2'b11));

endmodule
