// Resets, the network enable and the hand-over

// Bounds and values the reset tests rely on
localparam int unsigned TransferEdges = 65;
localparam int unsigned SlotWaitMax = FrameSlots * SlotWords;
localparam int unsigned ReleaseReadyCycle = 3;
localparam int unsigned ReleaseHeaderCycle = 3;
localparam int unsigned AccessPendingBit = 32;
localparam int unsigned AccessValidBit = 45;

// Offset step of the reset sweeps, +sweep_step=N on the command line
int unsigned sweep_step = 1;
initial void'($value$plusargs("sweep_step=%d", sweep_step));

// Instance ports as the instances sample them
bit port_watch_stable = 1'b0;
longint unsigned port_edge = 0;
time port_edge_time = 0;
logic [5:0] port_snapshot[NumInst];
bit port_snapshot_valid = 1'b0;

bit xfer_on[NumInst];
bit xfer_seed[NumInst];
int unsigned xfer_shifts[NumInst];
logic [63:0] xfer_status[NumInst];
logic [63:0] xfer_data[NumInst];

int unsigned seed_captures[NumInst];
int unsigned access_captures[NumInst];
int unsigned seed_ends[NumInst];
int unsigned access_ends[NumInst];
int unsigned seed_updates_seen[NumInst];
int unsigned access_updates_seen[NumInst];
logic [63:0] seed_status_last[NumInst];
logic [63:0] access_status_last[NumInst];
logic [63:0] seed_update_value[NumInst];
logic [63:0] access_update_value[NumInst];
longint unsigned capture_edge[NumInst];
longint unsigned update_edge[NumInst];

initial begin
  for (int unsigned k = 0; k < NumInst; k++) begin
    xfer_on[k] = 1'b0;
    xfer_seed[k] = 1'b0;
    xfer_shifts[k] = 0;
    seed_captures[k] = 0;
    access_captures[k] = 0;
    seed_ends[k] = 0;
    access_ends[k] = 0;
    seed_updates_seen[k] = 0;
    access_updates_seen[k] = 0;
    capture_edge[k] = 0;
    update_edge[k] = 0;
  end
end

function automatic logic [5:0] port_bits(input int unsigned node);
  return {inst_tdi[node], inst_capture_dr[node], inst_shift_dr[node], inst_update_dr[node],
          inst_sel_access[node], inst_sel_seed[node]};
endfunction

function automatic bit port_idle();
  return inst_tdi == '0 && inst_capture_dr == '0 && inst_shift_dr == '0 &&
      inst_update_dr == '0 && inst_sel_access == '0 && inst_sel_seed == '0;
endfunction

// Follow every transfer and check the update rule at the port
always @(posedge tck) begin
  port_edge++;
  port_edge_time = $time;
  for (int unsigned k = 0; k < NumInst; k++) begin
    logic [5:0] bits;
    bit selected;
    bit chip_scan;
    bits = port_bits(k);
    selected = inst_sel_access[k] || inst_sel_seed[k];
    chip_scan = u_chip_tap.scan_valid && chip_target == k;

    // Values just before this edge must be those seen just after the last one
    if (port_watch_stable && port_snapshot_valid && bits !== port_snapshot[k]) begin
      check(1'b0, $sformatf("node %0d: inst_ outputs %b after edge %0d but %b before the next", k,
                            port_snapshot[k], port_edge - 1, bits));
    end

    if (inst_capture_dr[k] && selected) begin
      xfer_on[k] = 1'b1;
      xfer_seed[k] = inst_sel_seed[k];
      xfer_shifts[k] = 0;
      capture_edge[k] = port_edge;
      if (inst_sel_seed[k]) seed_captures[k]++;
      else access_captures[k]++;
    end else if (inst_shift_dr[k] && selected && xfer_on[k]) begin
      if (xfer_shifts[k] < TdrWidth) begin
        xfer_status[k][xfer_shifts[k]] = inst_tdo[k];
        xfer_data[k][xfer_shifts[k]] = inst_tdi[k];
      end
      xfer_shifts[k]++;
      if (xfer_shifts[k] == TdrWidth) begin
        if (xfer_seed[k]) begin
          seed_status_last[k] = xfer_status[k];
          seed_ends[k]++;
        end else begin
          access_status_last[k] = xfer_status[k];
          access_ends[k]++;
        end
      end
    end else if (inst_update_dr[k] && selected) begin
      check(xfer_on[k] && xfer_shifts[k] == TdrWidth && xfer_seed[k] == inst_sel_seed[k],
            $sformatf("node %0d: update after %0d shift edges", k, xfer_shifts[k]));
      // A node updates only after its own capture allowed it
      if (!chip_scan && xfer_seed[k]) begin
        check(!xfer_status[k][0] && 32'(xfer_status[k][9:3]) < FifoDepth, $sformatf(
              "node %0d: seed update after a capture showing PENDING %b level %0d", k,
              xfer_status[k][0], xfer_status[k][9:3]));
      end else if (!chip_scan) begin
        check(!xfer_status[k][AccessPendingBit], $sformatf(
              "node %0d: access update after a capture showing PENDING 1", k));
      end
      if (inst_sel_seed[k]) begin
        seed_updates_seen[k]++;
        seed_update_value[k] = xfer_data[k];
      end else begin
        access_updates_seen[k]++;
        access_update_value[k] = xfer_data[k];
      end
      update_edge[k] = port_edge;
      xfer_on[k] = 1'b0;
    end
  end

  // Take the values just after the edge
  #1ps;
  for (int unsigned k = 0; k < NumInst; k++) port_snapshot[k] = port_bits(k);
  port_snapshot_valid = 1'b1;
end

