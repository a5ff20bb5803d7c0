// Streaming-scan network gate-level reset from X

`timescale 1ns / 1ps

module kl_ssn_gls_xtb;

  localparam int unsigned NumNodes = 8;
  localparam int unsigned SlotWords = 6;
  localparam int unsigned ResetCycles = 40;
  localparam int unsigned ReleaseEdges = 6;
  localparam int unsigned ReadyEdge = 3;
  localparam int unsigned OwnEdges = 4;
  localparam int unsigned SourceTimeout = 100;
  localparam int unsigned SinkTimeout = 400;

  // Slot kinds and addresses
  localparam logic [3:0] KindRead = 4'h3;
  localparam logic [3:0] KindConfig = 4'h5;
  localparam logic [3:0] KindResult = 4'h8;
  localparam logic [3:0] AddrHost = 4'hF;

  // Host registers and node settings
  localparam logic [11:0] HostId = 12'h000;
  localparam logic [11:0] HostFlags = 12'h004;
  localparam logic [11:0] HostCredits = 12'h010;
  localparam logic [31:0] IdReset = 32'h4B53_0102;
  localparam logic [31:0] CreditsReset = 32'h0000_AAAA;
  localparam logic [15:0] SettingWaitLimit = 16'h0000;
  localparam logic [15:0] SettingGap = 16'h0001;

  // Chip TAP side during the run, changed once between two edges
  localparam logic [3:0] ChipShared = 4'b1010;
  localparam logic [3:0] ChipSharedFlipped = 4'b0101;
  localparam logic [NumNodes-1:0] ChipAccess = 8'hA5;
  localparam logic [NumNodes-1:0] ChipSeed = 8'h3C;
  localparam logic [NumNodes-1:0] InstTdo = 8'h96;

  // What the instance ports must show
  typedef enum int unsigned {
    PortNotChecked,
    PortChip,
    PortIdle
  } port_expect_e;

  // Ports, named as on kl_ssn_top so that .* connects them
  logic tck_i = 1'b0;
  logic rst_ni;
  logic test_en_i;
  logic ssn_en_i;
  logic src_valid_i;
  logic src_first_i;
  logic [15:0] src_data_i;
  logic src_ready_o;
  logic sink_valid_o;
  logic sink_first_o;
  logic [15:0] sink_data_o;
  logic err_o;
  logic chip_tdi_i;
  logic chip_capture_dr_i;
  logic chip_shift_dr_i;
  logic chip_update_dr_i;
  logic [NumNodes-1:0] chip_sel_access_i;
  logic [NumNodes-1:0] chip_sel_seed_i;
  logic [NumNodes-1:0] chip_tdo_o;
  logic [NumNodes-1:0] inst_tdi_o;
  logic [NumNodes-1:0] inst_capture_dr_o;
  logic [NumNodes-1:0] inst_shift_dr_o;
  logic [NumNodes-1:0] inst_update_dr_o;
  logic [NumNodes-1:0] inst_sel_access_o;
  logic [NumNodes-1:0] inst_sel_seed_o;
  logic [NumNodes-1:0] inst_tdo_i;

  kl_ssn_top u_dut (.*);

  // Test clock at 50 MHz
  always #10 tck_i = ~tck_i;

  // Results
  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic void report(input string name, input string value, input bit ok);
    if (ok) begin
      passed++;
    end else begin
      failed++;
    end
    $display("gls_ssn_xtb:   %-18s %-12s %s", name, value, ok ? "PASS" : "FAIL");
  endfunction

  // Show a vector in hex, or its count of unknown bits
  function automatic string vector_text(input logic [15:0] value, input int unsigned width);
    int unsigned unknown = 0;
    for (int i = 0; i < width; i++) begin
      if ($isunknown(value[i])) begin
        unknown++;
      end
    end
    if (unknown != 0) begin
      return $sformatf("%0d X", unknown);
    end
    if (width == 1) begin
      return $sformatf("%b", value[0]);
    end
    return width <= 8 ? $sformatf("%h", value[7:0]) : $sformatf("%h", value);
  endfunction

  // One output, known in every bit and, unless known_only, as expected
  function automatic void check_port(input string name, input logic [15:0] value,
                                     input logic [15:0] expected, input int unsigned width,
                                     input bit known_only);
    bit ok = 1'b1;
    for (int i = 0; i < width; i++) begin
      if ($isunknown(value[i]) || (!known_only && value[i] !== expected[i])) begin
        ok = 1'b0;
      end
    end
    report(name, vector_text(value, width), ok);
  endfunction

  function automatic int unsigned unknown_bits(input logic [127:0] value);
    int unsigned count = 0;
    for (int i = 0; i < 128; i++) begin
      if ($isunknown(value[i])) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic int unsigned unknown_outputs();
    return unknown_bits(
        {
          src_ready_o,
          sink_valid_o,
          sink_first_o,
          sink_data_o,
          err_o,
          chip_tdo_o,
          inst_tdi_o,
          inst_capture_dr_o,
          inst_shift_dr_o,
          inst_update_dr_o,
          inst_sel_access_o,
          inst_sel_seed_o
        }
    );
  endfunction

  // Check the instance ports against the chip TAP side or the node's idle flops
  function automatic void check_instance(input port_expect_e mode);
    logic [NumNodes-1:0] tdi;
    logic [NumNodes-1:0] capture_dr;
    logic [NumNodes-1:0] shift_dr;
    logic [NumNodes-1:0] update_dr;
    logic [NumNodes-1:0] sel_access;
    logic [NumNodes-1:0] sel_seed;
    int unsigned unknown;
    if (mode == PortNotChecked) begin
      unknown = unknown_bits(
          {
            inst_tdi_o,
            inst_capture_dr_o,
            inst_shift_dr_o,
            inst_update_dr_o,
            inst_sel_access_o,
            inst_sel_seed_o
          }
      );
      $display("gls_ssn_xtb:   %-18s %-12s not checked before the first edge", "inst_ outputs",
               $sformatf("%0d X", unknown));
      return;
    end
    tdi        = mode == PortChip ? {NumNodes{chip_tdi_i}} : '0;
    capture_dr = mode == PortChip ? {NumNodes{chip_capture_dr_i}} : '0;
    shift_dr   = mode == PortChip ? {NumNodes{chip_shift_dr_i}} : '0;
    update_dr  = mode == PortChip ? {NumNodes{chip_update_dr_i}} : '0;
    sel_access = mode == PortChip ? chip_sel_access_i : '0;
    sel_seed   = mode == PortChip ? chip_sel_seed_i : '0;
    check_port("inst_tdi_o", 16'(inst_tdi_o), 16'(tdi), NumNodes, 1'b0);
    check_port("inst_capture_dr_o", 16'(inst_capture_dr_o), 16'(capture_dr), NumNodes, 1'b0);
    check_port("inst_shift_dr_o", 16'(inst_shift_dr_o), 16'(shift_dr), NumNodes, 1'b0);
    check_port("inst_update_dr_o", 16'(inst_update_dr_o), 16'(update_dr), NumNodes, 1'b0);
    check_port("inst_sel_access_o", 16'(inst_sel_access_o), 16'(sel_access), NumNodes, 1'b0);
    check_port("inst_sel_seed_o", 16'(inst_sel_seed_o), 16'(sel_seed), NumNodes, 1'b0);
  endfunction

  // Check every output of kl_ssn_top
  // The sink word and first bit carry no meaning while sink_valid_o is low,
  // so only a known value is asked of them.
  function automatic void check_outputs(input string phase, input logic ready,
                                        input port_expect_e mode);
    $display("gls_ssn_xtb: %s", phase);
    check_port("src_ready_o", 16'(src_ready_o), 16'(ready), 1, 1'b0);
    check_port("sink_valid_o", 16'(sink_valid_o), 16'h0, 1, 1'b0);
    check_port("sink_first_o", 16'(sink_first_o), 16'h0, 1, 1'b1);
    check_port("sink_data_o", sink_data_o, 16'h0, 16, 1'b1);
    check_port("err_o", 16'(err_o), 16'h0, 1, 1'b0);
    check_port("chip_tdo_o", 16'(chip_tdo_o), 16'(inst_tdo_i), NumNodes, 1'b0);
    check_instance(mode);
  endfunction

  // Drive the chip TAP side, TDI and the shared decodes first
  task automatic drive_chip(input logic [3:0] shared, input logic [NumNodes-1:0] access,
                            input logic [NumNodes-1:0] seed, input logic [NumNodes-1:0] tdo);
    {chip_tdi_i, chip_capture_dr_i, chip_shift_dr_i, chip_update_dr_i} = shared;
    chip_sel_access_i = access;
    chip_sel_seed_i = seed;
    inst_tdo_i = tdo;
  endtask

  // Six words packed into one vector, word 0 in the low bits
  typedef logic [16*SlotWords-1:0] slot_t;

  function automatic slot_t make_slot(input logic [3:0] kind, input logic [3:0] addr,
                                      input logic [15:0] tag, input logic [63:0] data);
    return {data, tag, 8'h00, kind, addr};
  endfunction

  // Send one slot through the source port
  // Each word is driven just after a rising edge. src_ready_o moves only on
  // rising edges, so it is sampled at the falling edge before the one that
  // takes the word.
  task automatic send_slot(input slot_t slot, output bit timed_out);
    int unsigned waits;
    timed_out = 1'b0;
    @(posedge tck_i);
    #1;
    for (int unsigned w = 0; w < SlotWords; w++) begin
      src_valid_i = 1'b1;
      src_first_i = w == 0;
      src_data_i = slot[16*w+:16];
      waits = 0;
      forever begin
        @(negedge tck_i);
        if (src_ready_o === 1'b1) begin
          break;
        end
        waits++;
        if (waits > SourceTimeout) begin
          timed_out = 1'b1;
          break;
        end
      end
      @(posedge tck_i);
      #1;
      if (timed_out) begin
        break;
      end
    end
    src_valid_i = 1'b0;
    src_first_i = 1'b0;
    src_data_i  = '0;
  endtask

  // Take the next response slot from the sink, checking its framing
  task automatic receive_slot(output slot_t slot, output bit framed, output bit timed_out);
    int unsigned waits = 0;
    slot = '0;
    framed = 1'b1;
    timed_out = 1'b0;
    forever begin
      @(negedge tck_i);
      if (sink_valid_o === 1'b1 && sink_first_o === 1'b1) begin
        break;
      end
      if (sink_valid_o !== 1'b0 || $isunknown(sink_first_o) || $isunknown(sink_data_o)) begin
        framed = 1'b0;
      end
      waits++;
      if (waits > SinkTimeout) begin
        timed_out = 1'b1;
        return;
      end
    end
    slot[15:0] = sink_data_o;
    for (int unsigned w = 1; w < SlotWords; w++) begin
      @(negedge tck_i);
      if (sink_valid_o !== 1'b1 || sink_first_o !== 1'b0) begin
        framed = 1'b0;
      end
      slot[16*w+:16] = sink_data_o;
    end
  endtask

  // Send one request and compare the one response it must bring
  task automatic exchange(input string name, input slot_t request, input slot_t expected);
    slot_t response;
    bit framed;
    bit timed_out;
    send_slot(request, timed_out);
    if (timed_out) begin
      report(name, "no src_ready", 1'b0);
      return;
    end
    receive_slot(response, framed, timed_out);
    if (timed_out) begin
      report(name, "no response", 1'b0);
    end else begin
      report(name, $sformatf("%h", response), framed && response === expected);
      if (response !== expected) begin
        $display("gls_ssn_xtb:   %-18s %h", "expected", expected);
      end
    end
  endtask

  // READ of a host register, answered with RESULT from the host
  task automatic read_host(input string name, input logic [11:0] address, input logic [31:0] value);
    logic [15:0] tag;
    slot_t request;
    slot_t expected;
    tag = {4'h0, address};
    request = make_slot(KindRead, AddrHost, tag, '0);
    expected = make_slot(KindResult, AddrHost, tag | 16'h4000, 64'(value));
    exchange(name, request, expected);
  endtask

  // CONFIG of a node setting, answered with RESULT from the node
  task automatic config_node(input string name, input logic [3:0] node, input logic [15:0] setting,
                             input logic [15:0] value);
    slot_t request;
    slot_t expected;
    request  = make_slot(KindConfig, node, setting, 64'(value));
    expected = make_slot(KindResult, node, setting | 16'h8000, 64'(value));
    exchange(name, request, expected);
  endtask

  initial begin
    int unsigned ready_edge;
    int unsigned release_unknown;

    $display("gls_ssn_xtb: netlist of kl_ssn_top from X, no initial values");

    // Hold the inputs idle with the network reset unknown
    test_en_i = 1'b0;
    ssn_en_i = 1'b0;
    src_valid_i = 1'b0;
    src_first_i = 1'b0;
    src_data_i = '0;
    drive_chip(ChipShared, ChipAccess, ChipSeed, InstTdo);
    rst_ni = 1'bx;
    repeat (4) @(negedge tck_i);
    $display("gls_ssn_xtb: before reset, %0d of %0d output bits unknown", unknown_outputs(),
             4 + 16 + 7 * NumNodes);

    // Assert the reset between edges and look before the next edge
    #2;
    rst_ni = 1'b0;
    #0.5;
    check_outputs("reset asserted, before a tck edge", 1'b0, PortNotChecked);

    // The instance ports must follow the chip TAP from the first edge on
    @(posedge tck_i);
    #1;
    check_outputs("first tck edge in reset", 1'b0, PortChip);

    // Change the chip TAP side between edges
    #2;
    drive_chip(ChipSharedFlipped, ~ChipAccess, ~ChipSeed, ~InstTdo);
    #0.5;
    check_outputs("chip TAP side changed between edges", 1'b0, PortChip);
    drive_chip(ChipShared, ChipAccess, ChipSeed, InstTdo);

    // Hold the reset
    repeat (ResetCycles) @(negedge tck_i);
    check_outputs($sformatf("reset held for %0d tck cycles", ResetCycles), 1'b0, PortChip);

    // Release and follow the synchronizer edge by edge
    rst_ni = 1'b1;
    ready_edge = 0;
    release_unknown = 0;
    for (int unsigned edge_count = 1; edge_count <= ReleaseEdges; edge_count++) begin
      @(posedge tck_i);
      #1;
      release_unknown += unknown_outputs();
      if (ready_edge == 0 && src_ready_o === 1'b1) begin
        ready_edge = edge_count;
      end
    end
    $display("gls_ssn_xtb: the first %0d edges after the release", ReleaseEdges);
    report("src_ready_o rise", $sformatf("edge %0d", ready_edge), ready_edge == ReadyEdge);
    report("unknown output bits", $sformatf("%0d", release_unknown), release_unknown == 0);
    @(negedge tck_i);
    check_outputs($sformatf("reset released for %0d tck cycles", ReleaseEdges), 1'b1, PortChip);

    // Read host registers and set two nodes over the ring
    $display("gls_ssn_xtb: first requests over the ring, network off");
    read_host("host ID", HostId, IdReset);
    read_host("host FLAGS", HostFlags, 32'h0);
    read_host("host CREDITS", HostCredits, CreditsReset);
    config_node("node 0 GAP", 4'h0, SettingGap, 16'd8);
    config_node("node 7 WAIT_LIMIT", 4'h7, SettingWaitLimit, 16'd4096);
    repeat (2) @(negedge tck_i);
    check_outputs("after the requests", 1'b1, PortChip);

    // Turn the network on, the nodes take their ports with idle flops
    ssn_en_i = 1'b1;
    repeat (OwnEdges) @(negedge tck_i);
    check_outputs($sformatf("network on for %0d tck cycles", OwnEdges), 1'b1, PortIdle);

    // Turn it off again, the ports go back to the chip TAP
    ssn_en_i = 1'b0;
    repeat (OwnEdges) @(negedge tck_i);
    check_outputs($sformatf("network off for %0d tck cycles", OwnEdges), 1'b1, PortChip);

    $display("gls_ssn_xtb: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
