// Konya-LBIST top-level testbench

module kl_tb;
  import kl_pkg::*;
  import kl_model_pkg::*;

  // Clocks and resets
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic trst_n = 1'b1;
  logic tck;

  // Test enable, low except in the test_enable test
  logic test_en = 1'b0;

  // Clock pause, which holds clk low and skips rising edges on the same grid
  bit clk_stop = 1'b0;

  always begin
    #1176ps clk = !clk_stop;
    #1177ps clk = 1'b0;
  end

  // APB
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [ApbAddrWidth-1:0] paddr;
  logic [ApbDataWidth-1:0] pwdata;
  logic [             3:0] pstrb;
  logic [             2:0] pprot;
  logic [ApbDataWidth-1:0] prdata;
  logic                    pready;
  logic                    pslverr;

  // TAP
  logic                    tdi;
  logic                    tdo;
  logic                    tap_capture_dr;
  logic                    tap_shift_dr;
  logic                    tap_update_dr;
  logic                    tap_sel_access;
  logic                    tap_sel_seed;

  // Scan
  logic [   NumChains-1:0] scan_in;
  logic [   NumChains-1:0] scan_out;
  logic [   NumChains-1:0] ring_out;
  logic [   NumChains-1:0] sample_out;
  logic                    scan_en;
  logic                    scan_shift_en;
  logic                    scan_mode;

  // Clock controller and partition
  logic                    cc_req;
  logic                    cc_loc;
  logic                    cc_ack;
  logic                    capture;
  logic                    quiesce_req;
  logic                    quiesce_ack;
  logic                    iso_en;
  logic                    part_rst_req;
  logic                    part_rst_ack;
  logic                    part_reset;

  // Status
  logic                    irq;
  logic                    bist_done;
  logic                    bist_fail;

  // Chain selection
  bit                      use_sample = 1'b0;
  assign scan_out = use_sample ? sample_out : ring_out;

  kl_top u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .tck_i           (tck),
      .trst_ni         (trst_n),
      .test_en_i       (test_en),
      .psel_i          (psel),
      .penable_i       (penable),
      .pwrite_i        (pwrite),
      .paddr_i         (paddr),
      .pwdata_i        (pwdata),
      .pstrb_i         (pstrb),
      .pprot_i         (pprot),
      .prdata_o        (prdata),
      .pready_o        (pready),
      .pslverr_o       (pslverr),
      .tdi_i           (tdi),
      .tdo_o           (tdo),
      .tap_capture_dr_i(tap_capture_dr),
      .tap_shift_dr_i  (tap_shift_dr),
      .tap_update_dr_i (tap_update_dr),
      .tap_sel_access_i(tap_sel_access),
      .tap_sel_seed_i  (tap_sel_seed),
      .scan_in_o       (scan_in),
      .scan_out_i      (scan_out),
      .scan_en_o       (scan_en),
      .scan_shift_en_o (scan_shift_en),
      .scan_mode_o     (scan_mode),
      .cc_req_o        (cc_req),
      .cc_loc_o        (cc_loc),
      .cc_ack_i        (cc_ack),
      .quiesce_req_o   (quiesce_req),
      .quiesce_ack_i   (quiesce_ack),
      .iso_en_o        (iso_en),
      .part_rst_req_o  (part_rst_req),
      .part_rst_ack_i  (part_rst_ack),
      .part_reset_i    (part_reset),
      .irq_o           (irq),
      .bist_done_o     (bist_done),
      .bist_fail_o     (bist_fail)
  );

  kl_apb_bfm u_apb (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .paddr_o  (paddr),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pprot_o  (pprot),
      .prdata_i (prdata),
      .pready_i (pready),
      .pslverr_i(pslverr)
  );

  kl_tap_bfm u_tap (
      .tck_o       (tck),
      .trst_ni     (trst_n),
      .tdi_o       (tdi),
      .tdo_i       (tdo),
      .capture_dr_o(tap_capture_dr),
      .shift_dr_o  (tap_shift_dr),
      .update_dr_o (tap_update_dr),
      .sel_access_o(tap_sel_access),
      .sel_seed_o  (tap_sel_seed)
  );

  kl_cc_bfm u_cc (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cc_req_i       (cc_req),
      .cc_loc_i       (cc_loc),
      .cc_ack_o       (cc_ack),
      .capture_o      (capture),
      .scan_en_i      (scan_en),
      .scan_shift_en_i(scan_shift_en),
      .scan_mode_i    (scan_mode)
  );

  kl_part_bfm u_part (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .quiesce_req_i  (quiesce_req),
      .quiesce_ack_o  (quiesce_ack),
      .iso_en_i       (iso_en),
      .scan_mode_i    (scan_mode),
      .part_rst_req_i (part_rst_req),
      .part_rst_ack_o (part_rst_ack),
      .part_reset_o   (part_reset),
      .scan_en_i      (scan_en),
      .scan_shift_en_i(scan_shift_en),
      .cc_req_i       (cc_req),
      .cc_loc_i       (cc_loc),
      .capture_i      (capture)
  );

  kl_ring_chains u_ring (
      .clk_i      (clk),
      .shift_i    (scan_shift_en),
      .scan_mode_i(scan_mode),
      .scan_in_i  (scan_in),
      .scan_out_o (ring_out)
  );

  // Hold the sample circuit while the ring chains are in use, because its
  // 3,200 flops and their logic would otherwise be evaluated on every shift
  kl_sample_circuit u_sample (
      .clk_i     (clk),
      .shift_i   (scan_shift_en && use_sample),
      .capture_i (capture && use_sample),
      .scan_in_i (scan_in),
      .scan_out_o(sample_out)
  );

  // Watch every clock gate and the cover points
  // Both look inside the RTL, so a gate-level build leaves them out.
