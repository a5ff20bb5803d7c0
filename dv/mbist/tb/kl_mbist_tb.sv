// Memory BIST top-level testbench

`timescale 1ns / 1ps

module kl_mbist_tb;
  import kl_mbist_pkg::*;
  import kl_mbist_fault_pkg::*;
  import kl_mbist_model_pkg::*;

  // Clock and resets
  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;
  logic por_ni = 1'b1;
  logic test_en_i = 1'b0;

  always begin
    #1176ps clk_i = 1'b1;
    #1177ps clk_i = 1'b0;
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
  logic                    apb_rst_n;

  // Run control and system handshake
  logic                    start_i = 1'b0;
  logic                    done_o;
  logic                    pass_o;
  logic                    irq_o;
  logic                    mem_req_o;
  logic                    mem_ack_i;

  // Functional ports
  logic                    mem0_ce;
  logic                    mem0_we;
  logic [             7:0] mem0_addr;
  logic [Mem0DataBits-1:0] mem0_wdata;
  logic [Mem0DataBits-1:0] mem0_rdata;
  logic                    mem0_busy;
  logic                    mem1_ce;
  logic                    mem1_we;
  logic [            10:0] mem1_addr;
  logic [Mem1DataBits-1:0] mem1_wdata;
  logic [Mem1DataBits-1:0] mem1_rdata;
  logic                    mem1_busy;
  logic                    mem2_ce;
  logic                    mem2_we;
  logic [             5:0] mem2_addr;
  logic [Mem2DataBits-1:0] mem2_wdata;
  logic [Mem2DataBits-1:0] mem2_rdata;
  logic                    mem2_busy;

  kl_mbist_top u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .por_ni      (por_ni),
      .test_en_i   (test_en_i),
      .psel_i      (psel),
      .penable_i   (penable),
      .pwrite_i    (pwrite),
      .paddr_i     (paddr),
      .pwdata_i    (pwdata),
      .pstrb_i     (pstrb),
      .pprot_i     (pprot),
      .prdata_o    (prdata),
      .pready_o    (pready),
      .pslverr_o   (pslverr),
      .start_i     (start_i),
      .done_o      (done_o),
      .pass_o      (pass_o),
      .irq_o       (irq_o),
      .mem_req_o   (mem_req_o),
      .mem_ack_i   (mem_ack_i),
      .mem0_ce_i   (mem0_ce),
      .mem0_we_i   (mem0_we),
      .mem0_addr_i (mem0_addr),
      .mem0_wdata_i(mem0_wdata),
      .mem0_rdata_o(mem0_rdata),
      .mem0_busy_o (mem0_busy),
      .mem1_ce_i   (mem1_ce),
      .mem1_we_i   (mem1_we),
      .mem1_addr_i (mem1_addr),
      .mem1_wdata_i(mem1_wdata),
      .mem1_rdata_o(mem1_rdata),
      .mem1_busy_o (mem1_busy),
      .mem2_ce_i   (mem2_ce),
      .mem2_we_i   (mem2_we),
      .mem2_addr_i (mem2_addr),
      .mem2_wdata_i(mem2_wdata),
      .mem2_rdata_o(mem2_rdata),
      .mem2_busy_o (mem2_busy)
  );

  // The APB port sees both resets
  assign apb_rst_n = rst_ni & por_ni;

  kl_apb_bfm u_apb (
      .clk_i    (clk_i),
      .rst_ni   (apb_rst_n),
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

  kl_mbist_sys_bfm u_sys (
      .clk_i    (clk_i),
      .rst_ni   (apb_rst_n),
      .mem_req_i(mem_req_o),
      .mem_ack_o(mem_ack_i),
      .busy_i   (mem0_busy | mem1_busy | mem2_busy)
  );

  kl_mbist_func_bfm #(
      .AddrWidth(8),
      .DataWidth(Mem0DataBits)
  ) u_func0 (
      .clk_i  (clk_i),
      .ce_o   (mem0_ce),
      .we_o   (mem0_we),
      .addr_o (mem0_addr),
      .wdata_o(mem0_wdata),
      .rdata_i(mem0_rdata),
      .busy_i (mem0_busy)
  );

  kl_mbist_func_bfm #(
      .AddrWidth(11),
      .DataWidth(Mem1DataBits)
  ) u_func1 (
      .clk_i  (clk_i),
      .ce_o   (mem1_ce),
      .we_o   (mem1_we),
      .addr_o (mem1_addr),
      .wdata_o(mem1_wdata),
      .rdata_i(mem1_rdata),
      .busy_i (mem1_busy)
  );

  kl_mbist_func_bfm #(
      .AddrWidth(6),
      .DataWidth(Mem2DataBits)
  ) u_func2 (
      .clk_i  (clk_i),
      .ce_o   (mem2_ce),
      .we_o   (mem2_we),
      .addr_o (mem2_addr),
      .wdata_o(mem2_wdata),
      .rdata_i(mem2_rdata),
      .busy_i (mem2_busy)
  );

  // Test state
  string test_name = "registers";
  int unsigned test_seed = 1;
  longint unsigned cycle = 0;
  longint unsigned max_cycles = 0;
  int unsigned check_errors = 0;
  string first_failure = "";

  // Count edges; edge k starts cycle k, in which cycle reads k
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
  end

  // Stop a hung test
  always @(negedge clk_i) begin
    if (max_cycles != 0 && cycle >= max_cycles) begin
      $display("TEST FAILED: watchdog expired after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  function automatic void check(input bit cond, input string msg);
    if (!cond) begin
      check_errors++;
      if (first_failure == "") begin
        first_failure = msg;
      end
      $display("ERROR: %s (cycle %0d)", msg, cycle);
    end
  endfunction

  function automatic void note(input string msg);
    $display("[%0d] %s", cycle, msg);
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

  // Edges of the block outputs, each the edge that registered the change
  longint unsigned req_rise_edge = 0;
  longint unsigned req_fall_edge = 0;
  longint unsigned done_rise_edge = 0;
  longint unsigned done_fall_edge = 0;
  longint unsigned busy_rise_edge[RefNumMems];
  longint unsigned busy_fall_edge[RefNumMems];
  int unsigned req_rise_count = 0;
  int unsigned busy_rise_count[RefNumMems];

  // Last APB setup phase: the edge that ends it and its request
  longint unsigned apb_setup_edge = 0;
  logic [ApbAddrWidth-1:0] apb_setup_addr = '0;
  logic apb_setup_write = 1'b0;
  logic [ApbDataWidth-1:0] apb_setup_data = '0;

  logic req_q = 1'b0;
  logic done_q = 1'b0;
  logic [RefNumMems-1:0] busy_q = '0;
  logic [RefNumMems-1:0] busy_now;
  assign busy_now = {mem2_busy, mem1_busy, mem0_busy};

  initial begin
    foreach (busy_rise_edge[m]) begin
      busy_rise_edge[m]  = 0;
      busy_fall_edge[m]  = 0;
      busy_rise_count[m] = 0;
    end
  end

  // Sample the outputs shortly after each edge, so that a test waking at the
  // falling edge already sees the edges of its cycle
  always @(posedge clk_i) begin
    #100ps;
    if (mem_req_o && !req_q) begin
      req_rise_edge = cycle;
      req_rise_count++;
    end
    if (!mem_req_o && req_q) req_fall_edge = cycle;
    if (done_o && !done_q) done_rise_edge = cycle;
    if (!done_o && done_q) done_fall_edge = cycle;
    for (int m = 0; m < RefNumMems; m++) begin
      if (busy_now[m] && !busy_q[m]) begin
        busy_rise_edge[m] = cycle;
        busy_rise_count[m]++;
      end
      if (!busy_now[m] && busy_q[m]) busy_fall_edge[m] = cycle;
    end
    req_q  = mem_req_o;
    done_q = done_o;
    busy_q = busy_now;
  end

  always @(negedge clk_i) begin
    if (psel && !penable) begin
      apb_setup_edge  = cycle + 1;
      apb_setup_addr  = paddr;
      apb_setup_write = pwrite;
      apb_setup_data  = pwdata;
    end
  end

  // Trace the ports with +trace
  bit trace = 1'b0;
  initial trace = $test$plusargs("trace");
  always @(negedge clk_i) begin
    if (trace) begin
      $display("trace %0d: rst %0d por %0d busy %b req %0d ack %0d done %0d pass %0d pready %0d",
               cycle, rst_ni, por_ni, busy_now, mem_req_o, mem_ack_i, done_o, pass_o, pready);
    end
  end

  // pass_o is low whenever done_o is
  always @(negedge clk_i) begin
    if (pass_o && !done_o) check(1'b0, "pass_o high while done_o is low");
  end

  `include "kl_mbist_test_lib.svh"
  `include "kl_mbist_test_ctrl.svh"
  `include "kl_mbist_test_repair.svh"
  `include "kl_mbist_test_edges.svh"
  `include "kl_mbist_test_closure.svh"

  // Collect every error source and end the test
  task automatic finish_test();
    int unsigned total;
    int unsigned func_errors;
    string reason;
    func_errors = u_func0.error_count + u_func1.error_count + u_func2.error_count;
    total = check_errors + u_apb.error_count + u_sys.error_count + func_errors;
    $display("summary: checks %0d, apb %0d, sys %0d, functional ports %0d", check_errors,
             u_apb.error_count, u_sys.error_count, func_errors);
    if (total == 0) begin
      $display("TEST PASSED");
      $finish;
      return;
    end
    if (first_failure != "") reason = first_failure;
    else if (u_apb.first_error != "") reason = {"apb: ", u_apb.first_error};
    else if (u_sys.first_error != "") reason = {"sys: ", u_sys.first_error};
    else if (u_func0.first_error != "") reason = {"func0: ", u_func0.first_error};
    else if (u_func1.first_error != "") reason = {"func1: ", u_func1.first_error};
    else reason = {"func2: ", u_func2.first_error};
    $display("TEST FAILED: %s (%0d errors)", reason, total);
    $fatal(1, "test failed");
  endtask

  // Pick and run the test
  initial begin
    bit found;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", test_seed));
    process::self().srandom(test_seed);
    $display("kl_mbist_tb: test %s seed %0d", test_name, test_seed);
    set_watchdog(2_000_000);

    power_on();
    run_ctrl_test(test_name, found);
    if (!found) run_repair_test(test_name, found);
    if (!found) run_edge_test(test_name, found);
    if (!found) run_closure_test(test_name, found);
    if (!found) check(1'b0, {"unknown test ", test_name});

    finish_test();
  end

endmodule
