// Ring property binds of the streaming-scan network

bind kl_ssn_node kl_ssn_node_ring_sva #(
    .NodeIndex(NodeIndex),
    .NodeGroup(NodeGroup)
) u_ring_sva (
    .tck_i       (tck_i),
    .rst_ni      (rst_ni),
    .ring_i      (ring_i),
    .ring_o      (ring_o),
    .rsp_full_i  (rsp_full_q),
    .rsp_i       (rsp_q),
    .credits_i   (credits_q),
    .held_i      (entry_q),
    .fill_entry_i(fill_entry_q),
    .store_seed_i(store_seed_q),
    .word_i      (word_q)
);

bind kl_ssn_host kl_ssn_host_ring_sva #(
    .NumNodes(NumNodes)
) u_ring_sva (
    .tck_i       (tck_i),
    .rst_ni      (rst_ni),
    .out_first_i (ring_o.first),
    .tail_first_i(ring_i.first),
    .credit_i    (credit_q[NumNodes-1:0])
);

// The credit count spans the host and every node, so it is bound into the
// top and reaches the eight nodes by name
bind kl_ssn_top kl_ssn_credit_sva #(
    .NumNodes  (NumNodes),
    .NodeGroups(RefNodeGroups)
) u_credit_sva (
    .tck_i(tck_i),
    .rst_ni(rst_n),
    .ring_i(ring),
    .host_credit_i(u_host.credit_q[NumNodes-1:0]),
    .credits_i({
      gen_node[7].u_node.credits_q,
      gen_node[6].u_node.credits_q,
      gen_node[5].u_node.credits_q,
      gen_node[4].u_node.credits_q,
      gen_node[3].u_node.credits_q,
      gen_node[2].u_node.credits_q,
      gen_node[1].u_node.credits_q,
      gen_node[0].u_node.credits_q
    }),
    .held_i({
      gen_node[7].u_node.entry_q,
      gen_node[6].u_node.entry_q,
      gen_node[5].u_node.entry_q,
      gen_node[4].u_node.entry_q,
      gen_node[3].u_node.entry_q,
      gen_node[2].u_node.entry_q,
      gen_node[1].u_node.entry_q,
      gen_node[0].u_node.entry_q
    }),
    .store_seed_i({
      gen_node[7].u_node.store_seed_q,
      gen_node[6].u_node.store_seed_q,
      gen_node[5].u_node.store_seed_q,
      gen_node[4].u_node.store_seed_q,
      gen_node[3].u_node.store_seed_q,
      gen_node[2].u_node.store_seed_q,
      gen_node[1].u_node.store_seed_q,
      gen_node[0].u_node.store_seed_q
    }),
    .word_i({
      gen_node[7].u_node.word_q,
      gen_node[6].u_node.word_q,
      gen_node[5].u_node.word_q,
      gen_node[4].u_node.word_q,
      gen_node[3].u_node.word_q,
      gen_node[2].u_node.word_q,
      gen_node[1].u_node.word_q,
      gen_node[0].u_node.word_q
    })
);
