// Streaming-scan network top-level testbench

module kl_ssn_tb;
  import kl_pkg::*;
  import kl_model_pkg::*;
  import kl_ssn_pkg::*;
  import kl_ssn_model_pkg::*;

  localparam int unsigned NumInst = RefNumNodes;
  localparam int unsigned MaxChainLen = 16;

  // Core clocks of about 425 MHz, each with its own period and phase so that
  // every crossing sees a different TCK phase
  localparam int unsigned HalfPeriodPs[NumInst] = '{1176, 1181, 1171, 1187, 1166, 1192, 1179, 1161};
  localparam int unsigned PhasePs[NumInst] = '{0, 293, 587, 881, 1175, 1469, 1763, 2057};

  // Clocks and resets
  logic                 tck;
  logic [  NumInst-1:0] clk = '0;
  logic                 rst_n = 1'b1;
  logic [  NumInst-1:0] core_rst_n = '1;
  logic [  NumInst-1:0] trst_n = '1;
  logic                 test_en = 1'b0;
  logic                 ssn_en = 1'b0;

  // Source and sink
  logic                 src_valid;
  logic                 src_first;
  logic [WordWidth-1:0] src_data;
  logic                 src_ready;
  logic                 sink_valid;
  logic                 sink_first;
  logic [WordWidth-1:0] sink_data;
  logic                 err;

  // Chip TAP side, steered to one instance at a time
  logic                 chip_tdi;
  logic                 chip_capture_dr;
  logic                 chip_shift_dr;
  logic                 chip_update_dr;
  logic                 chip_sel_access_one;
  logic                 chip_sel_seed_one;
  logic [  NumInst-1:0] chip_sel_access;
  logic [  NumInst-1:0] chip_sel_seed;
  logic [  NumInst-1:0] chip_tdo;
  logic                 chip_tdo_one;
  logic                 chip_trst_n;
  int unsigned          chip_target = 0;

  // Instance side
  logic [  NumInst-1:0] inst_tdi;
  logic [  NumInst-1:0] inst_capture_dr;
  logic [  NumInst-1:0] inst_shift_dr;
  logic [  NumInst-1:0] inst_update_dr;
  logic [  NumInst-1:0] inst_sel_access;
  logic [  NumInst-1:0] inst_sel_seed;
  logic [  NumInst-1:0] inst_tdo;

  // Instance status
  int unsigned          chain_len          [NumInst];
  logic [  NumInst-1:0] scan_mode;
  logic [  NumInst-1:0] irq;
  logic [  NumInst-1:0] bist_done;
  logic [  NumInst-1:0] bist_fail;
  int unsigned          slice_errors       [NumInst];

  // TDR port checks while the nodes drive the instances
  bit                   port_check = 1'b1;
  int unsigned          port_gap = 8;
  int unsigned          port_errors        [NumInst];
  int unsigned          seed_updates       [NumInst];
  longint unsigned      seed_period_min    [NumInst];
  longint unsigned      seed_turnaround_max[NumInst];

  assign chip_sel_access = chip_sel_access_one ? NumInst'(1) << chip_target : '0;
  assign chip_sel_seed   = chip_sel_seed_one ? NumInst'(1) << chip_target : '0;
  assign chip_tdo_one    = chip_tdo[chip_target];
  assign chip_trst_n     = trst_n[chip_target];

  kl_ssn_top u_dut (
      .tck_i            (tck),
      .rst_ni           (rst_n),
      .test_en_i        (test_en),
      .ssn_en_i         (ssn_en),
      .src_valid_i      (src_valid),
      .src_first_i      (src_first),
      .src_data_i       (src_data),
      .src_ready_o      (src_ready),
      .sink_valid_o     (sink_valid),
      .sink_first_o     (sink_first),
      .sink_data_o      (sink_data),
      .err_o            (err),
      .chip_tdi_i       (chip_tdi),
      .chip_capture_dr_i(chip_capture_dr),
      .chip_shift_dr_i  (chip_shift_dr),
      .chip_update_dr_i (chip_update_dr),
      .chip_sel_access_i(chip_sel_access),
      .chip_sel_seed_i  (chip_sel_seed),
      .chip_tdo_o       (chip_tdo),
      .inst_tdi_o       (inst_tdi),
      .inst_capture_dr_o(inst_capture_dr),
      .inst_shift_dr_o  (inst_shift_dr),
      .inst_update_dr_o (inst_update_dr),
      .inst_sel_access_o(inst_sel_access),
      .inst_sel_seed_o  (inst_sel_seed),
      .inst_tdo_i       (inst_tdo)
  );

  for (genvar k = 0; k < NumInst; k++) begin : gen_inst
    initial begin
      #(PhasePs[k] * 1ps);
      forever begin
        #(HalfPeriodPs[k] * 1ps) clk[k] = 1'b1;
        #((HalfPeriodPs[k] + 1) * 1ps) clk[k] = 1'b0;
      end
    end

    kl_ssn_lbist_slice #(
        .MaxChainLen(MaxChainLen)
    ) u_slice (
        .clk_i           (clk[k]),
        .rst_ni          (core_rst_n[k]),
        .tck_i           (tck),
        .trst_ni         (trst_n[k]),
        .tdi_i           (inst_tdi[k]),
        .tdo_o           (inst_tdo[k]),
        .tap_capture_dr_i(inst_capture_dr[k]),
        .tap_shift_dr_i  (inst_shift_dr[k]),
        .tap_update_dr_i (inst_update_dr[k]),
        .tap_sel_access_i(inst_sel_access[k]),
        .tap_sel_seed_i  (inst_sel_seed[k]),
        .chain_len_i     (chain_len[k]),
        .scan_mode_o     (scan_mode[k]),
        .irq_o           (irq[k]),
        .bist_done_o     (bist_done[k]),
        .bist_fail_o     (bist_fail[k]),
        .error_count_o   (slice_errors[k])
    );

    kl_ssn_port_mon u_port_mon (
        .tck_i                (tck),
        .check_i              (port_check && ssn_en && rst_n),
        .gap_i                (port_gap),
        .capture_dr_i         (inst_capture_dr[k]),
        .shift_dr_i           (inst_shift_dr[k]),
        .update_dr_i          (inst_update_dr[k]),
        .sel_access_i         (inst_sel_access[k]),
        .sel_seed_i           (inst_sel_seed[k]),
        .tdo_i                (inst_tdo[k]),
        .error_count_o        (port_errors[k]),
        .seed_updates_o       (seed_updates[k]),
        .seed_period_min_o    (seed_period_min[k]),
        .seed_turnaround_max_o(seed_turnaround_max[k])
    );
  end

  kl_tap_bfm u_chip_tap (
      .tck_o       (tck),
      .trst_ni     (chip_trst_n),
      .tdi_o       (chip_tdi),
      .tdo_i       (chip_tdo_one),
      .capture_dr_o(chip_capture_dr),
      .shift_dr_o  (chip_shift_dr),
      .update_dr_o (chip_update_dr),
      .sel_access_o(chip_sel_access_one),
      .sel_seed_o  (chip_sel_seed_one)
  );

  kl_ssn_src_bfm u_src (
      .tck_i      (tck),
      .rst_ni     (rst_n),
      .src_valid_o(src_valid),
      .src_first_o(src_first),
      .src_data_o (src_data),
      .src_ready_i(src_ready)
  );

  kl_ssn_sink_mon u_sink (
      .tck_i       (tck),
      .rst_ni      (rst_n),
      .sink_valid_i(sink_valid),
      .sink_first_i(sink_first),
      .sink_data_i (sink_data)
  );

  // Test plan cover points, from the ports and the slot stream
  // The slot stream is the ring inside the RTL, which a netlist does not have.
