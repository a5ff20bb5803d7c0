// Register port and TAP data registers

`include "kl_assert.svh"

module kl_regs
  import kl_pkg::*;
  import kl_regs_pkg::*;
(
    // Clocks and resets
    input logic clk_i,
    input logic rst_ni,
    input logic out_rst_ni,
    input logic tck_i,
    input logic trst_ni,

    // Test
    input logic test_en_i,

    // APB4
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [ApbAddrWidth-1:0] paddr_i,
    input  logic [ApbDataWidth-1:0] pwdata_i,
    input  logic [   StrbWidth-1:0] pstrb_i,
    // Protection is not checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [             2:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [ApbDataWidth-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,

    // TAP data registers
    input  logic tdi_i,
    output logic tdo_o,
    input  logic tap_capture_dr_i,
    input  logic tap_shift_dr_i,
    input  logic tap_update_dr_i,
    input  logic tap_sel_access_i,
    input  logic tap_sel_seed_i,

    // Run control
    output kl_cfg_t                        cfg_o,
    output logic                           start_o,
    output logic                           abort_o,
    input  logic                           part_busy_i,
    input  phase_e                         part_phase_i,
    input  logic                           run_end_i,
    input  logic                           part_abort_i,
    input  logic                           cc_timeout_i,
    input  logic                           quiesce_timeout_i,
    input  logic                           reset_timeout_i,
    input  logic                           diag_fail_i,
    input  kl_diag_status_t                diag_status_i,
    input  logic            [PatWidth-1:0] patterns_done_i,

    // Table windows
    output kl_tbl_req_t seed_tbl_req_o,
    input  kl_tbl_rsp_t seed_tbl_rsp_i,
    output kl_tbl_req_t mask_tbl_req_o,
    input  kl_tbl_rsp_t mask_tbl_rsp_i,
    output kl_tbl_req_t golden_tbl_req_o,
    input  kl_tbl_rsp_t golden_tbl_rsp_i,

    // TAP seeds
    output logic                      seed_push_o,
    output logic [     PrpgWidth-1:0] seed_push_data_o,
    input  logic                      seed_push_ack_i,
    input  logic                      seed_push_drop_i,
    input  logic [FifoLevelWidth-1:0] fifo_level_i,

    // Status
    output logic irq_o,
    output logic bist_done_o,
    output logic bist_fail_o,

    output logic apb_hold_o
);

  // APB side
  logic                              apb_req;
  kl_access_t                        apb_access;
  logic                              apb_done;

  // Table windows
  logic         [    TableCount-1:0] tbl_req;
  logic         [TableAddrWidth-1:0] tbl_addr;

  // TAP side, core domain
  logic                              tap_req;
  kl_access_t                        tap_access;
  logic                              tap_done;

  // Arbitrated access
  logic                              access_valid;
  kl_access_t                        access;
  logic                              access_tap;
  logic                              access_done;
  logic                              access_error;
  logic         [  ApbDataWidth-1:0] access_rdata;

  // Crossing, bundled data held by the sending side
  logic                              cmd_req;
  kl_tap_cmd_t                       cmd;
  logic                              cmd_ack;
  kl_cmd_rsp_t                       cmd_rsp;
  logic                              seed_req;
  logic                              seed_ack;
  kl_seed_rsp_t                      seed_rsp;
  logic                              mirror_req;
  kl_mirror_t                        mirror;
  logic                              mirror_ack;
  logic                              mirror_drop;
  logic                              core_notice;
  logic                              core_echo;
  logic                              tck_notice;
  logic                              tck_echo;

  // TAP bookkeeping
  logic                              tap_seed_accept;
  logic                              tap_seed_drop;
  logic                              tap_overrun;
  logic         [ TapCountWidth-1:0] tap_cmd_count;
  logic         [SeedCountWidth-1:0] tap_seed_count;

  // Present both requesters to the arbiter
  // Both hold their access until it is answered, so the table windows are
  // driven straight from the arbitrated access.
  assign apb_access.write = pwrite_i;
  assign apb_access.addr  = paddr_i;
  assign apb_access.wdata = pwdata_i;
  assign apb_access.strb  = pwrite_i ? pstrb_i : '0;
  assign tap_access.write = cmd.write;
  assign tap_access.addr  = cmd.addr;
  assign tap_access.wdata = cmd.wdata;
  assign tap_access.strb  = '1;

  kl_regs_apb u_apb (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .out_rst_ni(out_rst_ni),
      .psel_i    (psel_i),
      .penable_i (penable_i),
      .pwrite_i  (pwrite_i),
      .paddr_i   (paddr_i),
      .prdata_o  (prdata_o),
      .pready_o  (pready_o),
      .pslverr_o (pslverr_o),
      .req_o     (apb_req),
      .done_i    (apb_done),
      .error_i   (access_error),
      .rdata_i   (access_rdata)
  );

  kl_arbiter u_arbiter (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .check_rst_ni(out_rst_ni),
      .apb_req_i   (apb_req),
      .apb_access_i(apb_access),
      .apb_done_o  (apb_done),
      .tap_req_i   (tap_req),
      .tap_access_i(tap_access),
      .tap_done_o  (tap_done),
      .valid_o     (access_valid),
      .access_o    (access),
      .tap_o       (access_tap),
      .apb_hold_o  (apb_hold_o),
      .done_i      (access_done)
  );

  kl_regs_file u_file (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .test_en_i        (test_en_i),
      .valid_i          (access_valid),
      .access_i         (access),
      .tap_i            (access_tap),
      .done_o           (access_done),
      .error_o          (access_error),
      .rdata_o          (access_rdata),
      .cfg_o            (cfg_o),
      .start_o          (start_o),
      .abort_o          (abort_o),
      .part_busy_i      (part_busy_i),
      .part_phase_i     (part_phase_i),
      .run_end_i        (run_end_i),
      .part_abort_i     (part_abort_i),
      .cc_timeout_i     (cc_timeout_i),
      .quiesce_timeout_i(quiesce_timeout_i),
      .reset_timeout_i  (reset_timeout_i),
      .diag_fail_i      (diag_fail_i),
      .diag_status_i    (diag_status_i),
      .patterns_done_i  (patterns_done_i),
      .tbl_req_o        (tbl_req),
      .tbl_addr_o       (tbl_addr),
      .seed_tbl_rsp_i   (seed_tbl_rsp_i),
      .mask_tbl_rsp_i   (mask_tbl_rsp_i),
      .golden_tbl_rsp_i (golden_tbl_rsp_i),
      .fifo_level_i     (fifo_level_i),
      .tap_seed_accept_i(tap_seed_accept),
      .tap_seed_drop_i  (tap_seed_drop),
      .tap_overrun_i    (tap_overrun),
      .tap_cmd_count_o  (tap_cmd_count),
      .tap_seed_count_o (tap_seed_count),
      .irq_o            (irq_o),
      .bist_done_o      (bist_done_o),
      .bist_fail_o      (bist_fail_o)
  );

  // Drive the table windows
  always_comb begin
    golden_tbl_req_o.req   = tbl_req[TableGolden];
    golden_tbl_req_o.write = access.write;
    golden_tbl_req_o.addr  = tbl_addr;
    golden_tbl_req_o.wdata = access.wdata;
    golden_tbl_req_o.strb  = access.strb;
    seed_tbl_req_o         = golden_tbl_req_o;
    seed_tbl_req_o.req     = tbl_req[TableSeed];
    mask_tbl_req_o         = golden_tbl_req_o;
    mask_tbl_req_o.req     = tbl_req[TableMask];
  end

  kl_cmd_cdc u_cmd_cdc (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .test_en_i        (test_en_i),
      .cmd_req_i        (cmd_req),
      .cmd_i            (cmd),
      .cmd_ack_o        (cmd_ack),
      .cmd_rsp_o        (cmd_rsp),
      .seed_req_i       (seed_req),
      .seed_i           (seed_push_data_o),
      .seed_ack_o       (seed_ack),
      .seed_rsp_o       (seed_rsp),
      .mirror_req_o     (mirror_req),
      .mirror_o         (mirror),
      .mirror_ack_i     (mirror_ack),
      .mirror_drop_i    (mirror_drop),
      .core_notice_o    (core_notice),
      .core_echo_i      (core_echo),
      .tck_notice_i     (tck_notice),
      .tck_echo_o       (tck_echo),
      .tap_req_o        (tap_req),
      .tap_done_i       (tap_done),
      .tap_error_i      (access_error),
      .tap_rdata_i      (access_rdata),
      .seed_push_o      (seed_push_o),
      .seed_push_ack_i  (seed_push_ack_i),
      .seed_push_drop_i (seed_push_drop_i),
      .fifo_level_i     (fifo_level_i),
      .cmd_count_i      (tap_cmd_count),
      .seed_count_i     (tap_seed_count),
      .tap_seed_accept_o(tap_seed_accept),
      .tap_seed_drop_o  (tap_seed_drop),
      .tap_overrun_o    (tap_overrun)
  );

  kl_tdr u_tdr (
      .tck_i           (tck_i),
      .trst_ni         (trst_ni),
      .test_en_i       (test_en_i),
      .tdi_i           (tdi_i),
      .tdo_o           (tdo_o),
      .tap_capture_dr_i(tap_capture_dr_i),
      .tap_shift_dr_i  (tap_shift_dr_i),
      .tap_update_dr_i (tap_update_dr_i),
      .tap_sel_access_i(tap_sel_access_i),
      .tap_sel_seed_i  (tap_sel_seed_i),
      .cmd_req_o       (cmd_req),
      .cmd_o           (cmd),
      .cmd_ack_i       (cmd_ack),
      .cmd_rsp_i       (cmd_rsp),
      .seed_req_o      (seed_req),
      .seed_o          (seed_push_data_o),
      .seed_ack_i      (seed_ack),
      .seed_rsp_i      (seed_rsp),
      .mirror_req_i    (mirror_req),
      .mirror_i        (mirror),
      .mirror_ack_o    (mirror_ack),
      .mirror_drop_o   (mirror_drop),
      .core_notice_i   (core_notice),
      .core_echo_o     (core_echo),
      .tck_notice_o    (tck_notice),
      .tck_echo_i      (tck_echo)
  );

endmodule
