// Shared steps of the network tests

// LBIST STATUS bits and values
localparam int unsigned LbistStDone = 1;
localparam int unsigned LbistStSeedOverrun = 13;
localparam logic [31:0] LbistStatusPassed = 32'h6;
localparam logic [31:0] LbistCtrlStart = 32'h1;

// LBIST model calls, kept in a class so that the simulator builds the body once
class lbist_model;
  static function void predict(input run_cfg_t cfg, output signature_t signatures[$]);
    predict_hold_signatures(cfg, signatures);
  endfunction
endclass

// Queue a request with its expected responses and return its number
function automatic int unsigned send(input slot_t slot, input string label = "",
                                     input answer_t answer = answer_ok());
  int unsigned id = ssn.request(slot, label, answer);
  u_src.push_slot(slot);
  return id;
endfunction

// Wait until the source is empty and every expected response has shown
task automatic wait_quiet(input string label, input longint unsigned limit = 20_000);
  longint unsigned start = cycle;
  while (ssn.outstanding() != 0 || u_src.backlog() != 0) begin
    @(posedge tck);
    if (cycle - start > limit) begin
      check(1'b0, $sformatf("%s: %0d responses still owed after %0d tck cycles", label,
                            ssn.outstanding(), limit));
      return;
    end
  end
endtask

// Wait for every response of one request
task automatic wait_request(input int unsigned id, input string label,
                            input longint unsigned limit = 20_000);
  longint unsigned start = cycle;
  while (ssn.pending(id) != 0) begin
    @(posedge tck);
    if (cycle - start > limit) begin
      check(1'b0, $sformatf("%s: no answer after %0d tck cycles", label, limit));
      return;
    end
  end
endtask

// Read data of a matched RESULT
function automatic logic [31:0] result_data(input int unsigned id, input int unsigned index = 0);
  slot_t slot = ssn.response_of(id, index);
  return slot.data[31:0];
endfunction

// Host reg_addr access, waiting for its RESULT
task automatic host_read(input logic [11:0] reg_addr, output logic [31:0] value);
  int unsigned id = send(read_slot(AddrHost, reg_addr), $sformatf("host read 0x%03h", reg_addr));
  wait_request(id, $sformatf("host read 0x%03h", reg_addr));
  value = result_data(id);
endtask

task automatic host_write(input logic [11:0] reg_addr, input logic [31:0] value);
  int unsigned id = send(write_slot(AddrHost, reg_addr, value), $sformatf(
                         "host write 0x%03h", reg_addr));
  wait_request(id, $sformatf("host write 0x%03h", reg_addr));
endtask

// Check err_o against the flags the model holds
task automatic check_err(input string label);
  repeat (2) @(posedge tck);
  check(err === ssn.err_expected(), $sformatf("%s: err_o %b, flags expected 0x%02h", label, err,
                                              ssn.flags));
endtask

// Bring up every domain, with the network on or off
task automatic power_on(input bit network_on = 1'b1);
  ssn_en = 1'b0;
  test_en = 1'b0;

  // Pass a high level through every reset synchronizer first
  rst_n = 1'b1;
  core_rst_n = '1;
  trst_n = '1;
  repeat (3) @(posedge tck);

  // Assert every reset
  @(negedge tck);
  rst_n = 1'b0;
  core_rst_n = '0;
  trst_n = '0;
  ssn.reset();
  u_src.flush();
  repeat (8) @(negedge tck);
  check(inst_capture_dr == '0 && inst_shift_dr == '0 && inst_update_dr == '0 &&
            inst_sel_access == '0 && inst_sel_seed == '0 && inst_tdi == '0,
        "instance ports not idle during the network reset");
  check(!src_ready && !sink_valid, "src_ready_o or sink_valid_o high during the network reset");
  check(!err, "err_o high during the network reset");

  // Release them together
  trst_n = '1;
  core_rst_n = '1;
  rst_n = 1'b1;
  repeat (8) @(posedge tck);
  ssn_en = network_on;
  if (network_on) $display("power-on: resets released, network on");
  else $display("power-on: resets released, network off");
endtask

// LBIST reg_addr access through one node, checked against the answer
function automatic int unsigned lbist_write(input int unsigned node, input logic [11:0] reg_addr,
                                            input logic [31:0] value,
                                            input logic [1:0] code = CodeOk);
  return send(write_slot(4'(node), reg_addr, value), $sformatf(
              "write 0x%03h of node %0d", reg_addr, node), answer_code(code));
endfunction

function automatic int unsigned lbist_read(input int unsigned node, input logic [11:0] reg_addr,
                                           input logic [31:0] expected,
                                           input logic [31:0] mask = '1);
  return send(read_slot(4'(node), reg_addr), $sformatf("read 0x%03h of node %0d", reg_addr, node),
              answer_read(expected, mask));
endfunction