`ifndef KL_SSN_GATE_LEVEL
  kl_ssn_cover u_cover (
      .tck_i       (tck),
      .rst_ni      (rst_n),
      .core_rst_ni (core_rst_n),
      .trst_ni     (trst_n),
      .ssn_en_i    (ssn_en),
      .src_valid_i (src_valid),
      .src_first_i (src_first),
      .src_data_i  (src_data),
      .src_ready_i (src_ready),
      .sink_valid_i(sink_valid),
      .sink_first_i(sink_first),
      .sink_data_i (sink_data),
      .ring_i      (u_dut.ring),
      .capture_dr_i(inst_capture_dr),
      .shift_dr_i  (inst_shift_dr),
      .update_dr_i (inst_update_dr),
      .sel_access_i(inst_sel_access),
      .sel_seed_i  (inst_sel_seed),
      .tdo_i       (inst_tdo)
  );
`endif

  // Test state
  kl_ssn_model ssn = new();
  string test_name = "smoke";
  int unsigned test_seed = 1;
  longint unsigned cycle = 0;
  longint unsigned max_cycles = 0;
  int unsigned check_errors = 0;
  string first_failure = "";

  // Count TCK cycles and stop a hung test
  always @(posedge tck) begin
    cycle <= cycle + 1;
    if (max_cycles != 0 && cycle >= max_cycles) begin
      $display("TEST FAILED: watchdog expired after %0d tck cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  function automatic void check(input bit condition, input string message);
    if (!condition) begin
      check_errors++;
      if (first_failure == "") first_failure = message;
      $display("ERROR: %s (tck cycle %0d)", message, cycle);
    end
  endfunction

  // Set the watchdog unless given on the command line
  function automatic void set_watchdog(input longint unsigned cycles);
    longint unsigned requested;
    if ($value$plusargs("max_cycles=%d", requested)) max_cycles = requested;
    else max_cycles = cycles;
  endfunction

  `include "kl_ssn_test_lib.svh"
  `include "kl_ssn_test_basic.svh"
  `include "kl_ssn_test_flow.svh"
  `include "kl_ssn_test_stream.svh"
  `include "kl_ssn_test_reset.svh"
  `include "kl_ssn_test_cover.svh"

  // Collect every error source and end the test
  task automatic finish_test();
    int unsigned total;
    int unsigned slices = 0;
    int unsigned ports = 0;
    string reason;
    ssn.final_check();
    foreach (slice_errors[k]) slices += slice_errors[k];
    foreach (port_errors[k]) ports += port_errors[k];
    total = check_errors + ssn.error_count + u_sink.error_count + u_src.error_count +
        u_chip_tap.error_count + slices + ports;
    $display(
        "summary: checks %0d, model %0d, sink %0d, source %0d, chip tap %0d, instances %0d, ports %0d",
        check_errors, ssn.error_count, u_sink.error_count, u_src.error_count,
        u_chip_tap.error_count, slices, ports);
    $display("summary: %0d responses checked, %0d slots sent, %0d tck cycles", ssn.responses,
             u_src.slots_queued, cycle);
    if (total == 0) begin
      $display("TEST PASSED");
      $finish;
      return;
    end
    if (first_failure != "") reason = first_failure;
    else if (ssn.first_error != "") reason = {"model: ", ssn.first_error};
    else if (u_sink.first_error != "") reason = {"sink: ", u_sink.first_error};
    else if (u_src.first_error != "") reason = {"source: ", u_src.first_error};
    else if (u_chip_tap.first_error != "") reason = {"chip tap: ", u_chip_tap.first_error};
    else if (ports != 0) reason = $sformatf("%0d TDR port errors", ports);
    else reason = $sformatf("%0d clock controller or partition errors", slices);
    $display("TEST FAILED: %s (%0d errors)", reason, total);
    $fatal(1, "test failed");
  endtask

  // Pick and run the test
  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", test_seed));
    process::self().srandom(test_seed);
    if ($test$plusargs("verbose")) ssn.verbose = 1'b1;
    u_sink.model = ssn;
    foreach (chain_len[k]) chain_len[k] = 8;
    $display("kl_ssn_tb: test %s seed %0d", test_name, test_seed);
    set_watchdog(100_000);

    case (test_name)
      "smoke": test_smoke();
      "host_registers": test_host_registers();
      "errors_basic": test_errors_basic();
      "deterministic_all": test_deterministic_all();
      "seed_rate": test_seed_rate();
      "group_requests": test_group_requests();
      "credits_exhausted": test_credits_exhausted();
      "host_wait_limit": test_host_wait_limit();
      "flush": test_flush();
      "fifo_full_engine": test_fifo_full_engine();
      "order_seed_start": test_order_seed_start();
      "order_seed_read": test_order_seed_read();
      "unowed_response_streaming": test_unowed_response_streaming();
      "reserved_bound": test_reserved_bound();
      "errors_stream": test_errors_stream();
      "net_reset_seed_sweep": test_net_reset_seed_sweep();
      "net_reset_access_sweep": test_net_reset_access_sweep();
      "net_reset_short": test_net_reset_short();
      "inst_core_reset_push": test_inst_core_reset_push();
      "inst_core_reset_cmd": test_inst_core_reset_cmd();
      "inst_tap_reset": test_inst_tap_reset();
      "sr1_timeout_then_start": test_sr1_timeout_then_start();
      "ssn_en_fall_push": test_ssn_en_fall_push();
      "ssn_en_fall_cmd": test_ssn_en_fall_cmd();
      "ssn_en_rise": test_ssn_en_rise();
      "first_access_after_reset": test_first_access_after_reset();
      "signature_codes": test_signature_codes();
      "stray_at_tail": test_stray_at_tail();
      "flags_meet": test_flags_meet();
      "scan_reset_bypass": test_scan_reset_bypass();
      "updated_seed_timeout": test_updated_seed_timeout();
      "flush_then_seed": test_flush_then_seed();
      "wait_limit_goes": test_wait_limit_goes();
      "seed_at_update": test_seed_at_update();
      default: check(1'b0, {"unknown test ", test_name});
    endcase

    finish_test();
  end

endmodule