`ifndef KL_GATE_LEVEL
  bind kl_clock_gate kl_gate_probe u_gate_probe (
      .clk_i    (clk_i),
      .test_en_i(test_en_i),
      .clk_o    (clk_o)
  );
  kl_cover u_cover ();
`endif

  kl_scoreboard u_sb (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .scan_in_i      (scan_in),
      .scan_out_i     (scan_out),
      .scan_en_i      (scan_en),
      .scan_shift_en_i(scan_shift_en),
      .scan_mode_i    (scan_mode)
  );

  kl_response_check u_response (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .scan_out_i     (scan_out),
      .scan_shift_en_i(scan_shift_en),
      .scan_mode_i    (scan_mode)
  );

  // Watch the write pins of the three table macros
  // The watches and the test that reads them look inside the RTL, so a
  // gate-level build leaves them out.
`ifndef KL_GATE_LEVEL
  kl_macro_watch #(
      .Name     ("seed"),
      .AddrWidth(7)
  ) u_seed_watch (
      .clk_i (clk),
      .ce_i  (u_dut.u_prpg.u_seed_ram.gen_128x64.u_macro.ce_in),
      .we_i  (u_dut.u_prpg.u_seed_ram.gen_128x64.u_macro.we_in),
      .addr_i(u_dut.u_prpg.u_seed_ram.gen_128x64.u_macro.addr_in)
  );

  kl_macro_watch #(
      .Name     ("mask"),
      .AddrWidth(6)
  ) u_mask_watch (
      .clk_i (clk),
      .ce_i  (u_dut.u_xmask.u_mask_ram.gen_64x256.u_macro.ce_in),
      .we_i  (u_dut.u_xmask.u_mask_ram.gen_64x256.u_macro.we_in),
      .addr_i(u_dut.u_xmask.u_mask_ram.gen_64x256.u_macro.addr_in)
  );

  kl_macro_watch #(
      .Name     ("golden"),
      .AddrWidth(7)
  ) u_golden_watch (
      .clk_i (clk),
      .ce_i  (u_dut.u_diag.u_golden_ram.gen_128x64.u_macro.ce_in),
      .we_i  (u_dut.u_diag.u_golden_ram.gen_128x64.u_macro.we_in),
      .addr_i(u_dut.u_diag.u_golden_ram.gen_128x64.u_macro.addr_in)
  );
`endif

  // Test state
  string test_name = "smoke";
  int unsigned test_seed = 1;
  longint unsigned cycle = 0;
  longint unsigned max_cycles = 0;
  int unsigned check_errors = 0;
  int unsigned sb_errors = 0;
  string first_failure = "";
  string streams_dir = "build/tb";

  // Count cycles and stop a hung test
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (max_cycles != 0 && cycle >= max_cycles) begin
      $display("TEST FAILED: watchdog expired after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  function automatic void check(input bit condition, input string message);
    if (!condition) begin
      check_errors++;
      if (first_failure == "") begin
        first_failure = message;
      end
      $display("ERROR: %s (cycle %0d)", message, cycle);
    end
  endfunction

  // Set the watchdog unless given on the command line
  function automatic void set_watchdog(input longint unsigned cycles);
    longint unsigned requested;
    if ($value$plusargs("max_cycles=%d", requested)) begin
      max_cycles = requested;
    end else begin
      max_cycles = cycles;
    end
  endfunction

  `include "kl_test_lib.svh"
  `include "kl_test_basic.svh"
  `include "kl_test_flow.svh"
  `include "kl_test_config.svh"
  `include "kl_test_measure.svh"
  `include "kl_test_diag.svh"
  `include "kl_test_abort.svh"
  `include "kl_test_tap.svh"
  `include "kl_test_scan.svh"
  `include "kl_test_response.svh"
  `include "kl_test_corner.svh"
  `include "kl_test_cover.svh"
`ifndef KL_GATE_LEVEL
  `include "kl_test_table_reset.svh"
  `include "kl_test_reset_edges.svh"
`endif

  // Collect every error source and end the test
  task automatic finish_test();
    int unsigned total;
    string reason;
    sb_errors += u_sb.error_count();
    total = check_errors + sb_errors + u_apb.error_count + u_cc.error_count +
        u_part.error_count + u_tap.error_count + u_response.error_count();
    $display(
        "summary: checks %0d, scoreboard %0d, apb %0d, cc %0d, part %0d, tap %0d, response %0d",
        check_errors, sb_errors, u_apb.error_count, u_cc.error_count, u_part.error_count,
        u_tap.error_count, u_response.error_count());
    if (total == 0) begin
      $display("TEST PASSED");
      $finish;
      return;
    end
    if (first_failure != "") reason = first_failure;
    else if (u_response.first_error != "") reason = {"response: ", u_response.first_error};
    else if (u_apb.first_error != "") reason = {"apb: ", u_apb.first_error};
    else if (u_cc.first_error != "") reason = {"cc: ", u_cc.first_error};
    else if (u_part.first_error != "") reason = {"part: ", u_part.first_error};
    else if (u_tap.first_error != "") reason = {"tap: ", u_tap.first_error};
    else reason = $sformatf("%0d scoreboard errors", sb_errors);
    $display("TEST FAILED: %s (%0d errors)", reason, total);
    $fatal(1, "test failed");
  endtask

  // Pick and run the test
  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", test_seed));
    void'($value$plusargs("streams_dir=%s", streams_dir));
    process::self().srandom(test_seed);
    $display("kl_tb: test %s seed %0d", test_name, test_seed);
    set_watchdog(200_000);

    // Keep pready low until the core logic has left reset
    u_apb.reset_release_edges = 4;

    power_on();
    case (test_name)
      "smoke": test_smoke();
      "stuck_at_full": test_stuck_at(RateFull);
      "topoff": test_topoff();
      "stuck_at_half": test_stuck_at(RateHalf);
      "stuck_at_quarter": test_stuck_at(RateQuarter);
      "chain_len_1": test_chain_len(1);
      "chain_len_512": test_chain_len(512);
      "random_configs": test_random_configs();
      "slow_ack": test_slow_ack();
      "cc_hang": test_cc_hang();
      "cc_stuck_ack": test_cc_stuck_ack();
      "core_reset": test_core_reset();
      "illegal_config": test_illegal_config();
      "seed_schedule": test_seed_schedule();
      "measure_pattern_cost": test_measure_pattern_cost();
      "measure_keyon": test_measure_keyon();
      "registers": test_registers();
      "mask_ranges": test_mask_ranges();
      "all_masked": test_all_masked();
      "miscompare": test_miscompare();
      "linearity": test_linearity();
      "dump_compare": test_dump_compare();
      "loc_sample": test_loc_sample();
      "sample_masked": test_sample_masked();
      "abort_apb": test_abort_apb();
      "abort_part_pair": test_abort_part_pair();
      "part_reset_answer": test_part_reset_answer();
      "quiesce_timeout": test_quiesce_timeout();
      "tables_after_quiesce_timeout": test_tables_after_quiesce_timeout();
      "reset_timeout": test_reset_timeout();
      "restart_after_abort": test_restart_after_abort();
      "tap_access": test_tap_access();
      "tap_abort_same_cycle": test_tap_abort_same_cycle();
      "tap_deterministic": test_tap_deterministic();
      "tap_seed_schedule": test_tap_seed_schedule();
      "tap_reset_seed": test_tap_reset_seed();
      "start_collision": test_start_collision();
      "test_enable": test_test_enable();
      "tap_seed_stream": test_tap_seed_stream();
      "intervals_64": test_intervals_64();
      "end_abort_meet": test_end_abort_meet();
      "irq_clear_meet": test_irq_clear_meet();
      "reset_alone": test_reset_alone();
      "quiesce_ack_stuck": test_quiesce_ack_stuck();
      "seed_overrun_start": test_seed_overrun_start();
      "abort_phases": test_abort_phases();
      "reset_traffic": test_reset_traffic();
`ifndef KL_GATE_LEVEL
      "table_write_reset": test_table_write_reset();
      "table_write_reset_bus": test_table_write_reset_bus();
      "reset_glitch": test_reset_glitch();
      "reset_reseed_edge": test_reset_reseed_edge();
      "reset_release": test_reset_release();
`endif
      default: check(1'b0, {"unknown test ", test_name});
    endcase

    finish_test();
  end

endmodule
