// APB4 master model

module kl_apb_bfm
  import kl_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    output logic                    psel_o,
    output logic                    penable_o,
    output logic                    pwrite_o,
    output logic [ApbAddrWidth-1:0] paddr_o,
    output logic [ApbDataWidth-1:0] pwdata_o,
    output logic [             3:0] pstrb_o,
    output logic [             2:0] pprot_o,
    input  logic [ApbDataWidth-1:0] prdata_i,
    input  logic                    pready_i,
    input  logic                    pslverr_i
);

  typedef logic [ApbAddrWidth-1:0] addr_t;
  typedef logic [ApbDataWidth-1:0] data_t;

  localparam time DriveDelay = 200ps;

  // Settings
  int unsigned idle_max = 2;
  int unsigned register_wait_limit = 0;
  int unsigned table_wait_limit = 8;
  int unsigned stall_limit = 100000;
  bit verbose = 1'b0;

  // Drop a transfer in flight when rst_ni falls, as a master reset with the
  // block would. PWRITE follows the other pins after its own delay.
  bit drop_at_reset = 1'b0;
  time drop_delay = 0;
  time pwrite_drop_delay = 150ps;

  // Edges after the rise of rst_ni with pready held low, after which the
  // two cycles of extra wait states begin
  int unsigned reset_release_edges = 2;

  // Results
  int unsigned error_count = 0;
  int unsigned access_count = 0;
  int unsigned dropped_count = 0;
  int unsigned max_register_waits = 0;
  int unsigned max_table_waits = 0;
  string first_error = "";

  // Edges seen since the core reset was released
  int unsigned release_edges = 0;

  // Time of the last rising edge
  time edge_time = 0;
  always @(posedge clk_i) edge_time = $time;

  initial begin
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = '0;
    pstrb_o = '0;
    pprot_o = '0;
  end

  // Check the block only after its first reset, because a gate-level run
  // starts from a random state
  bit reset_seen = 1'b0;
  always @(negedge rst_ni) reset_seen = 1'b1;

  function automatic void report_error(input string message);
    if (!reset_seen) return;
    error_count++;
    if (first_error == "") begin
      first_error = message;
    end
    $display("ERROR: apb: %s (t=%0t)", message, $time);
  endfunction

  // Address windows whose accesses may take up to table_wait_limit wait
  // states, the LBIST tables unless a testbench sets its own
  localparam int unsigned MaxSlowWindows = 8;
  int unsigned slow_windows = 2;
  addr_t slow_low[MaxSlowWindows] = '{WinGoldenBase, WinMaskBase, 0, 0, 0, 0, 0, 0};
  addr_t slow_high[MaxSlowWindows] = '{12'h5FF, 12'hFFF, 0, 0, 0, 0, 0, 0};

  function automatic bit is_table(input addr_t addr);
    for (int i = 0; i < slow_windows && i < MaxSlowWindows; i++) begin
      if (addr >= slow_low[i] && addr <= slow_high[i]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Request handed to the access process
  typedef struct {
    logic       write;
    addr_t      addr;
    data_t      wdata;
    logic [3:0] strb;
    logic       check_error;
    logic       expect_error;
    logic       check_data;
    data_t      expected;
    data_t      mask;
  } request_t;

  request_t request;
  bit request_valid = 1'b0;
  bit request_lock = 1'b0;
  data_t response_data;
  logic response_error;

  // Transfer state seen by the drop process
  bit transfer_active = 1'b0;
  bit transfer_dropped = 1'b0;
  bit drop_pending = 1'b0;

  // Release the bus at the reset, in two steps
  always @(negedge rst_ni) begin
    if (drop_at_reset && transfer_active) begin
      transfer_dropped = 1'b1;
      drop_pending = 1'b1;
      #(drop_delay);
      psel_o = 1'b0;
      penable_o = 1'b0;
      paddr_o = '0;
      pwdata_o = '0;
      pstrb_o = '0;
      #(pwrite_drop_delay);
      pwrite_o = 1'b0;
      drop_pending = 1'b0;
    end
  end

  // End a transfer that the drop process took over
  task automatic abandon(output data_t rdata, output logic slverr);
    wait (!drop_pending);
    transfer_active = 1'b0;
    dropped_count++;
    rdata  = 'x;
    slverr = 1'bx;
    if (verbose) $display("apb: transfer dropped at the reset (t=%0t)", $time);
  endtask

  // Every access runs in this one process, so its body is built once
  initial begin
    forever begin
      wait (request_valid);
      drive(request, response_data, response_error);
      request_valid = 1'b0;
    end
  end

  // One transfer with random idle cycles ahead of it
  task automatic drive(input request_t req, output data_t rdata, output logic slverr);
    int unsigned waits;
    int unsigned idle;
    bit exempt;

    idle = $urandom_range(idle_max, 0);
    repeat (idle) @(posedge clk_i);

    // Start on a clock edge, because a request can arrive at any time and the
    // block takes its inputs on the falling edge
    if (idle == 0 && $time - edge_time > DriveDelay) begin
      @(posedge clk_i);
    end

    // Setup phase, driven a little after the edge to stay clear of the sampling
    #(DriveDelay);
    transfer_active  = 1'b1;
    transfer_dropped = 1'b0;
    psel_o = 1'b1;
    penable_o = 1'b0;
    pwrite_o = req.write;
    paddr_o = req.addr;
    pwdata_o = req.write ? req.wdata : data_t'($urandom);
    pstrb_o = req.write ? req.strb : 4'h0;
    pprot_o = 3'($urandom);
    @(posedge clk_i);
    exempt = (release_edges < reset_release_edges) || !rst_ni;

    // Access phase
    #(DriveDelay);
    if (transfer_dropped) begin
      abandon(rdata, slverr);
      return;
    end
    penable_o = 1'b1;
    waits = 0;
    forever begin
      @(posedge clk_i);
      if (transfer_dropped) break;
      if (pready_i) begin
        break;
      end
      if (!rst_ni || release_edges <= reset_release_edges) begin
        exempt = 1'b1;
      end
      waits++;
      if (waits > stall_limit) begin
        report_error($sformatf("access to 0x%03h never completed", req.addr));
        break;
      end
    end
    if (transfer_dropped) begin
      abandon(rdata, slverr);
      return;
    end
    rdata  = prdata_i;
    slverr = pslverr_i;

    // A reset after the completing edge leaves the transfer done
    #(DriveDelay);
    if (transfer_dropped) begin
      wait (!drop_pending);
    end else begin
      psel_o = 1'b0;
      penable_o = 1'b0;
    end
    transfer_active = 1'b0;
    access_count++;

    // Check the wait states
    if (!exempt) begin
      if (is_table(req.addr)) begin
        if (waits > max_table_waits) max_table_waits = waits;
        if (waits > table_wait_limit) begin
          report_error($sformatf("table access 0x%03h took %0d wait states", req.addr, waits));
        end
      end else begin
        if (waits > max_register_waits) max_register_waits = waits;
        if (waits > register_wait_limit) begin
          report_error($sformatf("register access 0x%03h took %0d wait states", req.addr, waits));
        end
      end
    end

    // Check the response
    if (req.check_error && slverr !== req.expect_error) begin
      report_error($sformatf(
                   "%s 0x%03h: pslverr %0d, expected %0d",
                   req.write ? "write" : "read",
                   req.addr,
                   slverr,
                   req.expect_error
                   ));
    end
    if (req.check_data && (rdata & req.mask) !== (req.expected & req.mask)) begin
      report_error($sformatf(
                   "read 0x%03h: data 0x%08h, expected 0x%08h mask 0x%08h",
                   req.addr,
                   rdata,
                   req.expected,
                   req.mask
                   ));
    end
    if (verbose) begin
      $display("apb: %s 0x%03h data 0x%08h err %0d waits %0d", req.write ? "write" : "read ",
               req.addr, req.write ? req.wdata : rdata, slverr, waits);
    end
  endtask

  // Hand a request over and wait for its end
  task automatic issue(input request_t req, output data_t rdata, output logic slverr);
    while (request_lock) @(posedge clk_i);
    request_lock = 1'b1;
    request = req;
    request_valid = 1'b1;
    wait (!request_valid);
    rdata = response_data;
    slverr = response_error;
    request_lock = 1'b0;
  endtask

  task automatic access (input bit write, input addr_t addr, input data_t wdata,
                         input logic [3:0] strb, output data_t rdata, output logic slverr);
    request_t req;
    req = '{write, addr, wdata, strb, 1'b0, 1'b0, 1'b0, '0, '0};
    issue(req, rdata, slverr);
  endtask

  task automatic write(input addr_t addr, input data_t data, output logic slverr,
                       input logic [3:0] strb = 4'hF);
    data_t unused;
    access (1'b1, addr, data, strb, unused, slverr);
  endtask

  task automatic read(input addr_t addr, output data_t data, output logic slverr);
    access (1'b0, addr, '0, 4'h0, data, slverr);
  endtask

  // Write and check the error response
  task automatic write_check(input addr_t addr, input data_t data, input logic expect_error = 1'b0,
                             input logic [3:0] strb = 4'hF);
    request_t req;
    data_t rdata;
    logic slverr;
    req = '{1'b1, addr, data, strb, 1'b1, expect_error, 1'b0, '0, '0};
    issue(req, rdata, slverr);
  endtask

  // Read and compare the masked data and the error response
  task automatic read_expect(input addr_t addr, input data_t expected, input data_t mask = '1,
                             input logic expect_error = 1'b0);
    request_t req;
    data_t rdata;
    logic slverr;
    req = '{1'b0, addr, '0, 4'h0, 1'b1, expect_error, 1'b1, expected, mask};
    issue(req, rdata, slverr);
  endtask

  // Read a 64-bit value from two words
  task automatic read64(input addr_t addr, output logic [63:0] data);
    request_t req;
    data_t low;
    data_t high;
    logic slverr;
    req = '{1'b0, addr, '0, 4'h0, 1'b1, 1'b0, 1'b0, '0, '0};
    issue(req, low, slverr);
    req.addr = addr + 4;
    issue(req, high, slverr);
    data = {high, low};
  endtask

  task automatic write64(input addr_t addr, input logic [63:0] data);
    write_check(addr, data[31:0]);
    write_check(addr + 4, data[63:32]);
  endtask

  // Count edges after the reset release
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_edges <= 0;
    end else if (release_edges < 1000) begin
      release_edges <= release_edges + 1;
    end
  end

  // Check ready, error and read data timing
  always @(posedge clk_i) begin
    if ((!rst_ni || release_edges < reset_release_edges) && pready_i) begin
      report_error($sformatf("pready high during reset or in the %0d cycles after its release",
                             reset_release_edges));
    end
    if (pslverr_i && !pready_i) begin
      report_error("pslverr high without pready");
    end
    if (prdata_i != '0 && !(psel_o && penable_o && !pwrite_o && pready_i)) begin
      report_error($sformatf("prdata 0x%08h outside a completing read", prdata_i));
    end
  end

  // Check ready drops with the reset assertion
  always @(negedge rst_ni) begin
    #100ps;
    if (pready_i) begin
      report_error("pready high after the reset assertion");
    end
  end

endmodule
