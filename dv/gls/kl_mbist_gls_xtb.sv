// Memory BIST gate-level reset from X

`timescale 1ns / 1ps

module kl_mbist_gls_xtb;

  localparam int unsigned NumControls = 9;
  localparam int unsigned ResetCycles = 40;
  localparam int unsigned SettleCycles = 8;
  localparam int unsigned ApbTimeout = 100;
  localparam int unsigned BusyTimeout = 100;

  // Register map
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrStatus = 12'h008;
  localparam logic [31:0] IdReset = 32'h4B4D_0102;
  localparam logic [31:0] StatusReset = 32'h0000_0000;

  // Control outputs with por_ni asserted, every busy_o high
  localparam logic [NumControls-1:0] InReset = {3'b111, 6'b000000};

  // Ports, named as on kl_mbist_top so that .* connects them
  logic clk_i = 1'b0;
  logic rst_ni;
  logic por_ni;
  logic test_en_i;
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
  logic start_i;
  logic done_o;
  logic pass_o;
  logic irq_o;
  logic mem_req_o;
  logic mem_ack_i;
  logic mem0_ce_i;
  logic mem0_we_i;
  logic [7:0] mem0_addr_i;
  logic [31:0] mem0_wdata_i;
  logic [31:0] mem0_rdata_o;
  logic mem0_busy_o;
  logic mem1_ce_i;
  logic mem1_we_i;
  logic [10:0] mem1_addr_i;
  logic [38:0] mem1_wdata_i;
  logic [38:0] mem1_rdata_o;
  logic mem1_busy_o;
  logic mem2_ce_i;
  logic mem2_we_i;
  logic [5:0] mem2_addr_i;
  logic [253:0] mem2_wdata_i;
  logic [253:0] mem2_rdata_o;
  logic mem2_busy_o;

  kl_mbist_top u_dut (.*);

  // Clock at 425 MHz
  always begin
    #1.176 clk_i = 1'b1;
    #1.177 clk_i = 1'b0;
  end

  // Results
  int unsigned passed = 0;
  int unsigned failed = 0;
  string control_names[NumControls];

  initial begin
    control_names = '{
        "pready_o",
        "pslverr_o",
        "done_o",
        "pass_o",
        "irq_o",
        "mem_req_o",
        "mem0_busy_o",
        "mem1_busy_o",
        "mem2_busy_o"
    };
  end

  function automatic logic [NumControls-1:0] control_outputs();
    return {
      mem2_busy_o, mem1_busy_o, mem0_busy_o, mem_req_o, irq_o, pass_o, done_o, pslverr_o, pready_o
    };
  endfunction

  function automatic void report(input string name, input string value, input bit ok);
    if (ok) begin
      passed++;
    end else begin
      failed++;
    end
    $display("gls_mbist_xtb:   %-18s %-10s %s", name, value, ok ? "PASS" : "FAIL");
  endfunction

  // Compare the control outputs, each of which must be known and as expected
  function automatic void check_controls(input string phase,
                                         input logic [NumControls-1:0] expected);
    logic [NumControls-1:0] value;
    value = control_outputs();
    $display("gls_mbist_xtb: %s", phase);
    for (int i = 0; i < NumControls; i++) begin
      report(control_names[i], $sformatf("%b", value[i]), value[i] === expected[i]);
    end
  endfunction

  // Show a wide output as 0, a count of ones or a count of unknown bits
  function automatic string vector_state(input logic [255:0] value, input int unsigned width);
    int unsigned unknown = 0;
    int unsigned ones = 0;
    for (int i = 0; i < width; i++) begin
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

  // Check the read data outputs, which are zero without a read
  function automatic void check_data();
    report("prdata_o", vector_state(256'(prdata_o), 32), prdata_o === '0);
    report("mem0_rdata_o", vector_state(256'(mem0_rdata_o), 32), mem0_rdata_o === '0);
    report("mem1_rdata_o", vector_state(256'(mem1_rdata_o), 39), mem1_rdata_o === '0);
    report("mem2_rdata_o", vector_state(256'(mem2_rdata_o), 254), mem2_rdata_o === '0);
  endfunction

  function automatic int unsigned unknown_outputs();
    int unsigned count;
    count = $countbits(control_outputs(), 1'bx, 1'bz);
    count += int'($isunknown(prdata_o));
    count += int'($isunknown(mem0_rdata_o));
    count += int'($isunknown(mem1_rdata_o));
    count += int'($isunknown(mem2_rdata_o));
    return count;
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

  // Write one word through the functional port of memory 0 and read it back
  task automatic check_mem0(input logic [7:0] addr, input logic [31:0] data);
    int unsigned waits = 0;
    @(posedge clk_i);
    while (mem0_busy_o !== 1'b0 && waits < BusyTimeout) begin
      waits++;
      @(posedge clk_i);
    end
    #0.2;
    mem0_ce_i = 1'b1;
    mem0_we_i = 1'b1;
    mem0_addr_i = addr;
    mem0_wdata_i = data;
    @(posedge clk_i);
    #0.2;
    mem0_we_i = 1'b0;
    @(posedge clk_i);
    #0.2;
    mem0_ce_i = 1'b0;
    mem0_addr_i = '0;
    mem0_wdata_i = '0;

    // The read data follows in the cycle after the read
    @(negedge clk_i);
    report("mem0 read back", $sformatf("%h", mem0_rdata_o), mem0_rdata_o === data);
    @(negedge clk_i);
    report("mem0_rdata_o idle", vector_state(256'(mem0_rdata_o), 32), mem0_rdata_o === '0);
  endtask

  initial begin
    $display("gls_mbist_xtb: netlist of kl_mbist_top from X, no initial values");

    // Hold the inputs idle with both resets unknown
    test_en_i = 1'b0;
    psel_i = 1'b0;
    penable_i = 1'b0;
    pwrite_i = 1'b0;
    paddr_i = '0;
    pwdata_i = '0;
    pstrb_i = '0;
    pprot_i = '0;
    start_i = 1'b0;
    mem_ack_i = 1'b0;
    mem0_ce_i = 1'b0;
    mem0_we_i = 1'b0;
    mem0_addr_i = '0;
    mem0_wdata_i = '0;
    mem1_ce_i = 1'b0;
    mem1_we_i = 1'b0;
    mem1_addr_i = '0;
    mem1_wdata_i = '0;
    mem2_ce_i = 1'b0;
    mem2_we_i = 1'b0;
    mem2_addr_i = '0;
    mem2_wdata_i = '0;
    rst_ni = 1'bx;
    por_ni = 1'bx;
    repeat (4) @(negedge clk_i);
    $display("gls_mbist_xtb: before reset, %0d of %0d outputs unknown", unknown_outputs(),
             NumControls + 4);

    // Assert both resets and look before the next clock edge
    rst_ni = 1'b0;
    por_ni = 1'b0;
    #0.5;
    check_controls("reset asserted, before a clock edge", InReset);
    check_data();

    // Hold both resets across several clock edges
    repeat (ResetCycles) @(negedge clk_i);
    check_controls($sformatf("reset held for %0d cycles", ResetCycles), InReset);
    check_data();

    // Release and wait for both synchronizers
    rst_ni = 1'b1;
    por_ni = 1'b1;
    repeat (SettleCycles) @(negedge clk_i);
    check_controls($sformatf("reset released for %0d cycles", SettleCycles), '0);
    check_data();

    // Read two registers and see the read data return to 0
    $display("gls_mbist_xtb: first APB reads");
    check_read("ID", AddrId, IdReset);
    check_read("STATUS", AddrStatus, StatusReset);
    @(negedge clk_i);
    report("prdata_o idle", vector_state(256'(prdata_o), 32), prdata_o === '0);

    // Use the functional port once
    $display("gls_mbist_xtb: functional write and read of memory 0");
    check_mem0(8'h5A, 32'hC3A5_0F96);
    check_controls("after the accesses", '0);
    check_data();

    $display("gls_mbist_xtb: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