// No instance input may move between tck edges
always @(inst_tdi, inst_capture_dr, inst_shift_dr, inst_update_dr, inst_sel_access, inst_sel_seed) begin
  if (port_watch_stable && $time != port_edge_time) begin
    check(1'b0, $sformatf("inst_ outputs changed at t=%0t, between tck edges", $time));
  end
end

// Step to 1 ps after the next rising edge
task automatic at_edge();
  @(posedge tck);
  #1ps;
endtask

// Wait for the next capture of one TDR of a node
task automatic wait_capture(input int unsigned node, input bit seed, input string label,
                            input longint unsigned limit = 6000);
  int unsigned start_count = seed ? seed_captures[node] : access_captures[node];
  longint unsigned start = port_edge;
  while ((seed ? seed_captures[node] : access_captures[node]) == start_count) begin
    at_edge();
    if (port_edge - start > limit) begin
      check(1'b0, $sformatf("%s: no capture at node %0d in %0d edges", label, node, limit));
      return;
    end
  end
endtask

task automatic wait_update(input int unsigned node, input bit seed, input string label,
                           input longint unsigned limit = 6000);
  int unsigned start_count = seed ? seed_updates_seen[node] : access_updates_seen[node];
  longint unsigned start = port_edge;
  while ((seed ? seed_updates_seen[node] : access_updates_seen[node]) == start_count) begin
    at_edge();
    if (port_edge - start > limit) begin
      check(1'b0, $sformatf("%s: no update at node %0d in %0d edges", label, node, limit));
      return;
    end
  end
endtask

// Wait until a seed transfer after the last seed update shows PENDING 0
task automatic wait_seed_confirmed(input int unsigned node, input string label);
  longint unsigned start = port_edge;
  int unsigned ends = seed_ends[node];
  while (seed_ends[node] == ends || seed_status_last[node][0]) begin
    if (seed_ends[node] != ends) ends = seed_ends[node];
    at_edge();
    if (port_edge - start > 6000) begin
      check(1'b0, $sformatf("%s: seed of node %0d never confirmed", label, node));
      return;
    end
  end
  repeat (4) at_edge();
endtask

// Word for the progress line of one sweep step
function automatic string verdict(input int unsigned errors_before);
  string word = "ok";
  if (check_errors + ssn.error_count != errors_before) word = "FAILED";
  return word;
endfunction

// Captured counters
function automatic int unsigned seed_count_seen(input int unsigned node);
  return 32'(seed_status_last[node][52:32]);
endfunction

// Expectations that the model does not make itself
function automatic void node_seed_error(input int unsigned id, input int unsigned node,
                                          input logic [3:0] code, input logic [15:0] sequence_number,
                                          input string label);
  ssn.push(id, 4'(node), KindError, error_tag(code, KindSeed, 4'(node)), '1,
           {48'h0, sequence_number}, '1, label);
endfunction

// Send a node request whose code and data are checked by the test
function automatic int unsigned send_open(input slot_t slot, input string label);
  int unsigned node = 32'(slot.addr);
  int unsigned id = send(slot, label, answer_read(32'h0, 32'h0));
  int unsigned last = ssn.node_queue[node].size() - 1;
  ssn.node_queue[node][last].tag_mask = 16'hCFFF;
  ssn.node_queue[node][last].data_mask = '0;
  return id;
endfunction

function automatic logic [1:0] result_code(input int unsigned id);
  slot_t slot = ssn.response_of(id);
  return slot.tag[13:12];
endfunction

function automatic string code_name(input logic [1:0] code);
  case (code)
    CodeOk: return "OK";
    CodeSlverr: return "SLVERR";
    CodeDropped: return "DROPPED";
    default: return "TIMEOUT";
  endcase
endfunction

// Pulse the core or TAP reset of one instance, starting now
task automatic core_reset(input int unsigned node, input int unsigned cycles);
  core_rst_n[node] = 1'b0;
  repeat (cycles) at_edge();
  core_rst_n[node] = 1'b1;
endtask

task automatic tap_reset(input int unsigned node, input int unsigned cycles);
  trst_n[node] = 1'b0;
  repeat (cycles) at_edge();
  trst_n[node] = 1'b1;
endtask

// Assert the network reset at a phase after the edge just passed
task automatic net_reset_assert(input int unsigned phase_ps, input string label);
  if (phase_ps > 1) #((phase_ps - 1) * 1ps);
  rst_n = 1'b0;
  ssn.reset();
  u_src.flush();

  // Check the ports from the first edge on
  for (int unsigned n = 0; n < 3; n++) begin
    at_edge();
    check(port_idle(), $sformatf("%s: inst_ outputs not idle %0d edges after the reset", label,
                                 n + 1));
    check(!src_ready && !sink_valid, $sformatf("%s: source or sink active in the reset", label));
  end
endtask

// Check when the host starts after the release just made
task automatic release_timing(input string label);
  int unsigned ready_cycle = 0;
  int unsigned header_cycle = 0;
  for (int unsigned n = 1; n <= 6; n++) begin
    at_edge();
    if (ready_cycle == 0 && src_ready) ready_cycle = n;
`ifndef KL_SSN_GATE_LEVEL
    if (header_cycle == 0 && u_dut.ring[0].first) header_cycle = n;
`endif
  end
  check(ready_cycle == ReleaseReadyCycle, $sformatf(
        "%s: src_ready_o first high in cycle %0d after the release, expected %0d", label,
        ready_cycle, ReleaseReadyCycle));
`ifndef KL_SSN_GATE_LEVEL
  check(header_cycle == ReleaseHeaderCycle, $sformatf(
        "%s: first header in cycle %0d after the release, expected %0d", label, header_cycle,
        ReleaseHeaderCycle));
`endif
endtask

// Release the network reset at mid-cycle and check when the host starts
task automatic net_reset_release(input string label);
  @(negedge tck);
  rst_n = 1'b1;
  release_timing(label);
endtask

// Toggle the access select of the chip TAP side at every falling edge while
// the chip TAP is idle. No node output moves between rising edges, so an
// instance select that toggles with it shows that the port is at the chip TAP.
bit chip_marked = 1'b0;
logic [NumInst-1:0] chip_marker_bits = '0;
bit port_follows[NumInst];

task automatic chip_marker(input bit on);
  if (on) begin
    chip_marker_bits = '0;
    force chip_sel_access = chip_marker_bits;
  end else begin
    release chip_sel_access;
  end
  chip_marked = on;
endtask

always @(negedge tck) begin
  if (chip_marked) chip_marker_bits = chip_marker_bits ^ (NumInst'(1) << chip_target);
  #1ps;
  for (int unsigned k = 0; k < NumInst; k++) begin
    port_follows[k] = chip_marked && inst_sel_access[k] !== port_snapshot[k][1];
  end
end

// Step past the next falling edge and its port check
task automatic half_cycle();
  @(negedge tck);
  #2ps;
endtask

function automatic bit port_at_chip(input int unsigned node);
  return port_follows[node];
endfunction

// Chip TAP read of the LBIST ID while the network is off
task automatic chip_read_id(input string label);
  int unsigned errors = u_chip_tap.error_count;
  chip_marker(1'b0);
  u_chip_tap.read_expect(RegId, BlockId);
  check(u_chip_tap.error_count == errors, $sformatf(
        "%s: chip TAP read of the ID of instance %0d failed", label, chip_target));
  chip_marker(1'b1);
endtask

// Drop ssn_en_i now and count edges until the port reaches the chip TAP
task automatic ssn_off(input int unsigned node, input string label, output longint unsigned edges);
  longint unsigned fall_edge;
  longint unsigned gap = 64'(ssn.node_gap[node]);
  longint unsigned bound = 2 * (64'(TransferEdges) + gap) + 64'(TransferEdges + SlotWaitMax);
  longint unsigned spec_bound = 2 * (64'(TransferEdges) + gap) +
      64'(ssn.node_wait_limit[node]) + 64'(TransferEdges);
  @(negedge tck);
  ssn_en = 1'b0;
  fall_edge = port_edge + 1;
  half_cycle();
  while (!port_at_chip(node)) begin
    half_cycle();
    if (port_edge - fall_edge > spec_bound + SlotWaitMax) break;
  end
  edges = port_edge - fall_edge;
  check(port_at_chip(node), $sformatf("%s: port of node %0d not handed over", label, node));
  check(edges <= spec_bound + SlotWaitMax, $sformatf(
        "%s: hand-over took %0d edges, bound %0d", label, edges, spec_bound + SlotWaitMax));
  check(edges <= bound, $sformatf(
        "%s: hand-over took %0d edges with PENDING clearing, bound %0d", label, edges, bound));
  $display("%s: port handed to the chip TAP %0d edges after ssn_en_i fell", label, edges);
endtask

// Raise ssn_en_i and count edges to the port change and the first capture
task automatic ssn_on(input int unsigned node, input string label, input bit work_waiting,
                      output longint unsigned edges);
  longint unsigned rise_edge;
  longint unsigned change_edge;
  int unsigned captures = seed_captures[node] + access_captures[node];
  @(negedge tck);
  ssn_en = 1'b1;
  rise_edge = port_edge + 1;
  half_cycle();
  while (port_at_chip(node)) begin
    half_cycle();
    if (port_edge - rise_edge > 1000) break;
  end
  change_edge = port_edge;
  edges = change_edge - rise_edge;
  check(!port_at_chip(node), $sformatf("%s: node %0d did not take the port back", label, node));
  if (!work_waiting) return;
  while (seed_captures[node] + access_captures[node] == captures) begin
    at_edge();
    if (port_edge - change_edge > 1000) break;
  end
  check(capture_edge[node] == change_edge + 2, $sformatf(
        "%s: port changed on edge %0d, first capture sampled on edge %0d, expected %0d", label,
        change_edge, capture_edge[node], change_edge + 2));
  $display("%s: port back %0d edges after ssn_en_i rose, capture %0d edges after the change",
           label, edges, capture_edge[node] - change_edge);
endtask

// LBIST run from two TAP seeds, checked against the model
task automatic seed_run_check(input int unsigned node, input logic [63:0] seed_a,
                              input logic [63:0] seed_b, input string label);
  run_cfg_t cfg = run_cfg_default();
  signature_t sigs[$];
  signature_t last;
  int unsigned id;
  logic [31:0] status = '0;
  logic [31:0] mode = '0;

  // Two seeds, one interval
  cfg.chain_len = 4;
  cfg.pattern_count = 4;
  cfg.interval_len = 4;
  cfg.seed_source = SeedTap;
  cfg.diag_mode = DiagDump;
  cfg.seed_count = 2;
  cfg.reseed_start = 2;
  cfg.reseed_period = 1;
  cfg.seeds.push_back(seed_a);
  cfg.seeds.push_back(seed_b);
  lbist_model::predict(cfg, sigs);
  last = sigs[sigs.size()-1];
  chain_len[node] = cfg.chain_len;
  mode[1:0] = cfg.shift_rate;
  mode[2] = cfg.capture_mode;
  mode[3] = cfg.seed_source;
  mode[4] = cfg.diag_mode;
  mode[9:8] = cfg.se_settle[1:0];

  // Program and start
  void'(lbist_write(node, RegMode, mode));
  void'(lbist_write(node, RegChainLen, cfg.chain_len));
  void'(lbist_write(node, RegPatternCount, cfg.pattern_count));
  void'(lbist_write(node, RegIntervalLen, cfg.interval_len));
  void'(lbist_write(node, RegReseedStart, cfg.reseed_start));
  void'(lbist_write(node, RegReseedPeriod, cfg.reseed_period));
  void'(lbist_write(node, RegSeedCount, cfg.seed_count));
  void'(lbist_write(node, RegCtrl, LbistCtrlStart));
  wait_quiet({label, " run setup"});

  // Poll until done
  for (int unsigned poll = 0; poll < 20 && !status[LbistStDone]; poll++) begin
    /*verilator unroll_disable*/
    id = lbist_read(node, RegStatus, 32'h0, 32'h0);
    wait_request(id, {label, " STATUS"});
    status = result_data(id);
  end
  check(status == LbistStatusPassed, $sformatf("%s: STATUS 0x%08h after the run", label, status));
  void'(lbist_read(node, RegLastSigLo, last[31:0]));
  void'(lbist_read(node, RegLastSigHi, last[63:32]));
  wait_quiet({label, " signature"});
  $display("%s: run from the cut seed gave signature %016h as the model", label, last);
endtask

// One seed transfer cut by the network reset
task automatic seed_cut(input int unsigned node, input int unsigned offset,
                        input int unsigned phase_ps, input bit run_check, inout int unsigned sequence_number);
  string label = $sformatf("seed cut at %0d + %0d ps", offset, phase_ps);
  logic [63:0] seed_a = {$urandom, $urandom};
  logic [63:0] seed_b = {$urandom, $urandom};
  int unsigned old_count;
  int unsigned updates;
  bit arrived;

  // Empty the FIFO, then deliver seed A
  core_reset(node, 2);
  void'(send(seed_slot(4'(node), 16'(sequence_number++), seed_a), {label, " seed A"}));
  wait_update(node, 1'b1, label);
  check(seed_update_value[node] == seed_a, $sformatf("%s: seed A shifted as %016h", label,
                                                    seed_update_value[node]));
  wait_seed_confirmed(node, label);
  old_count = seed_count_seen(node);

  // Cut seed B at the offset
  updates = seed_updates_seen[node];
  void'(send(seed_slot(4'(node), 16'(sequence_number++), seed_b), {label, " seed B"}));
  wait_capture(node, 1'b1, label);
  repeat (offset) at_edge();
  net_reset_assert(phase_ps, label);
  arrived = seed_updates_seen[node] != updates;
  check(arrived == (offset >= TransferEdges - 1), $sformatf(
        "%s: instance saw %0d seed updates", label, seed_updates_seen[node] - updates));
  if (arrived) begin
    check(seed_update_value[node] == seed_b, $sformatf("%s: seed B shifted as %016h, sent %016h",
                                                      label, seed_update_value[node], seed_b));
  end

  // Read the counters first thing after the release
  void'(lbist_read(node, RegTapSeedCount, old_count + 32'(arrived)));
  void'(lbist_read(node, RegSeedFifo, old_count + 32'(arrived)));
  net_reset_release(label);
  wait_quiet(label);
  if (run_check && arrived) seed_run_check(node, seed_a, seed_b, label);
endtask

task automatic test_net_reset_seed_sweep();
  int unsigned node = 2;
  int unsigned sequence_number = 16'h2000;
  int unsigned errors;
  int unsigned phase_offsets[5] = '{1, 32, 63, 64, 65};
  int unsigned phases_ps[4] = '{1000, 4000, 16000, 19000};

  set_watchdog(150_000);
  power_on();
  port_watch_stable = 1'b1;

  // Clear mask set 0 and range descriptor 0 for the check runs
  for (int unsigned b = 0; b < 8; b++) void'(lbist_write(node, WinMaskBase + 12'(4 * b), 32'h0));
  for (int unsigned b = 0; b < 5; b++) void'(lbist_write(node, WinMaskBase + 12'(32 + 4 * b), 32'h0));
  void'(lbist_write(node, WinMaskBase + 12'h400, 32'h0));
  wait_quiet("mask table");

  // Every offset at mid-cycle, the check run at the update and after it
  for (int unsigned offset = 0; offset <= 75; offset += sweep_step) begin
    /*verilator unroll_disable*/
    errors = check_errors + ssn.error_count;
    seed_cut(node, offset, 10_000, offset inside {64, 70}, sequence_number);
    $display("net_reset_seed_sweep: offset %0d, %s", offset,
             verdict(errors));
  end

  // Phases between the edges
  foreach (phase_offsets[i]) begin
    /*verilator unroll_disable*/
    foreach (phases_ps[j]) begin
      /*verilator unroll_disable*/
      errors = check_errors + ssn.error_count;
      seed_cut(node, phase_offsets[i], phases_ps[j], 1'b0, sequence_number);
      $display("net_reset_seed_sweep: offset %0d phase %0d ps, %s", phase_offsets[i], phases_ps[j],
               verdict(errors));
    end
  end
endtask

// One CHAIN_LEN write cut by the network reset
task automatic write_cut(input int unsigned node, input int unsigned offset,
                         input int unsigned phase_ps, inout logic [31:0] value,
                         inout logic [31:0] count);
  string label = $sformatf("write cut at %0d + %0d ps", offset, phase_ps);
  logic [31:0] next_value = 32'(10 + (value + 37) % 500);
  int unsigned updates = access_updates_seen[node];
  int unsigned count_id;
  bit arrived;

  void'(lbist_write(node, RegChainLen, next_value));
  wait_capture(node, 1'b0, label);
  repeat (offset) at_edge();
  net_reset_assert(phase_ps, label);
  arrived = access_updates_seen[node] != updates;
  check(arrived == (offset >= TransferEdges - 1), $sformatf(
        "%s: instance saw %0d access updates", label, access_updates_seen[node] - updates));

  // The register and the counter agree with what the instance took
  if (arrived) value = next_value;
  void'(lbist_read(node, RegChainLen, value));
  count_id = lbist_read(node, RegTapCmdCount, count + 2 + 32'(arrived), 32'hFFFF);
  net_reset_release(label);
  wait_quiet(label);
  count = result_data(count_id);
endtask

task automatic test_net_reset_access_sweep();
  int unsigned node = 3;
  int unsigned errors;
  int unsigned id;
  int unsigned late_offsets[7] = '{90, 110, 125, 126, 127, 130, 140};
  int unsigned phase_offsets[3] = '{63, 64, 65};
  int unsigned phases_ps[2] = '{1000, 19000};
  logic [31:0] value = 32'h1;
  logic [31:0] count;

  set_watchdog(120_000);
  power_on();
  port_watch_stable = 1'b1;

  // A read of the counter counts once
  id = lbist_read(node, RegTapCmdCount, 32'h0, 32'h0);
  wait_request(id, "first count");
  count = result_data(id);
  id = lbist_read(node, RegTapCmdCount, count + 1, 32'hFFFF);
  wait_request(id, "second count");
  count = result_data(id);

  for (int unsigned offset = 0; offset <= 75; offset += sweep_step) begin
    /*verilator unroll_disable*/
    errors = check_errors + ssn.error_count;
    write_cut(node, offset, 10_000, value, count);
    $display("net_reset_access_sweep: offset %0d, CHAIN_LEN %0d, count %0d, %s", offset, value,
             count, verdict(errors));
  end
  foreach (late_offsets[i]) begin
    /*verilator unroll_disable*/
    errors = check_errors + ssn.error_count;
    write_cut(node, late_offsets[i], 10_000, value, count);
    $display("net_reset_access_sweep: offset %0d, %s", late_offsets[i],
             verdict(errors));
  end
  foreach (phase_offsets[i]) begin
    /*verilator unroll_disable*/
    foreach (phases_ps[j]) begin
      /*verilator unroll_disable*/
      errors = check_errors + ssn.error_count;
      write_cut(node, phase_offsets[i], phases_ps[j], value, count);
      $display("net_reset_access_sweep: offset %0d phase %0d ps, %s", phase_offsets[i],
               phases_ps[j], verdict(errors));
    end
  end
endtask

// Core reset of the instance while a seed is in flight
task automatic test_inst_core_reset_push();
  int unsigned node = 2;
  int unsigned id;
  logic [15:0] sequence_number = 16'h3000;
  string label;
  string where;
  // Where the reset starts: 0 in the shift, 1 after the update, and how long it lasts
  int unsigned after_update[4] = '{0, 1, 1, 1};
  int unsigned start_edge[4] = '{30, 1, 3, 2};
  int unsigned hold[4] = '{2, 4, 2, 200};

  set_watchdog(30_000);
  power_on();

  foreach (start_edge[i]) begin
    /*verilator unroll_disable*/
    where = after_update[i] ? "edges after the update" : "edges into the shift";
    label = $sformatf("core reset %0d %s for %0d edges", start_edge[i], where, hold[i]);

    // One seed delivered first, so that the count cannot match by chance
    void'(send(seed_slot(4'(node), sequence_number++, {$urandom, $urandom}), {label, " first seed"}));
    wait_update(node, 1'b1, label);
    wait_seed_confirmed(node, label);

    // The seed under test is lost with its sequence number
    id = send(seed_slot(4'(node), sequence_number, {$urandom, $urandom}), label);
    node_seed_error(id, node, ErrSeedLost, sequence_number, label);
    sequence_number++;
    if (after_update[i]) wait_update(node, 1'b1, label);
    else wait_capture(node, 1'b1, label);
    repeat (start_edge[i]) at_edge();
    core_reset(node, hold[i]);

    // First access right after the reset, then a seed that arrives
    id = lbist_read(node, RegTapSeedCount, 32'h0, after_update[i] ? 32'hFFFF_FFFF : 32'hFFFF_FFFE);
    wait_quiet(label);
    void'(send(seed_slot(4'(node), sequence_number++, {$urandom, $urandom}), {label, " next seed"}));
    void'(lbist_read(node, RegTapSeedCount, result_data(id) + 1));
    wait_quiet(label);
    $display("inst_core_reset_push: %s: SEED_LOST seen, traffic works after", label);

    // Start the next case from an empty FIFO
    core_reset(node, 2);
  end
endtask

// Core reset of the instance while a command is in flight
task automatic test_inst_core_reset_cmd();
  int unsigned node = 3;
  int unsigned id;
  string label;
  string where;
  string command;
  int unsigned after_update[4] = '{0, 1, 1, 1};
  int unsigned start_edge[4] = '{30, 1, 3, 2};
  int unsigned hold[4] = '{2, 3, 2, 100};
  bit read_case[4] = '{0, 0, 0, 1};

  set_watchdog(30_000);
  power_on();

  foreach (start_edge[i]) begin
    /*verilator unroll_disable*/
    where = after_update[i] ? "edges after the update" : "edges into the shift";
    command = read_case[i] ? "READ" : "WRITE";
    label = $sformatf("core reset %0d %s during a %s", start_edge[i], where, command);

    // A command first, so that the count is above 0
    void'(lbist_read(node, RegId, BlockId));
    wait_quiet(label);

    // The command in flight is dropped
    if (read_case[i]) begin
      id = send(read_slot(4'(node), RegHoldoff), label, answer_read(32'h0, 32'h0, CodeDropped));
    end else begin
      id = lbist_write(node, RegChainLen, 32'(20 + i), CodeDropped);
    end
    if (after_update[i]) wait_update(node, 1'b0, label);
    else wait_capture(node, 1'b0, label);
    repeat (start_edge[i]) at_edge();
    core_reset(node, hold[i]);

    // First access right after the reset
    void'(lbist_read(node, RegId, BlockId));
    void'(lbist_write(node, RegHoldoff, 32'h5A));
    void'(lbist_read(node, RegHoldoff, 32'h5A));
    wait_quiet(label);
    $display("inst_core_reset_cmd: %s: DROPPED, traffic works after", label);
  end
endtask

// TAP reset of the instance during commands and a seed
task automatic test_inst_tap_reset();
  int unsigned node = 4;
  int unsigned id;
  int unsigned count;
  string label;
  logic [1:0] code;

  set_watchdog(30_000);
  power_on();
  void'(lbist_write(node, RegHoldoff, 32'h55));
  wait_quiet("HOLDOFF");

  // READ in flight loses its result
  label = "TAP reset after the update of a READ";
  void'(send(read_slot(4'(node), RegHoldoff), label, answer_read(32'h0, 32'h0, CodeDropped)));
  wait_update(node, 1'b0, label);
  at_edge();
  tap_reset(node, 3);
  void'(lbist_read(node, RegId, BlockId));
  wait_quiet(label);
  $display("inst_tap_reset: %s: DROPPED", label);

  // WRITE in flight completes although its result is lost
  label = "TAP reset after the update of a WRITE";
  void'(lbist_write(node, RegHoldoff, 32'h66, CodeDropped));
  wait_update(node, 1'b0, label);
  repeat (2) at_edge();
  tap_reset(node, 3);
  void'(lbist_read(node, RegHoldoff, 32'h66));
  wait_quiet(label);
  $display("inst_tap_reset: %s: DROPPED, the write took effect", label);

  // Reset in the shift of a READ, either code but never wrong data
  label = "TAP reset in the shift of a READ";
  id = send_open(read_slot(4'(node), RegHoldoff), label);
  wait_capture(node, 1'b0, label);
  repeat (20) begin
    /*verilator unroll_disable*/
    at_edge();
  end
  tap_reset(node, 3);
  wait_quiet(label);
  code = result_code(id);
  check(code == CodeDropped || (code == CodeOk && result_data(id) == 32'h66), $sformatf(
        "%s: code %s data 0x%08h", label, code_name(code), result_data(id)));
  $display("inst_tap_reset: %s: %s", label, code_name(code));

  // A seed in flight is confirmed from the count
  label = "TAP reset after the update of a seed";
  void'(send(seed_slot(4'(node), 16'h4000, {$urandom, $urandom}), label));
  wait_update(node, 1'b1, label);
  at_edge();
  tap_reset(node, 3);
  wait_seed_confirmed(node, label);
  void'(lbist_read(node, RegTapSeedCount, 32'h1));
  void'(lbist_read(node, RegSeedFifo, 32'h1));
  wait_quiet(label);
  $display("inst_tap_reset: %s: delivered", label);
endtask

// SR-1 case A: a timed-out access, then START
task automatic test_sr1_timeout_then_start();
  int unsigned node = 5;
  int unsigned id;
  int unsigned updates;

  set_watchdog(40_000);
  power_on();
  chain_len[node] = 1;

  // A short wait limit on the node
  void'(send(config_slot(4'(node), SettingWaitLimit, 16'd150), "WAIT_LIMIT 150"));
  wait_quiet("CONFIG");

  // Never updated: the core is held in reset from the start
  core_rst_n[node] = 1'b0;
  updates = access_updates_seen[node];
  void'(send(read_slot(4'(node), RegId), "READ with the core in reset",
             answer_read(32'h0, 32'h0, CodeTimeout)));
  wait_quiet("READ with the core in reset");
  check(access_updates_seen[node] == updates, "READ updated while the core was in reset");
  $display("sr1_timeout_then_start: READ with the core in reset ended in TIMEOUT");

  // START goes only once a capture shows PENDING 0, with its own RESULT
  void'(lbist_write(node, RegCtrl, LbistCtrlStart));
  repeat (20) begin
    /*verilator unroll_disable*/
    at_edge();
  end
  core_rst_n[node] = 1'b1;
  wait_quiet("START after the TIMEOUT");
  check(access_updates_seen[node] == updates + 1, $sformatf(
        "%0d access updates for START", access_updates_seen[node] - updates));
  $display("sr1_timeout_then_start: START after the first TIMEOUT answered OK");

  // Updated, then stuck: the core goes into reset after the update
  void'(lbist_write(node, RegHoldoff, 32'h21, CodeTimeout));
  wait_update(node, 1'b0, "HOLDOFF write");
  at_edge();
  core_rst_n[node] = 1'b0;
  updates = access_updates_seen[node];
  wait_quiet("HOLDOFF write with the core held in reset");
  check(access_updates_seen[node] == updates, "update after the TIMEOUT with PENDING still set");
  $display("sr1_timeout_then_start: updated WRITE with the core held in reset ended in TIMEOUT");

  void'(lbist_write(node, RegCtrl, LbistCtrlStart));
  repeat (20) begin
    /*verilator unroll_disable*/
    at_edge();
  end
  check(access_updates_seen[node] == updates, "START updated while PENDING was set");
  core_rst_n[node] = 1'b1;
  wait_quiet("START after the second TIMEOUT");
  check(access_updates_seen[node] == updates + 1, $sformatf(
        "%0d access updates for START", access_updates_seen[node] - updates));

  // The node works on
  void'(lbist_read(node, RegId, BlockId));
  void'(send(config_slot(4'(node), SettingWaitLimit, 16'd4096), "WAIT_LIMIT back"));
  wait_quiet("after START");
  $display("sr1_timeout_then_start: START after the second TIMEOUT answered OK");
endtask

// ssn_en_i falls during seed pushes
task automatic test_ssn_en_fall_push();
  int unsigned node = 1;
  int unsigned delivered = 0;
  int unsigned id;
  int unsigned read_id;
  int unsigned captures;
  int unsigned ends;
  int unsigned offsets[4] = '{20, 64, 70, 100};
  logic [15:0] sequence_number = 16'h5000;
  longint unsigned edges;
  longint unsigned edges_max = 0;
  answer_t flushed = answer_ok();
  string label;

  set_watchdog(40_000);
  power_on();
  chip_target = node;
  chip_marker(1'b1);
  flushed.flushed = 1;
  flushed.check_flushed = 1'b1;

  foreach (offsets[i]) begin
    /*verilator unroll_disable*/
    label = $sformatf("ssn_en_i fall %0d edges after the seed capture", offsets[i]);

    // The seed in progress is confirmed before the port goes
    void'(send(seed_slot(4'(node), sequence_number++, {$urandom, $urandom}), label));
    wait_capture(node, 1'b1, label);
    repeat (offsets[i]) at_edge();
    ssn_off(node, label, edges);
    delivered++;
    if (edges > edges_max) edges_max = edges;
    check(!seed_status_last[node][0] && seed_count_seen(node) == delivered, $sformatf(
          "%s: last capture before the hand-over shows PENDING %b count %0d", label,
          seed_status_last[node][0], seed_count_seen(node)));

    // The chip TAP reaches the instance
    chip_read_id(label);

    // Node-local work answers, FLUSH drops a buffered seed
    void'(send(config_slot(4'(node), SettingWaitLimit, 16'd4000), {label, " CONFIG"},
               answer_read(32'd4000, 32'hFFFF)));
    id = send(seed_slot(4'(node), sequence_number, {$urandom, $urandom}), {label, " flushed seed"});
    node_seed_error(id, node, ErrSeedFlushed, sequence_number, label);
    sequence_number++;
    void'(send(flush_slot(4'(node)), {label, " FLUSH"}, flushed));
    wait_quiet({label, " CONFIG and FLUSH"});

    // TDR work waits for the port
    captures = seed_captures[node] + access_captures[node];
    void'(send(seed_slot(4'(node), sequence_number++, {$urandom, $urandom}), {label, " held seed"}));
    read_id = lbist_read(node, RegTapSeedCount, delivered + 1);
    repeat (400) begin
      /*verilator unroll_disable*/
      at_edge();
    end
    check(ssn.pending(read_id) != 0 && port_at_chip(node) &&
              seed_captures[node] + access_captures[node] == captures,
          $sformatf("%s: TDR work done while the network was off", label));

    // It proceeds when the network is back
    ssn_on(node, label, 1'b1, edges);
    delivered++;
    wait_quiet(label);
    $display("ssn_en_fall_push: %s: handed over and back", label);
  end
  $display("MEASURE ssn_handover_seed_max_edges %0d", edges_max);
endtask

// ssn_en_i falls during commands
task automatic test_ssn_en_fall_cmd();
  int unsigned node = 6;
  int unsigned ends;
  longint unsigned edges;
  longint unsigned edges_max = 0;
  logic [63:0] golden[3];
  answer_t signatures = answer_ok();
  string label;

  set_watchdog(40_000);
  power_on();
  chip_target = node;
  chip_marker(1'b1);

  // Fall in the shift of a WRITE
  label = "ssn_en_i fall in the shift of a WRITE";
  void'(lbist_write(node, RegHoldoff, 32'h44));
  wait_capture(node, 1'b0, label);
  ends = access_ends[node];
  repeat (20) begin
    /*verilator unroll_disable*/
    at_edge();
  end
  ssn_off(node, label, edges);
  if (edges > edges_max) edges_max = edges;
  check(access_ends[node] == ends + 2 && !access_status_last[node][AccessPendingBit], $sformatf(
        "%s: %0d access transfers before the hand-over", label, access_ends[node] - ends));
  wait_quiet(label);
  chip_read_id(label);
  ssn_on(node, label, 1'b0, edges);

  // SR-1 case B: fall between the update and the result capture
  label = "ssn_en_i fall between the update and the result of a READ";
  void'(lbist_read(node, RegHoldoff, 32'h44));
  wait_update(node, 1'b0, label);
  at_edge();
  ssn_off(node, label, edges);
  if (edges > edges_max) edges_max = edges;
  chip_marker(1'b0);
  u_chip_tap.read_expect(RegTapCmdCount, 32'h0, 32'h0);
  u_chip_tap.read_expect(RegId, BlockId);
  chip_marker(1'b1);
  wait_quiet(label);
  ssn_on(node, label, 1'b0, edges);
  void'(lbist_read(node, RegHoldoff, 32'h44));
  void'(lbist_read(node, RegId, BlockId));
  wait_quiet(label);
  $display("ssn_en_fall_cmd: %s: RESULT carried its own data", label);

  // COLLECT interrupted after one read, finished when the port is back
  label = "ssn_en_i fall in a COLLECT";
  foreach (golden[i]) begin
    /*verilator unroll_disable*/
    golden[i] = {$urandom, $urandom};
    void'(lbist_write(node, LbistGoldenBase + 12'(8 * i), golden[i][31:0]));
    void'(lbist_write(node, LbistGoldenBase + 12'(8 * i + 4), golden[i][63:32]));
    signatures.signatures.push_back(golden[i]);
  end
  wait_quiet({label, " golden"});
  signatures.check_signatures = 1'b1;
  void'(send(collect_slot(4'(node), 0, 3), label, signatures));
  repeat (3) begin
    /*verilator unroll_disable*/
    wait_capture(node, 1'b0, label);
  end
  repeat (10) begin
    /*verilator unroll_disable*/
    at_edge();
  end
  ssn_off(node, label, edges);
  if (edges > edges_max) edges_max = edges;
  chip_read_id(label);
  ssn_on(node, label, 1'b1, edges);
  wait_quiet(label);
  $display("ssn_en_fall_cmd: %s: every SIGNATURE right", label);
  $display("MEASURE ssn_handover_cmd_max_edges %0d", edges_max);
endtask

// ssn_en_i rises with buffered work, and a short low pulse
task automatic test_ssn_en_rise();
  int unsigned node = 7;
  int unsigned read_id;
  int unsigned captures;
  longint unsigned edges;
  bit seen_chip = 1'b0;
  string label;

  set_watchdog(30_000);
  power_on(1'b0);
  chip_target = node;
  chip_marker(1'b1);
  repeat (2) half_cycle();
  check(port_at_chip(node), "port not at the chip TAP with the network off");
  chip_read_id("network off");

  // Requests are taken and held
  label = "rise with buffered work";
  captures = seed_captures[node] + access_captures[node];
  void'(send(read_slot(AddrHost, HostRegId), {label, " host ID"}));
  void'(send(seed_slot(4'(node), 16'h7000, {$urandom, $urandom}), {label, " seed"}));
  read_id = lbist_read(node, RegTapSeedCount, 32'h1);
  void'(lbist_write(node, RegHoldoff, 32'h77));
  repeat (400) begin
    /*verilator unroll_disable*/
    at_edge();
  end
  check(ssn.pending(read_id) != 0 && seed_captures[node] + access_captures[node] == captures,
        "TDR work done while the network was off");
  ssn_on(node, label, 1'b1, edges);
  $display("MEASURE ssn_enable_to_port_edges %0d", edges);
  void'(lbist_read(node, RegHoldoff, 32'h77));
  wait_quiet(label);
  $display("ssn_en_rise: %s: buffered work done", label);

  // Low pulse shorter than the access: the port stays with the node. The
  // shared port monitor restarts whenever ssn_en_i falls, so it is paused here.
  label = "short ssn_en_i pulse";
  port_check = 1'b0;
  void'(lbist_read(node, RegId, BlockId));
  wait_capture(node, 1'b0, label);
  repeat (20) begin
    /*verilator unroll_disable*/
    at_edge();
  end
  @(negedge tck);
  ssn_en = 1'b0;
  repeat (10) begin
    /*verilator unroll_disable*/
    half_cycle();
    seen_chip |= port_at_chip(node);
  end
  @(negedge tck);
  ssn_en = 1'b1;
  repeat (300) begin
    /*verilator unroll_disable*/
    half_cycle();
    seen_chip |= port_at_chip(node);
  end
  check(!seen_chip, "port went to the chip TAP during a short ssn_en_i pulse");
  wait_quiet(label);
  port_check = 1'b1;
  $display("ssn_en_rise: %s: port stayed with the node", label);
endtask

// Accesses right at the end of each kind of reset
task automatic test_first_access_after_reset();
  int unsigned id;
  string domain;
  int unsigned captures;
  longint unsigned last_capture;
  string label;

  set_watchdog(60_000);
  power_on();

  // Network reset: the slots wait at the source through the release
  label = "network reset";
  void'(lbist_read(0, RegId, BlockId));
  wait_quiet(label);
  at_edge();
  net_reset_assert(10_000, label);
  void'(send(read_slot(AddrHost, HostRegId), {label, " host ID"}));
  void'(lbist_read(0, RegId, BlockId));
  void'(send(seed_slot(4'h1, 16'h8000, {$urandom, $urandom}), {label, " seed"}));
  void'(lbist_read(1, RegTapSeedCount, 32'h1));
  net_reset_release(label);
  wait_quiet(label);
  $display("first_access_after_reset: %s: first slots answered", label);

  // Core and TAP resets released 1 to 8 edges before the node's next capture
  for (int unsigned tap = 0; tap < 2; tap++) begin
    int unsigned node = tap ? 3 : 2;
    /*verilator unroll_disable*/
    for (int unsigned lead = 1; lead <= 8; lead++) begin
      /*verilator unroll_disable*/
      domain = tap ? "TAP" : "core";
      label = $sformatf("%s reset released %0d edges before a capture", domain, lead);
      if (tap) trst_n[node] = 1'b0;
      else core_rst_n[node] = 1'b0;
      repeat (4) at_edge();
      id = lbist_read(node, RegId, BlockId);
      wait_capture(node, 1'b0, label);
      repeat (TransferEdges + GapReset - lead) at_edge();
      if (tap) trst_n[node] = 1'b1;
      else core_rst_n[node] = 1'b1;
      wait_quiet(label);
      $display("first_access_after_reset: %s: OK", label);
    end
  end
endtask

// Release points of the short network resets, in ps after the last edge in reset
localparam int unsigned ShortReleasePs[5] = '{1000, 6000, 10000, 14000, 19000};
localparam int unsigned TckHalfPs = 10000;

// Whether the core clock of an instance has an edge at this time
function automatic bit core_edge_now(input int unsigned node);
  longint unsigned now = longint'($realtime / 1ps);
  longint unsigned first = 64'(PhasePs[node] + HalfPeriodPs[node]);
  longint unsigned period = 64'(2 * HalfPeriodPs[node] + 1);
  longint unsigned offset;
  if (now < first) return 1'b0;
  offset = (now - first) % period;
  return offset == 0 || offset == 64'(HalfPeriodPs[node] + 1);
endfunction

// Reset every instance core for two tck edges
// Each release is moved off the edges of that core clock, because a release
// in the time step of a rising edge reaches the synchronizer on that edge
// while the sampled pin still reads low.
task automatic core_reset_all();
  core_rst_n = '0;
  repeat (2) at_edge();
  for (int unsigned k = 0; k < NumInst; k++) begin
    /*verilator unroll_disable*/
    while (core_edge_now(k)) #1ps;
    core_rst_n[k] = 1'b1;
  end
endtask

// Requests that a short reset finds in flight
task automatic short_reset_load(input string label, inout logic [15:0] sequence_number);
  for (int unsigned node = 0; node < NumInst; node++) begin
    /*verilator unroll_disable*/
    if ($urandom_range(1, 0) != 0) begin
      void'(send(seed_slot(4'(node), sequence_number++, {$urandom, $urandom}), {label, " seed"}));
    end
    if ($urandom_range(1, 0) != 0) void'(lbist_read(node, RegId, BlockId));
    if ($urandom_range(1, 0) != 0) begin
      void'(lbist_write(node, RegHoldoff, 32'($urandom_range(255, 1))));
    end
  end
  void'(send(read_slot(AddrHost, HostRegId), {label, " host ID"}));
