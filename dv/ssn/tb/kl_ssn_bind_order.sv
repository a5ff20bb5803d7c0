// Response order checks in the network

bind kl_ssn_node kl_ssn_order_sva #(
    .NodeIndex(NodeIndex)
) u_order_sva (
    .tck_i,
    .rst_ni,
    .ring_i,
    .ring_o,
    .rsp_take,
    .config_write,
    .flush_write,
    .rsp,
    .rsp_d
);
