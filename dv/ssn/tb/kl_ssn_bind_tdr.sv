// TDR engine checks

bind kl_ssn_tdr kl_ssn_tdr_sva u_tdr_sva (
    .tck_i,
    .rst_ni,
    .job_valid_i,
    .job_i,
    .hold_i,
    .idle_o,
    .seed_update_o,
    .seed_free_o,
    .cmd_start_o,
    .rsp_valid_o,
    .rsp_o,
    .rsp_ready_i,
    .gap_i,
    .chip_i,
    .inst_o,
    .inst_tdo_i,
    .own_q,
    .port_q,
    .decide,
    .give_up,
    .old_q
);