endtask

// Hold the network reset over a number of rising edges of tck
// The caller stands 1 ps past an edge. A release in the second half of the
// cycle is timed from the falling edge, because Verilator 5.052 drops a tck
// edge for every process when this one wakes from a delay in its time step.
// The model's reset clears its error count, so any error it holds is counted
// first.
task automatic short_net_reset(input int unsigned edges, input int unsigned assert_ps,
                               input int unsigned release_ps, input string label);
  check(ssn.error_count == 0, $sformatf("%s: model error before the reset: %s", label,
                                        ssn.first_error));
  #((assert_ps - 1) * 1ps);
  rst_n = 1'b0;
  ssn.reset();
  u_src.flush();
  for (int unsigned n = 1; n <= edges; n++) begin
    /*verilator unroll_disable*/
    at_edge();
    check(port_idle() && !src_ready && !sink_valid, $sformatf(
          "%s: ports not idle %0d edges after the reset", label, n));
  end
  if (release_ps < TckHalfPs) begin
    #((release_ps - 1) * 1ps);
  end else begin
    @(negedge tck);
    if (release_ps > TckHalfPs) #((release_ps - TckHalfPs) * 1ps);
  end
  rst_n = 1'b1;
  release_timing(label);
endtask

// Network resets of one and two edges in traffic, at every place in the slot
task automatic test_net_reset_short();
  logic [15:0] sequence_number = 16'h6000;
  logic [63:0] seeds[NumInst];
  int unsigned updates[NumInst];
  int unsigned assert_ps;
  int unsigned errors;
  string label;

  set_watchdog(400_000);
  power_on();
  port_watch_stable = 1'b1;

  for (int unsigned edges = 1; edges <= 2; edges++) begin
    /*verilator unroll_disable*/
    foreach (ShortReleasePs[r]) begin
      /*verilator unroll_disable*/
      for (int unsigned offset = 0; offset < SlotWords; offset++) begin
        /*verilator unroll_disable*/
        errors = check_errors + ssn.error_count;
        assert_ps = 1000 + 3500 * offset;
        label = $sformatf("%0d-edge reset %0d cycles after a header, %0d ps to %0d ps", edges,
                          offset, assert_ps, ShortReleasePs[r]);

        // Put requests in flight, then reset at a set cycle of the slot
        short_reset_load(label, sequence_number);
        repeat ($urandom_range(300, 20)) at_edge();
