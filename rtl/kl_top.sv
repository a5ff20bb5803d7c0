// Konya-LBIST top level

`include "kl_assert.svh"

module kl_top
  import kl_pkg::*;
(
    // Clocks and resets
    input logic clk_i,
    input logic rst_ni,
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
    input  logic [             3:0] pstrb_i,
    input  logic [             2:0] pprot_i,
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

    // Scan
    output logic [NumChains-1:0] scan_in_o,
    input  logic [NumChains-1:0] scan_out_i,
    output logic                 scan_en_o,
    output logic                 scan_shift_en_o,
    output logic                 scan_mode_o,

    // Clock controller
    output logic cc_req_o,
    output logic cc_loc_o,
    input  logic cc_ack_i,

    // Partition
    output logic quiesce_req_o,
    input  logic quiesce_ack_i,
    output logic iso_en_o,
    output logic part_rst_req_o,
    input  logic part_rst_ack_i,
    input  logic part_reset_i,

    // Status
    output logic irq_o,
    output logic bist_done_o,
    output logic bist_fail_o
);

  // Synchronized resets
  logic                                 core_rst_n;
  logic                                 core_arst_n;
  logic                                 core_out_rst_n;
  logic                                 out_open_q;
  logic                                 tck_rst_n;
  logic                                 apb_hold;

  // Outputs sent to 0 at once by a core reset
  logic                                 scan_en;
  logic                                 scan_shift_en;
  logic                                 scan_mode;
  logic                                 cc_req;
  logic                                 cc_loc;
  logic                                 quiesce_req;
  logic                                 iso_en;
  logic                                 part_rst_req;
  logic                                 irq;
  logic                                 bist_done;
  logic                                 bist_fail;

  // Run control
  kl_cfg_t                              cfg;
  logic                                 run_start;
  logic                                 run_abort;
  logic                                 run_end;
  logic                                 part_busy;
  logic                                 part_abort;
  logic                                 scan_ready;
  phase_e                               part_phase;
  logic                                 quiesce_timeout;
  logic                                 reset_timeout;
  logic                                 seq_done;
  logic                                 seq_idle;
  logic                                 cc_timeout;
  logic            [      PatWidth-1:0] patterns_done;

  // Scan datapath
  logic                                 shift;
  kl_tag_t                              seq_tag;
  kl_event_t                            seq_event;
  logic                                 seed_ready;
  logic                                 mask_ready;
  logic                                 golden_ready;
  logic            [     NumChains-1:0] masked;
  kl_tag_t                              masked_tag;
  kl_sig_t                              signature;
  logic                                 diag_done;
  logic                                 diag_fail;
  kl_diag_status_t                      diag_status;

  // Inputs taken on the falling edge
  logic                                 psel;
  logic                                 penable;
  logic                                 pwrite;
  logic            [  ApbAddrWidth-1:0] paddr;
  logic            [  ApbDataWidth-1:0] pwdata;
  logic            [ApbDataWidth/8-1:0] pstrb;
  logic                                 cc_ack;
  logic                                 quiesce_ack;
  logic                                 part_rst_ack;
  logic            [     NumChains-1:0] scan_out;

  // Tables and TAP seeds
  kl_tbl_req_t                          seed_tbl_req;
  kl_tbl_rsp_t                          seed_tbl_rsp;
  kl_tbl_req_t                          mask_tbl_req;
  kl_tbl_rsp_t                          mask_tbl_rsp;
  kl_tbl_req_t                          golden_tbl_req;
  kl_tbl_rsp_t                          golden_tbl_rsp;
  logic                                 seed_push;
  logic            [     PrpgWidth-1:0] seed_push_data;
  logic                                 seed_push_ack;
  logic                                 seed_push_drop;
  logic            [FifoLevelWidth-1:0] fifo_level;

  // Take the core reset on clock edges
  // The table macros sample enable, write enable and address at a rising
  // edge. Flops cleared in mid-cycle would change those pins at different
  // times before the edge and could misdirect a write, so the core logic is
  // reset from a second synchronizer that asserts on an edge as well. It
  // follows the first one, which stretches any pulse of rst_ni until clk_i
  // has run two edges. The outputs that a core reset sends to 0 and the PRPG
  // state use the first one, which asserts at once.
  kl_rst_sync u_core_arst_sync (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .test_en_i(test_en_i),
      .rst_no   (core_arst_n)
  );

  kl_rst_sync #(
      .SyncAssert(1'b1)
  ) u_core_rst_sync (
      .clk_i    (clk_i),
      .rst_ni   (core_arst_n),
      .test_en_i(test_en_i),
      .rst_no   (core_rst_n)
  );

  // Hold the outputs at 0 from the fall of rst_ni until the core has left reset
  // A flop of its own opens them one edge after the core reset releases, so
  // the large core reset net stays out of the output paths.
  always_ff @(posedge clk_i or negedge core_arst_n) begin
    if (!core_arst_n) begin
      out_open_q <= 1'b0;
    end else begin
      out_open_q <= core_rst_n;
    end
  end

  assign core_out_rst_n = core_arst_n && out_open_q;

  kl_rst_sync u_tck_rst_sync (
      .clk_i(tck_i),
      .rst_ni(trst_ni),
      .test_en_i(test_en_i),
      .rst_no(tck_rst_n)
  );

  kl_input_stage u_input_stage (
      .clk_i         (clk_i),
      .rst_ni        (core_rst_n),
      .check_rst_ni  (core_arst_n),
      .test_en_i     (test_en_i),
      .apb_hold_i    (apb_hold),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .paddr_i       (paddr_i),
      .pwdata_i      (pwdata_i),
      .pstrb_i       (pstrb_i),
      .psel_o        (psel),
      .penable_o     (penable),
      .pwrite_o      (pwrite),
      .paddr_o       (paddr),
      .pwdata_o      (pwdata),
      .pstrb_o       (pstrb),
      .cc_ack_i      (cc_ack_i),
      .quiesce_ack_i (quiesce_ack_i),
      .part_rst_ack_i(part_rst_ack_i),
      .cc_ack_o      (cc_ack),
      .quiesce_ack_o (quiesce_ack),
      .part_rst_ack_o(part_rst_ack),
      .scan_out_i    (scan_out_i),
      .scan_out_o    (scan_out)
  );

  kl_regs u_regs (
      .clk_i            (clk_i),
      .rst_ni           (core_rst_n),
      .out_rst_ni       (core_out_rst_n),
      .tck_i            (tck_i),
      .trst_ni          (tck_rst_n),
      .test_en_i        (test_en_i),
      .psel_i           (psel),
      .penable_i        (penable),
      .pwrite_i         (pwrite),
      .paddr_i          (paddr),
      .pwdata_i         (pwdata),
      .pstrb_i          (pstrb),
      .pprot_i          (pprot_i),
      .prdata_o         (prdata_o),
      .pready_o         (pready_o),
      .pslverr_o        (pslverr_o),
      .tdi_i            (tdi_i),
      .tdo_o            (tdo_o),
      .tap_capture_dr_i (tap_capture_dr_i),
      .tap_shift_dr_i   (tap_shift_dr_i),
      .tap_update_dr_i  (tap_update_dr_i),
      .tap_sel_access_i (tap_sel_access_i),
      .tap_sel_seed_i   (tap_sel_seed_i),
      .cfg_o            (cfg),
      .start_o          (run_start),
      .abort_o          (run_abort),
      .part_busy_i      (part_busy),
      .part_phase_i     (part_phase),
      .run_end_i        (run_end),
      .part_abort_i     (part_abort),
      .cc_timeout_i     (cc_timeout),
      .quiesce_timeout_i(quiesce_timeout),
      .reset_timeout_i  (reset_timeout),
      .diag_fail_i      (diag_fail),
      .diag_status_i    (diag_status),
      .patterns_done_i  (patterns_done),
      .seed_tbl_req_o   (seed_tbl_req),
      .seed_tbl_rsp_i   (seed_tbl_rsp),
      .mask_tbl_req_o   (mask_tbl_req),
      .mask_tbl_rsp_i   (mask_tbl_rsp),
      .golden_tbl_req_o (golden_tbl_req),
      .golden_tbl_rsp_i (golden_tbl_rsp),
      .seed_push_o      (seed_push),
      .seed_push_data_o (seed_push_data),
      .seed_push_ack_i  (seed_push_ack),
      .seed_push_drop_i (seed_push_drop),
      .fifo_level_i     (fifo_level),
      .irq_o            (irq),
      .bist_done_o      (bist_done),
      .bist_fail_o      (bist_fail),
      .apb_hold_o       (apb_hold)
  );

  kl_part u_part (
      .clk_i            (clk_i),
      .rst_ni           (core_rst_n),
      .cfg_i            (cfg),
      .start_i          (run_start),
      .abort_i          (run_abort),
      .seq_done_i       (seq_done),
      .seq_idle_i       (seq_idle),
      .quiesce_req_o    (quiesce_req),
      .quiesce_ack_i    (quiesce_ack),
      .iso_en_o         (iso_en),
      .scan_mode_o      (scan_mode),
      .part_rst_req_o   (part_rst_req),
      .part_rst_ack_i   (part_rst_ack),
      .part_reset_i     (part_reset_i),
      .scan_ready_o     (scan_ready),
      .busy_o           (part_busy),
      .run_end_o        (run_end),
      .phase_o          (part_phase),
      .part_abort_o     (part_abort),
      .quiesce_timeout_o(quiesce_timeout),
      .reset_timeout_o  (reset_timeout)
  );

  kl_seq u_seq (
      .clk_i          (clk_i),
      .rst_ni         (core_rst_n),
      .test_en_i      (test_en_i),
      .cfg_i          (cfg),
      .start_i        (run_start),
      .go_i           (scan_ready),
      .abort_i        (run_abort),
      .scan_en_o      (scan_en),
      .scan_shift_en_o(scan_shift_en),
      .cc_req_o       (cc_req),
      .cc_loc_o       (cc_loc),
      .cc_ack_i       (cc_ack),
      .shift_o        (shift),
      .tag_o          (seq_tag),
      .event_o        (seq_event),
      .seed_ready_i   (seed_ready),
      .mask_ready_i   (mask_ready),
      .golden_ready_i (golden_ready),
      .diag_done_i    (diag_done),
      .done_o         (seq_done),
      .idle_o         (seq_idle),
      .cc_timeout_o   (cc_timeout),
      .patterns_done_o(patterns_done)
  );

  kl_prpg u_prpg (
      .clk_i           (clk_i),
      .rst_ni          (core_rst_n),
      .prpg_rst_ni     (core_arst_n),
      .test_en_i       (test_en_i),
      .cfg_i           (cfg),
      .start_i         (run_start),
      .abort_i         (run_abort),
      .run_end_i       (run_end),
      .shift_i         (shift),
      .event_i         (seq_event),
      .seed_ready_o    (seed_ready),
      .scan_in_o       (scan_in_o),
      .tbl_req_i       (seed_tbl_req),
      .tbl_rsp_o       (seed_tbl_rsp),
      .seed_push_i     (seed_push),
      .seed_push_data_i(seed_push_data),
      .seed_push_ack_o (seed_push_ack),
      .seed_push_drop_o(seed_push_drop),
      .fifo_level_o    (fifo_level)
  );

  kl_xmask u_xmask (
      .clk_i     (clk_i),
      .rst_ni    (core_rst_n),
      .test_en_i (test_en_i),
      .cfg_i     (cfg),
      .start_i   (run_start),
      .shift_i   (shift),
      .tag_i     (seq_tag),
      .event_i   (seq_event),
      .scan_out_i(scan_out),
      .ready_o   (mask_ready),
      .masked_o  (masked),
      .tag_o     (masked_tag),
      .tbl_req_i (mask_tbl_req),
      .tbl_rsp_o (mask_tbl_rsp)
  );

  kl_sig u_sig (
      .clk_i   (clk_i),
      .rst_ni  (core_rst_n),
      .test_en_i(test_en_i),
      .start_i (run_start),
      .masked_i(masked),
      .tag_i   (masked_tag),
      .sig_o   (signature)
  );

  kl_diag u_diag (
      .clk_i    (clk_i),
      .rst_ni   (core_rst_n),
      .test_en_i(test_en_i),
      .cfg_i    (cfg),
      .start_i  (run_start),
      .abort_i  (run_abort),
      .run_end_i(run_end),
      .sig_i    (signature),
      .ready_o  (golden_ready),
      .done_o   (diag_done),
      .fail_o   (diag_fail),
      .status_o (diag_status),
      .tbl_req_i(golden_tbl_req),
      .tbl_rsp_o(golden_tbl_rsp)
  );

  // Send the outputs to 0 at once at a core reset
  assign scan_en_o       = scan_en && core_out_rst_n;
  assign scan_shift_en_o = scan_shift_en && core_out_rst_n;
  assign scan_mode_o     = scan_mode && core_out_rst_n;
  assign cc_req_o        = cc_req && core_out_rst_n;
  assign cc_loc_o        = cc_loc && core_out_rst_n;
  assign quiesce_req_o   = quiesce_req && core_out_rst_n;
  assign iso_en_o        = iso_en && core_out_rst_n;
  assign part_rst_req_o  = part_rst_req && core_out_rst_n;
  assign irq_o           = irq && core_out_rst_n;
  assign bist_done_o     = bist_done && core_out_rst_n;
  assign bist_fail_o     = bist_fail && core_out_rst_n;

  // Chain outputs must settle before the falling edge of a shift cycle
  `KL_ASSERT(ChainsSettled_A, scan_shift_en_o |-> scan_out == scan_out_i, clk_i, core_rst_n)

endmodule
