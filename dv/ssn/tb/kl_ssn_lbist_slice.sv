// LBIST instance with its chains and handshake models

module kl_ssn_lbist_slice
  import kl_pkg::*;
#(
    parameter int unsigned MaxChainLen = 16
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        tck_i,
    input  logic        trst_ni,
    input  logic        tdi_i,
    output logic        tdo_o,
    input  logic        tap_capture_dr_i,
    input  logic        tap_shift_dr_i,
    input  logic        tap_update_dr_i,
    input  logic        tap_sel_access_i,
    input  logic        tap_sel_seed_i,
    input  int unsigned chain_len_i,
    output logic        scan_mode_o,
    output logic        irq_o,
    output logic        bist_done_o,
    output logic        bist_fail_o,
    output int unsigned error_count_o
);

  // Scan
  logic [NumChains-1:0] scan_in;
  logic [NumChains-1:0] scan_out;
  logic                 scan_en;
  logic                 scan_shift_en;

  // Clock controller and partition
  logic                 cc_req;
  logic                 cc_loc;
  logic                 cc_ack;
  logic                 capture;
  logic                 quiesce_req;
  logic                 quiesce_ack;
  logic                 iso_en;
  logic                 part_rst_req;
  logic                 part_rst_ack;
  logic                 part_reset;

  // APB, idle
  logic [ApbDataWidth-1:0] prdata;
  logic                    pready;
  logic                    pslverr;

  kl_top u_lbist (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tck_i           (tck_i),
      .trst_ni         (trst_ni),
      .test_en_i       (1'b0),
      .psel_i          (1'b0),
      .penable_i       (1'b0),
      .pwrite_i        (1'b0),
      .paddr_i         ('0),
      .pwdata_i        ('0),
      .pstrb_i         ('0),
      .pprot_i         ('0),
      .prdata_o        (prdata),
      .pready_o        (pready),
      .pslverr_o       (pslverr),
      .tdi_i           (tdi_i),
      .tdo_o           (tdo_o),
      .tap_capture_dr_i(tap_capture_dr_i),
      .tap_shift_dr_i  (tap_shift_dr_i),
      .tap_update_dr_i (tap_update_dr_i),
      .tap_sel_access_i(tap_sel_access_i),
      .tap_sel_seed_i  (tap_sel_seed_i),
      .scan_in_o       (scan_in),
      .scan_out_i      (scan_out),
      .scan_en_o       (scan_en),
      .scan_shift_en_o (scan_shift_en),
      .scan_mode_o     (scan_mode_o),
      .cc_req_o        (cc_req),
      .cc_loc_o        (cc_loc),
      .cc_ack_i        (cc_ack),
      .quiesce_req_o   (quiesce_req),
      .quiesce_ack_i   (quiesce_ack),
      .iso_en_o        (iso_en),
      .part_rst_req_o  (part_rst_req),
      .part_rst_ack_i  (part_rst_ack),
      .part_reset_i    (part_reset),
      .irq_o           (irq_o),
      .bist_done_o     (bist_done_o),
      .bist_fail_o     (bist_fail_o)
  );

  kl_cc_bfm u_cc (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cc_req_i       (cc_req),
      .cc_loc_i       (cc_loc),
      .cc_ack_o       (cc_ack),
      .capture_o      (capture),
      .scan_en_i      (scan_en),
      .scan_shift_en_i(scan_shift_en),
      .scan_mode_i    (scan_mode_o)
  );

  kl_part_bfm u_part (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .quiesce_req_i  (quiesce_req),
      .quiesce_ack_o  (quiesce_ack),
      .iso_en_i       (iso_en),
      .scan_mode_i    (scan_mode_o),
      .part_rst_req_i (part_rst_req),
      .part_rst_ack_o (part_rst_ack),
      .part_reset_o   (part_reset),
      .scan_en_i      (scan_en),
      .scan_shift_en_i(scan_shift_en),
      .cc_req_i       (cc_req),
      .cc_loc_i       (cc_loc),
      .capture_i      (capture)
  );

  kl_ring_chains #(
      .NumChains(NumChains),
      .MaxLen   (MaxChainLen)
  ) u_chains (
      .clk_i      (clk_i),
      .shift_i    (scan_shift_en),
      .scan_mode_i(scan_mode_o),
      .scan_in_i  (scan_in),
      .scan_out_o (scan_out)
  );

  // Follow the chain length of the run, which must match CHAIN_LEN
  initial begin
    forever begin
      u_chains.set_length(chain_len_i);
      u_cc.chain_len = chain_len_i;
      @(chain_len_i);
    end
  end

  assign error_count_o = u_cc.error_count + u_part.error_count;

endmodule
