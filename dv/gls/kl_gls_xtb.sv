// Gate-level reset from X

`timescale 1ns / 1ps

module kl_gls_xtb;

  localparam int unsigned NumChains = 400;
  localparam int unsigned NumControls = 13;
  localparam int unsigned ResetCycles = 40;
  localparam int unsigned SettleTckCycles = 8;
  localparam int unsigned ApbTimeout = 100;

  // Register map
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrStatus = 12'h008;
  localparam logic [31:0] IdReset = 32'h4B4C_0102;
  localparam logic [31:0] StatusReset = 32'h0000_0000;

  // Control outputs in reset, pslverr_o only known
  localparam logic [NumControls-1:0] InReset = {{(NumControls - 2) {1'b0}}, 1'bx, 1'b0};

  // Ports, named as on kl_top so that .* connects them
  logic clk_i = 1'b0;
  logic rst_ni;
  logic tck_i = 1'b0;
  logic trst_ni;
  logic psel_i;
  logic penable_i;
  logic pwrite_i;
  logic [11:0] paddr_i;
  logic [31:0] pwdata_i;
  logic [3:0] pstrb_i;
  logic [2:0] pprot_i;
  logic [31:0] prdata_o;
  logic pready_o;
  logic pslverr_o;
  logic tdi_i;
  logic tdo_o;
  logic tap_capture_dr_i;
  logic tap_shift_dr_i;
  logic tap_update_dr_i;
  logic tap_sel_access_i;
  logic tap_sel_seed_i;
  logic [NumChains-1:0] scan_in_o;
  logic [NumChains-1:0] scan_out_i;
  logic scan_en_o;
  logic scan_shift_en_o;
  logic scan_mode_o;
  logic cc_req_o;
  logic cc_loc_o;
  logic cc_ack_i;
  logic quiesce_req_o;
  logic quiesce_ack_i;
  logic iso_en_o;
  logic part_rst_req_o;
  logic part_rst_ack_i;
  logic part_reset_i;
  logic irq_o;
  logic bist_done_o;
  logic bist_fail_o;

  // A kl_top without a test_en_i port leaves this signal unconnected, because
  // .* only connects the ports that exist.
  logic test_en_i = 1'b0;

  kl_top u_dut (.*);

  // Clocks at 425 MHz and 50 MHz
  always begin
    #1.176 clk_i = 1'b1;
    #1.177 clk_i = 1'b0;
  end

  always #10 tck_i = ~tck_i;

  // Results
  int unsigned passed = 0;
  int unsigned failed = 0;
  string control_names[NumControls];

  initial begin
    control_names = '{
        "pready_o",
        "pslverr_o",
        "scan_en_o",
        "scan_shift_en_o",
        "scan_mode_o",
        "cc_req_o",
        "cc_loc_o",
        "quiesce_req_o",
        "iso_en_o",
        "part_rst_req_o",
        "irq_o",
        "bist_done_o",
        "bist_fail_o"
    };
  end

  function automatic logic [NumControls-1:0] control_outputs();
    return {
      bist_fail_o,
      bist_done_o,
      irq_o,
      part_rst_req_o,
      iso_en_o,
      quiesce_req_o,
      cc_loc_o,
      cc_req_o,
      scan_mode_o,
      scan_shift_en_o,
      scan_en_o,
      pslverr_o,
      pready_o
    };
  endfunction

  function automatic void report(input string name, input string value, input bit ok);
    if (ok) begin
      passed++;
    end else begin
      failed++;
    end
    $display("gls_xtb:   %-16s %-10s %s", name, value, ok ? "PASS" : "FAIL");
  endfunction

  // Compare the control outputs, an X in expected asking only for a known value
  function automatic void check_controls(input string phase,
                                         input logic [NumControls-1:0] expected);
    logic [NumControls-1:0] value;
    bit ok;
    value = control_outputs();
    $display("gls_xtb: %s", phase);
    for (int i = 0; i < NumControls; i++) begin
      ok = !$isunknown(value[i]) && (expected[i] === 1'bx || value[i] === expected[i]);
      report(control_names[i], $sformatf("%b", value[i]), ok);
    end
  endfunction

  function automatic string vector_state(input logic [NumChains-1:0] value);
    int unsigned unknown = 0;
    int unsigned ones = 0;
    for (int i = 0; i < NumChains; i++) begin
      if ($isunknown(value[i])) begin
        unknown++;
      end else if (value[i]) begin
        ones++;
      end
    end
    if (unknown != 0) begin
      return $sformatf("%0d X", unknown);
    end
    return ones == 0 ? "0" : $sformatf("%0d ones", ones);
  endfunction

  // Check the data outputs that reset clears, and show tdo_o
  function automatic void check_data();
    report("scan_in_o", vector_state(scan_in_o), scan_in_o === '0);
    report("prdata_o", $sformatf("%h", prdata_o), prdata_o === '0);
    $display("gls_xtb:   %-16s %-10b not checked, %s", "tdo_o", tdo_o,
             "the TDR shift registers are not reset");
  endfunction

  // One APB read, driven just after the rising edge that it follows
  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data, output logic error,
                          output bit timed_out);
    int unsigned waits = 0;
    timed_out = 1'b0;
    @(posedge clk_i);
    #0.2;
    psel_i = 1'b1;
    penable_i = 1'b0;
    pwrite_i = 1'b0;
    paddr_i = addr;
    @(posedge clk_i);
    #0.2;
    penable_i = 1'b1;
    forever begin
      @(posedge clk_i);
      if (pready_o === 1'b1) begin
        break;
      end
      waits++;
      if (waits > ApbTimeout) begin
        timed_out = 1'b1;
        break;
      end
    end
    data  = prdata_o;
    error = pslverr_o;
    #0.2;
    psel_i = 1'b0;
    penable_i = 1'b0;
    paddr_i = '0;
  endtask

  task automatic check_read(input string name, input logic [11:0] addr,
                            input logic [31:0] expected);
    logic [31:0] data;
    logic error;
    bit timed_out;
    apb_read(addr, data, error, timed_out);
    if (timed_out) begin
      report(name, "no pready", 1'b0);
    end else begin
      report(name, $sformatf("%h", data), data === expected && error === 1'b0);
    end
  endtask

  initial begin
    $display("gls_xtb: netlist of kl_top from X, no initial values");

    // Hold the inputs idle with both resets unknown
    psel_i = 1'b0;
    penable_i = 1'b0;
    pwrite_i = 1'b0;
    paddr_i = '0;
    pwdata_i = '0;
    pstrb_i = '0;
    pprot_i = '0;
    tdi_i = 1'b0;
    tap_capture_dr_i = 1'b0;
    tap_shift_dr_i = 1'b0;
    tap_update_dr_i = 1'b0;
    tap_sel_access_i = 1'b0;
    tap_sel_seed_i = 1'b0;
    scan_out_i = '0;
    cc_ack_i = 1'b0;
    quiesce_ack_i = 1'b0;
    part_rst_ack_i = 1'b0;
    part_reset_i = 1'b0;
    rst_ni = 1'bx;
    trst_ni = 1'bx;
    repeat (4) @(negedge clk_i);
    $display("gls_xtb: before reset, %0d of %0d control outputs unknown",
             $countbits(control_outputs(), 1'bx, 1'bz), NumControls);

    // Assert both resets and look before the next clock edge
    rst_ni  = 1'b0;
    trst_ni = 1'b0;
    #0.5;
    check_controls("reset asserted, before a clock edge", InReset);

    // Hold both resets across several edges of each clock
    repeat (ResetCycles) @(negedge clk_i);
    check_controls($sformatf("reset held for %0d core cycles", ResetCycles), InReset);
    check_data();

    // Release and wait for both synchronizers
    rst_ni  = 1'b1;
    trst_ni = 1'b1;
    repeat (SettleTckCycles) @(negedge tck_i);
    @(negedge clk_i);
    check_controls($sformatf("reset released for %0d TCK cycles", SettleTckCycles), '0);
    check_data();

    // Read two registers and see the read data return to 0
    $display("gls_xtb: first APB reads");
    check_read("ID", AddrId, IdReset);
    check_read("STATUS", AddrStatus, StatusReset);
    @(negedge clk_i);
    report("prdata_o idle", $sformatf("%h", prdata_o), prdata_o === '0);
    check_controls("after the reads", '0);

    $display("gls_xtb: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
