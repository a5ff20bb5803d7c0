// Functional memory port model

`timescale 1ns / 1ps

module kl_mbist_func_bfm #(
    parameter int unsigned AddrWidth = 8,
    parameter int unsigned DataWidth = 32,
    parameter int unsigned Words = 2 ** AddrWidth
) (
    input  logic                 clk_i,
    output logic                 ce_o,
    output logic                 we_o,
    output logic [AddrWidth-1:0] addr_o,
    output logic [DataWidth-1:0] wdata_o,
    input  logic [DataWidth-1:0] rdata_i,
    input  logic                 busy_i
);

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [DataWidth-1:0] data_t;

  localparam realtime DriveDelay = 200ps;
  localparam realtime Slack = 1ps;

  // Settings
  bit respect_busy = 1'b1;
  bit check_idle_rdata = 1'b1;
  int unsigned busy_limit = 1_000_000;
  string name = "func";

  // Results
  int unsigned error_count = 0;
  string first_error = "";
  int unsigned write_count = 0;
  int unsigned read_count = 0;
  int unsigned refused_count = 0;
  int unsigned mismatch_count = 0;
  longint unsigned cycle = 0;
  longint unsigned access_edge = 0;

  // Words written through this port and not lost since
  data_t shadow[addr_t];

  realtime edge_time = 0;
  logic read_taken_q = 1'b0;

  initial begin
    ce_o = 1'b0;
    we_o = 1'b0;
    addr_o = '0;
    wdata_o = '0;
  end

  function automatic void report_error(input string message);
    error_count++;
    if (first_error == "") begin
      first_error = message;
    end
    $display("ERROR: %s: %s (cycle %0d, t=%0t)", name, message, cycle, $time);
  endfunction

  function automatic data_t random_data();
    logic [511:0] wide;
    for (int i = 0; i < 16; i++) begin
      wide[32*i+:32] = $urandom;
    end
    return data_t'(wide);
  endfunction

  // Forget the shadow, after a test has overwritten the memory
  function automatic void forget();
    shadow.delete();
  endfunction

  function automatic void clear_stats();
    write_count = 0;
    read_count = 0;
    refused_count = 0;
    mismatch_count = 0;
  endfunction

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    edge_time = $realtime;
  end

  // Read data must be zero unless the cycle before took a read
  always @(negedge clk_i) begin
    if (check_idle_rdata && !read_taken_q && rdata_i != '0) begin
      report_error($sformatf("read data 0x%0h without a read taken in the cycle before", rdata_i));
    end
    read_taken_q = ce_o && !we_o && !busy_i;
  end

  // One access, driven a little after an edge and held for one cycle
  // A call within 200 ps after an edge (not at the edge itself) drives in the
  // current cycle; any other call waits for the next edge.
  task automatic access (input bit write, input addr_t addr, input data_t wdata,
                         output data_t rdata, output bit taken);
    int unsigned waits;
    if ($realtime == edge_time || $realtime - edge_time > DriveDelay + Slack) begin
      @(posedge clk_i);
      #(DriveDelay);
    end else if ($realtime - edge_time < DriveDelay - Slack) begin
      #(DriveDelay - ($realtime - edge_time));
    end

    // Wait for the port to be free
    waits = 0;
    while (respect_busy && busy_i) begin
      waits++;
      if (waits > busy_limit) begin
        report_error("busy_o never fell");
        break;
      end
      @(posedge clk_i);
      #(DriveDelay);
    end

    ce_o = 1'b1;
    we_o = write;
    addr_o = addr;
    wdata_o = write ? wdata : random_data();
    access_edge = cycle;

    // The block takes the access at the falling edge
    @(negedge clk_i);
    taken = !busy_i;
    @(posedge clk_i);
    #(DriveDelay);
    ce_o  = 1'b0;
    we_o  = 1'b0;
    rdata = '0;

    if (!taken) refused_count++;
    if (write) begin
      write_count++;
      if (taken) shadow[addr] = wdata;
    end else begin
      read_count++;
      @(negedge clk_i);
      rdata = rdata_i;
    end
  endtask

  task automatic write(input addr_t addr, input data_t data, output bit taken);
    data_t unused;
    access (1'b1, addr, data, unused, taken);
  endtask

  task automatic read(input addr_t addr, output data_t data, output bit taken);
    access (1'b0, addr, '0, data, taken);
  endtask

  // Read and compare; a refused read must return zero
  task automatic read_check(input addr_t addr, input data_t expected, output bit ok);
    data_t data;
    bit taken;
    read(addr, data, taken);
    ok = taken ? data == expected : data == '0;
    if (!ok) begin
      mismatch_count++;
      report_error($sformatf(
                   "read 0x%0h %s: data 0x%0h, expected 0x%0h",
                   addr,
                   taken ? "taken" : "refused",
                   data,
                   taken ? expected : data_t'(0)
                   ));
    end
  endtask

  // Random writes and reads, the reads checked against the shadow
  task automatic random_traffic(input int unsigned count, input int unsigned write_percent = 50);
    addr_t addr;
    data_t data;
    bit taken;
    bit ok;
    for (int unsigned i = 0; i < count; i++) begin
      addr = addr_t'($urandom_range(Words - 1, 0));
      if (shadow.exists(addr) && $urandom_range(99, 0) >= write_percent) begin
        read_check(addr, shadow[addr], ok);
      end else begin
        write(addr, random_data(), taken);
      end
    end
  endtask

  // Check every word that the shadow holds
  task automatic check_shadow(output int unsigned mismatches);
    bit ok;
    mismatches = 0;
    foreach (shadow[addr]) begin
      read_check(addr, shadow[addr], ok);
      if (!ok) mismatches++;
    end
  endtask

endmodule
