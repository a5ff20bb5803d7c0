// TAP controller model for the test data registers

module kl_tap_bfm (
    output logic tck_o,
    input  logic trst_ni,
    output logic tdi_o,
    input  logic tdo_i,
    output logic capture_dr_o,
    output logic shift_dr_o,
    output logic update_dr_o,
    output logic sel_access_o,
    output logic sel_seed_o
);

  localparam int unsigned TdrWidth = 64;
  localparam int unsigned AccessPolls = 64;

  typedef logic [TdrWidth-1:0] tdr_t;

  // Settings
  int unsigned idle_cycles = 6;
  bit verbose = 1'b0;

  // Results
  int unsigned error_count = 0;
  string first_error = "";
  int unsigned scan_count = 0;
  tdr_t last_capture = '0;
  int unsigned aborted_scans = 0;

  // TRST seen during the current scan
  bit reset_seen = 1'b0;
  always @(negedge trst_ni) reset_seen = 1'b1;

  // Access TDR result codes
  localparam logic [1:0] ResultNone = 2'd0;
  localparam logic [1:0] ResultDone = 2'd1;
  localparam logic [1:0] ResultError = 2'd2;
  localparam logic [1:0] ResultDropped = 2'd3;

  initial begin
    tck_o = 1'b0;
    tdi_o = 1'b0;
    capture_dr_o = 1'b0;
    shift_dr_o = 1'b0;
    update_dr_o = 1'b0;
    sel_access_o = 1'b0;
    sel_seed_o = 1'b0;
  end

  // Free-running 50 MHz test clock
  always #10ns tck_o = ~tck_o;

  function automatic void report_error(input string message);
    error_count++;
    if (first_error == "") begin
      first_error = message;
    end
    $display("ERROR: tap: %s (t=%0t)", message, $time);
  endfunction

  // Spend TCK cycles in Run-Test/Idle
  task automatic idle(input int unsigned cycles);
    repeat (cycles) begin
      @(negedge tck_o);
      capture_dr_o = 1'b0;
      shift_dr_o   = 1'b0;
      update_dr_o  = 1'b0;
    end
  endtask

  // Scan request handed to the scan process
  bit   scan_valid = 1'b0;
  bit   scan_lock = 1'b0;
  bit   scan_seed;
  bit   scan_update;
  tdr_t scan_in;
  tdr_t scan_out;

  // Every scan runs in this one process, so its body is built once
  initial begin
    forever begin
      wait (scan_valid);
      walk_dr(scan_seed, scan_in, scan_out, scan_update);
      scan_valid = 1'b0;
    end
  end

  task automatic scan_dr(input bit seed_register, input tdr_t data_in, output tdr_t data_out,
                         input bit update = 1'b1);
    while (scan_lock) @(negedge tck_o);
    scan_lock = 1'b1;
    scan_seed = seed_register;
    scan_in = data_in;
    scan_update = update;
    scan_valid = 1'b1;
    wait (!scan_valid);
    data_out  = scan_out;
    scan_lock = 1'b0;
  endtask

  // Walk Select-DR, Capture-DR, 64 Shift-DR, Exit1-DR, Update-DR and Run-Test/Idle.
  // The decodes change on the falling edge of tck, so the block samples them
  // stable on the rising edge.
  task automatic walk_dr(input bit seed_register, input tdr_t data_in, output tdr_t data_out,
                         input bit update = 1'b1);
    reset_seen = 1'b0;

    // Select-DR-Scan
    @(negedge tck_o);
    sel_access_o = !seed_register;
    sel_seed_o   = seed_register;
    capture_dr_o = 1'b0;
    shift_dr_o   = 1'b0;
    update_dr_o  = 1'b0;

    // Capture-DR
    @(negedge tck_o);
    capture_dr_o = !reset_seen;

    // Shift-DR, bit 0 leaves first
    for (int unsigned i = 0; i < TdrWidth; i++) begin
      @(negedge tck_o);
      data_out[i] = tdo_i;
      capture_dr_o = 1'b0;
      shift_dr_o = !reset_seen;
      tdi_o = data_in[i];
    end

    // Exit1-DR
    @(negedge tck_o);
    shift_dr_o = 1'b0;

    // Update-DR, skipped when TRST sent the controller to Test-Logic-Reset
    @(negedge tck_o);
    update_dr_o = update && !reset_seen;
    if (reset_seen) begin
      aborted_scans++;
    end

    // Run-Test/Idle
    idle(idle_cycles);
    scan_count++;
    last_capture = data_out;
    if (verbose) begin
      $display("tap: %s scan in 0x%016h out 0x%016h", seed_register ? "seed  " : "access", data_in,
               data_out);
    end
  endtask

  // Send one access command and return the capture that follows it
  task automatic send_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                             output tdr_t status);
    tdr_t command;
    command = '0;
    command[31:0] = wdata;
    command[43:32] = addr;
    command[44] = write;
    command[45] = 1'b1;
    scan_dr(1'b0, command, status);
  endtask

  // Capture the access status without a new command
  task automatic access_status(output tdr_t status);
    scan_dr(1'b0, '0, status);
  endtask

  // Register access through the TAP, polling until the result is in
  task automatic access (input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                         output logic [31:0] rdata, output logic [1:0] result);
    tdr_t status;
    send_access(write, addr, wdata, status);
    for (int unsigned poll = 0; poll < AccessPolls; poll++) begin
      access_status(status);
      if (!status[32]) begin
        break;
      end
    end
    if (status[32]) begin
      report_error($sformatf("access 0x%03h still pending after %0d polls", addr, AccessPolls));
    end
    rdata  = status[31:0];
    result = status[34:33];
  endtask

  task automatic write_check(input logic [11:0] addr, input logic [31:0] wdata,
                             input logic [1:0] expected = ResultDone);
    logic [31:0] rdata;
    logic [ 1:0] result;
    access (1'b1, addr, wdata, rdata, result);
    if (result !== expected) begin
      report_error($sformatf("write 0x%03h: result %0d, expected %0d", addr, result, expected));
    end
  endtask

  task automatic read_expect(input logic [11:0] addr, input logic [31:0] expected,
                             input logic [31:0] mask = '1,
                             input logic [1:0] expected_result = ResultDone);
    logic [31:0] rdata;
    logic [ 1:0] result;
    access (1'b0, addr, '0, rdata, result);
    if (result !== expected_result) begin
      report_error($sformatf("read 0x%03h: result %0d, expected %0d", addr, result, expected_result
                   ));
    end
    if ((rdata & mask) !== (expected & mask)) begin
      report_error($sformatf("read 0x%03h: data 0x%08h, expected 0x%08h", addr, rdata, expected));
    end
  endtask

  // Send one seed and return the capture taken before it
  task automatic send_seed(input tdr_t seed, output tdr_t status);
    scan_dr(1'b1, seed, status);
  endtask

  task automatic seed_status(output tdr_t status);
    scan_dr(1'b1, '0, status, 1'b0);
  endtask

endmodule