`ifndef KL_SSN_GATE_LEVEL
        while (!u_dut.ring[0].first) at_edge();
`endif
        repeat (offset) at_edge();
        short_net_reset(edges, assert_ps, ShortReleasePs[r], label);

        // Empty every seed FIFO
        core_reset_all();
        repeat (4) at_edge();

        // Send a seed and reads to every node, and read the host ID
        for (int unsigned node = 0; node < NumInst; node++) begin
          /*verilator unroll_disable*/
          seeds[node] = {$urandom, $urandom};
          updates[node] = seed_updates_seen[node];
          void'(send(seed_slot(4'(node), sequence_number++, seeds[node]), {label, " seed"}));
          void'(lbist_read(node, RegId, BlockId));
          void'(lbist_read(node, RegSeedFifo, 32'h1));
          void'(lbist_read(node, RegTapSeedCount, 32'h1));
        end
        void'(send(read_slot(AddrHost, HostRegId), {label, " host ID"}));
        wait_quiet(label);

        // Check that each seed reached its instance whole
        for (int unsigned node = 0; node < NumInst; node++) begin
          /*verilator unroll_disable*/
          check(seed_updates_seen[node] == updates[node] + 1 &&
                    seed_update_value[node] == seeds[node], $sformatf(
                "%s: node %0d took %0d seed updates, last %016h, sent %016h", label, node,
                seed_updates_seen[node] - updates[node], seed_update_value[node], seeds[node]));
        end
        check_err(label);
        $display("net_reset_short: %s, %s", label, verdict(errors));
      end
    end
  end
endtask
