// Result codes, tail errors and the meeting cases of the test plan

// Number a request whose responses the test lists itself
function automatic int unsigned listed_request();
  int unsigned id = ++ssn.requests;
  ssn.owed[id] = 0;
  return id;
endfunction

function automatic int unsigned send_listed(input slot_t slot);
  int unsigned id = listed_request();
  u_src.push_slot(slot);
  return id;
endfunction

function automatic void expect_signature(input int unsigned id, input int unsigned node,
                                         input logic [1:0] code, input int unsigned interval,
                                         input logic [63:0] data, input logic [63:0] mask,
                                         input string label);
  ssn.push(id, 4'(node), KindSignature, signature_tag(code, 6'(interval)), '1, data, mask,
           $sformatf("%s interval %0d", label, interval));
endfunction

// Wait for a new header at one frame position
task automatic wait_position(input int unsigned position);
  int unsigned seen = ring_log.size();
  while (ring_log.size() == seen || ring_log[$].position != position) @(posedge tck);
endtask

// Write the golden words of the first intervals of one instance
task automatic write_golden(input int unsigned node, input logic [63:0] golden[2],
                            input string label);
  foreach (golden[i]) begin
    void'(lbist_write(node, LbistGoldenBase + 12'(8 * i), golden[i][31:0]));
    void'(lbist_write(node, LbistGoldenBase + 12'(8 * i + 4), golden[i][63:32]));
  end
  wait_quiet({label, " golden words"});
endtask

task automatic test_signature_codes();
  int unsigned node = 3;
  int unsigned id;
  logic [63:0] golden[2];
  logic [31:0] status;
  run_cfg_t cfg = run_cfg_default();
  string label;

  set_watchdog(60_000);
  power_on();
  void'(send(config_slot(4'(node), SettingWaitLimit, 16'd150), "WAIT_LIMIT 150"));
  wait_quiet("WAIT_LIMIT");

  // Core held in reset after the first read: both reads of interval 0 give
  // up together, those of interval 1 one by one
  label = "core held in reset after the first read";
  foreach (golden[i]) golden[i] = {$urandom, $urandom};
  write_golden(node, golden, label);
  id = send_listed(collect_slot(4'(node), 0, 2));
  expect_signature(id, node, CodeTimeout, 0, '0, '1, label);
  expect_signature(id, node, CodeTimeout, 1, '0, '1, label);
  wait_update(node, 1'b0, label);
  at_edge();
  core_rst_n[node] = 1'b0;
  wait_quiet(label, 6_000);
  core_rst_n[node] = 1'b1;
  repeat (50) at_edge();
  $display("signature_codes: %s: TIMEOUT twice", label);

  // Core held in reset after the second read: the low word is kept, and the
  // first read of interval 1 gives up with the outstanding one
  label = "core held in reset after the second read";
  foreach (golden[i]) golden[i] = {$urandom, $urandom};
  write_golden(node, golden, label);
  id = send_listed(collect_slot(4'(node), 0, 2));
  expect_signature(id, node, CodeTimeout, 0, {32'h0, golden[0][31:0]}, '1, label);
  expect_signature(id, node, CodeTimeout, 1, '0, '1, label);
  repeat (2) wait_update(node, 1'b0, label);
  at_edge();
  core_rst_n[node] = 1'b0;
  wait_quiet(label, 6_000);
  core_rst_n[node] = 1'b1;
  repeat (50) at_edge();
  $display("signature_codes: %s: TIMEOUT with the low word", label);

  // Core reset pulse after the first read: its count starts again
  label = "core reset pulse after the first read";
  foreach (golden[i]) golden[i] = {$urandom, $urandom};
  write_golden(node, golden, label);
  id = send_listed(collect_slot(4'(node), 0, 1));
  expect_signature(id, node, CodeDropped, 0, '0, {32'h0, 32'hFFFF_FFFF}, label);
  wait_update(node, 1'b0, label);
  at_edge();
  core_reset(node, 2);
  wait_quiet(label);
  $display("signature_codes: %s: DROPPED", label);

  // COLLECT while the golden table is locked by a run
  label = "COLLECT during a run";
  cfg.chain_len = 8;
  cfg.pattern_count = 1000;
  cfg.interval_len = 16;
  cfg.seed_source = SeedTap;
  cfg.diag_mode = DiagDump;
  cfg.seed_count = 1;
  chain_len[node] = cfg.chain_len;
  void'(send(config_slot(4'(node), SettingWaitLimit, 16'd4096), "WAIT_LIMIT back"));
  void'(lbist_write(node, RegMode, mode_word(cfg)));
  void'(lbist_write(node, RegChainLen, cfg.chain_len));
  void'(lbist_write(node, RegPatternCount, cfg.pattern_count));
  void'(lbist_write(node, RegIntervalLen, cfg.interval_len));
  void'(lbist_write(node, RegReseedStart, 32'h0));
  void'(lbist_write(node, RegReseedPeriod, 32'h1));
  void'(lbist_write(node, RegSeedCount, cfg.seed_count));
  void'(lbist_write(node, RegMaskRanges, 32'h1));
  void'(send(seed_slot(4'(node), 16'h3C00, {$urandom, $urandom}), {label, " seed"}));
  void'(lbist_write(node, RegCtrl, LbistCtrlStart));
  id = send_listed(collect_slot(4'(node), 0, 2));
  expect_signature(id, node, CodeSlverr, 0, '0, '0, label);
  expect_signature(id, node, CodeSlverr, 1, '0, '0, label);
  wait_quiet(label);

  // Let the run end before the test does
  status = '0;
  for (int unsigned poll = 0; poll < 40 && !status[LbistStDone]; poll++) begin
    /*verilator unroll_disable*/
    id = lbist_read(node, RegStatus, 32'h0, 32'h0);
    wait_request(id, {label, " STATUS"});
    status = result_data(id);
    if (!status[LbistStDone]) repeat (200) at_edge();
  end
  check(status[LbistStDone], $sformatf("%s: run not done, STATUS 0x%08h", label, status));
  $display("signature_codes: %s: SLVERR for every interval", label);
  check_err("signature_codes");
endtask

// Put a single-node request into the tail in place of a free EMPTY slot, as
// a node that fails to take its request would. The host input is forced, so
// every other reader of the ring sees the EMPTY slot.
kl_ssn_word_t tail_word;

task automatic inject_at_tail(input slot_t slot, input string label);
  slot_words_t words = encode_slot(slot);
  longint unsigned start = cycle;
  kl_ssn_word_t word;

`ifdef KL_SSN_GATE_LEVEL
  check(1'b0, $sformatf("%s: the tail cannot be reached in a netlist", label));
`else
  // Wait for node 6 to pass a free EMPTY without credit bits
  do begin
    at_edge();
    word = u_dut.ring[NumInst-1];
  end while (!(word.first && word.data == {8'h00, KindEmpty, AddrHost}) && cycle - start < 2000);
  check(cycle - start < 2000, $sformatf("%s: no free EMPTY slot reached node 7", label));

  // Replace the slot that node 7 passes on, word by word
  for (int unsigned w = 0; w < SlotWords; w++) begin
    at_edge();
    tail_word = '{first: w == 0, data: words[w]};
    if (w == 0) force u_dut.u_host.ring_i = tail_word;
  end
  at_edge();
  release u_dut.u_host.ring_i;
`endif
endtask

task automatic test_stray_at_tail();
  slot_t stray = read_slot(4'h3, RegHoldoff);
  int unsigned id;
  string label = "READ of node 3 at the tail";

  set_watchdog(20_000);
  power_on();
  void'(lbist_read(3, RegId, BlockId));
  wait_quiet("read before the stray");

  // The tail shows an ERROR STRAY with the request's KIND, ADDR and tag
  stray.tag = 16'h0A5C;
  id = listed_request();
  ssn.host_error(id, stray, ErrStray, label);
  ssn.flags[FlagStray] = 1'b1;
  inject_at_tail(stray, label);
  wait_request(id, label);
  check(u_sink.last_slot.credit == '0, $sformatf("%s: ERROR STRAY with CREDIT 0x%02h", label,
                                                 u_sink.last_slot.credit));
  check_err(label);
  $display("stray_at_tail: %s shown as ERROR STRAY", label);

  // A group request at the tail is dropped
  inject_at_tail(read_slot(AddrGroupBase + 1, RegId), "group READ at the tail");
  void'(send(read_slot(AddrHost, HostRegFlags), "FLAGS after the stray"));
  wait_quiet("FLAGS after the stray");
  host_write(HostRegFlags, 32'(1 << FlagStray));
  check_err("STRAY cleared");

  // The ring still works
  for (int unsigned k = 0; k < NumInst; k++) void'(lbist_read(k, RegId, BlockId));
  wait_quiet("reads after the stray");
  $display("stray_at_tail: group request dropped, FLAGS.STRAY cleared, every node answers");
endtask

task automatic test_flags_meet();
  int unsigned id;
  int unsigned kept = 0;
  int unsigned offsets = 12;
  logic [31:0] value = '0;

  set_watchdog(30_000);
  power_on();

  // A FLAGS write that clears FRAMING, then a word without a first bit one
  // edge later each time. Every step starts at the same frame position, so
  // the write is decided at the same edge after its last word.
  for (int unsigned offset = 0; offset < offsets; offset++) begin
    /*verilator unroll_disable*/
    wait_position(0);
    at_edge();
    ssn.framing_error();
    void'(send(write_slot(AddrHost, HostRegFlags, 32'(1 << FlagFraming)), $sformatf(
               "FLAGS write before stray word %0d", offset)));
    if (offset != 0) repeat (SlotWords + offset) at_edge();
    u_src.push_word(16'h5A5A, 1'b0);

    // FRAMING is set only when the stray word came at or after the write
    id = send(read_slot(AddrHost, HostRegFlags), $sformatf("FLAGS after stray word %0d", offset));
    ssn.host_queue[$].data_mask[FlagFraming] = 1'b0;
    wait_request(id, $sformatf("FLAGS after stray word %0d", offset));
    value = result_data(id);
    check(value[FlagFraming] || kept == 0, $sformatf(
          "flags_meet: FRAMING cleared by the write before stray word %0d, kept before", offset));
    kept += value[FlagFraming];
    ssn.flags[FlagFraming] = value[FlagFraming];
    check_err($sformatf("stray word %0d", offset));
    host_write(HostRegFlags, 32'(1 << FlagFraming));
  end
  check(value[FlagFraming], "flags_meet: FRAMING cleared by a write that came before the error");
  host_read(HostRegFramingCount, value);
  check_err("flags_meet");
  $display("flags_meet: FRAMING kept after %0d of %0d writes, FRAMING_COUNT %0d", kept, offsets,
           value);
endtask

task automatic test_scan_reset_bypass();
  string label = "network reset with test_en_i high";

  set_watchdog(20_000);
  power_on();

  // Cut a READ of node 1 with both synchronizers bypassed
  void'(lbist_read(1, RegId, BlockId));
  wait_capture(1, 1'b0, label);
  repeat (10) at_edge();
  #5ns;
  test_en = 1'b1;
  rst_n = 1'b0;
  ssn.reset();
  u_src.flush();
  for (int unsigned n = 0; n < 4; n++) begin
    at_edge();
    check(port_idle() && !src_ready && !sink_valid && !err, $sformatf(
          "%s: ports not idle %0d edges after the reset", label, n + 1));
  end

  // Leave the reset through the synchronizers again
  @(negedge tck);
  test_en = 1'b0;
  repeat (4) at_edge();
  net_reset_release(label);
  void'(send(read_slot(AddrHost, HostRegId), "host ID after the bypass"));
  for (int unsigned k = 0; k < NumInst; k++) void'(lbist_read(k, RegId, BlockId));
  wait_quiet(label);
  check_err(label);
  $display("scan_reset_bypass: ports idle in the bypassed reset, every node answers after it");
endtask

task automatic test_updated_seed_timeout();
  int unsigned node = 1;
  int unsigned id;
  string label = "seed updated, then the core held in reset";

  set_watchdog(20_000);
  power_on();
  void'(send(config_slot(4'(node), SettingWaitLimit, 16'd150), "WAIT_LIMIT 150"));
  wait_quiet("WAIT_LIMIT");

  // The confirming capture shows PENDING until the limit
  id = send(seed_slot(4'(node), 16'h1E00, {$urandom, $urandom}), label);
  node_seed_error(id, node, ErrSeedTimeout, 16'h1E00, label);
  wait_update(node, 1'b1, label);
  at_edge();
  core_rst_n[node] = 1'b0;
  wait_quiet(label, 4_000);
  core_rst_n[node] = 1'b1;
  repeat (50) at_edge();
  $display("updated_seed_timeout: %s: SEED_TIMEOUT", label);

  // The reset emptied the FIFO, and the next seed is delivered
  void'(lbist_read(node, RegTapSeedCount, 32'h0));
  void'(lbist_read(node, RegSeedFifo, 32'h0));
  void'(send(seed_slot(4'(node), 16'h1E01, {$urandom, $urandom}), "seed after the reset"));
  void'(lbist_read(node, RegTapSeedCount, 32'h1));
  void'(send(config_slot(4'(node), SettingWaitLimit, 16'd4096), "WAIT_LIMIT back"));
  wait_quiet("after the reset");
  check_err(label);
  $display("updated_seed_timeout: the next seed counted once");
endtask

task automatic test_flush_then_seed();
  answer_t answer = answer_ok();
  logic [63:0] kept[NumInst];
  int first[NumInst];
  int unsigned id;
  int flush_index;
  int unsigned tried = 0;
  bit met = 1'b0;
  string label;

  set_watchdog(30_000);
  stream_power_on(1'b0);
  foreach (first[k]) first[k] = transfer_log[k].size();
  answer.flushed = 1;
  answer.check_flushed = 1'b1;

  // A held seed, FLUSH and a new seed back to back, one frame position later
  // each time, until the new seed leaves right behind the FLUSH
  for (int unsigned k = 4; k < NumInst && !met; k++) begin
    /*verilator unroll_disable*/
    label = $sformatf("FLUSH of node %0d between two seeds", k);
    wait_position(k - 4);
    id = stream_seed(k, 16'(16'hF000 + 16 * k), {$urandom, $urandom});
    expect_seed_error(id, k, ErrSeedFlushed, 16'(16'hF000 + 16 * k), label);
    void'(stream_send(flush_slot(4'(k)), label, answer));
    kept[k] = {$urandom, $urandom};
    void'(stream_seed(k, 16'(16'hF001 + 16 * k), kept[k]));
    stream_wait(label);
    flush_index = ring_find(KindFlush, 4'(k), 16'h0);
    met = flush_index >= 0 && flush_index + 1 < ring_log.size() &&
        ring_log[flush_index+1].slot.kind == KindSeed && ring_log[flush_index+1].slot.addr == 4'(k);
    tried++;
    $display("flush_then_seed: %s: %s", label, met ? "seed in the next slot" : "seed held back");
  end
  check(met, "flush_then_seed: no SEED left the host right behind its FLUSH");

  // Only the seeds sent before each FLUSH were dropped
  ssn_en = 1'b1;
  for (int unsigned k = 4; k < 4 + tried; k++) begin
    logic [63:0] seeds[$];
    seeds.push_back(kept[k]);
    wait_port_seeds(k, first[k], 1, label);
    check_port_seeds(k, seeds, first[k], label);
    void'(stream_read(k, RegTapSeedCount, 1));
  end
  stream_wait("kept seeds");
  repeat (100) @(posedge tck);
  ssn.seeds_settled();
  check_credits(32'hAAAA, "flush_then_seed");
  check_err("flush_then_seed");
  stream_end("flush_then_seed");
endtask

task automatic test_wait_limit_goes();
  int unsigned node = 2;
  longint unsigned start;
  longint unsigned count = 0;
  int read_index;
  int write_index;
  int from;
  logic [31:0] value;
  string label;

  set_watchdog(30_000);
  stream_power_on();

  // Measure the wait of a WRITE behind a READ of the same node, from the
  // first decision outside the fixed EMPTY positions that could not send it
  label = "WRITE behind a READ";
  from = ring_log.size();
  wait_position(0);
  void'(stream_read(node, RegId, BlockId));
  void'(stream_write(node, RegHoldoff, 32'h24));
  stream_wait(label);
  read_index = ring_find(KindRead, 4'(node), 16'(RegId), from);
  write_index = ring_find(KindWrite, 4'(node), 16'(RegHoldoff), read_index);
  start = 0;
  for (int i = read_index + 1; i < write_index; i++) begin
    if (ring_log[i].position != FrameSlots - 1 && ring_log[i].position % 4 != 3) begin
      start = ring_log[i].cycle - 1;
      break;
    end
  end
  check(read_index >= 0 && write_index > read_index && start != 0,
        "wait_limit_goes: READ, WRITE or a wait between them not seen");
  if (start != 0) count = ring_log[write_index].cycle - 1 - start;
  $display("wait_limit_goes: %s waited %0d cycles", label, count);

  // The same wait with WAIT_LIMIT at that count: it goes at the limit
  label = "WRITE behind a READ at WAIT_LIMIT";
  stream_host_write(HostRegWaitLimit, 32'(count));
  from = ring_log.size();
  wait_position(0);
  void'(stream_read(node, RegId, BlockId));
  void'(stream_write(node, RegHoldoff, 32'h42));
  stream_wait(label);
  read_index = ring_find(KindRead, 4'(node), 16'(RegId), from);
  write_index = ring_find(KindWrite, 4'(node), 16'(RegHoldoff), read_index);
  if (read_index >= 0 && write_index > read_index) begin
    $display("MEASURE ssn_wait_limit_goes_tck %0d at WAIT_LIMIT %0d",
             ring_log[write_index].cycle - ring_log[read_index].cycle, count);
  end
  stream_host_write(HostRegWaitLimit, 32'(HostWaitReset));
  stream_host_read(HostRegFlags, value);
  check(value == '0, $sformatf("wait_limit_goes: FLAGS 0x%08h", value));
  check_err("wait_limit_goes");
  $display("wait_limit_goes: %s went without HOST_TIMEOUT", label);
  stream_end("wait_limit_goes");
endtask

task automatic test_seed_at_update();
  int unsigned node = 5;
  int first;
  int third_index;
  longint signed skew = 0;
  longint unsigned capture;
  longint unsigned update;
  longint unsigned target;
  longint unsigned last;
  bit met = 1'b0;
  logic [63:0] seeds[$];
  logic [15:0] sequence_number = 16'h5A00;
  string label;

  set_watchdog(60_000);
  stream_power_on();

  // Two seeds back to back, and a third sent so that its last word reaches
  // the node in the cycle of the second seed's Update-DR. Each GAP moves that
  // cycle by one against the slot grid, so one of six GAP values meets it.
  for (int unsigned gap = 8; gap < 20 && !met; gap++) begin
    /*verilator unroll_disable*/
    label = $sformatf("third seed at GAP %0d", gap);
    void'(stream_send(config_slot(4'(node), SettingGap, 16'(gap)), $sformatf("GAP %0d", gap)));
    stream_wait(label);
    port_gap = gap;
    first = transfer_log[node].size();
    seeds.delete();
    for (int unsigned s = 0; s < 3; s++) seeds.push_back({$urandom, $urandom});
    void'(stream_seed(node, sequence_number++, seeds[0]));
    void'(stream_seed(node, sequence_number++, seeds[1]));

    // Aim at the second Update-DR from the first capture
    while (!(transfer_active[node] && transfer_now[node].seed)) @(posedge tck);
    capture = transfer_now[node].capture;
    update = 64'(longint'(capture) + longint'(2 * TransferEdges + gap) + skew);
    target = update - SlotWords + 1 - node;
    last = ring_log[$].cycle;
    if ((target - last) % SlotWords == 0 &&
        (ring_log[$].position + (target - last) / SlotWords) % FrameSlots != FrameSlots - 1) begin
      while (cycle < target - 10) at_edge();
    end
    void'(stream_seed(node, sequence_number++, seeds[2]));
    stream_wait(label);
    wait_port_seeds(node, first, 3, label);
    check_port_seeds(node, seeds, first, label);

    // Second Update-DR as seen, and where the third seed's last word reached the node
    third_index = ring_find(KindSeed, 4'(node), sequence_number - 1);
    if (transfer_log[node].size() > first + 1 && third_index >= 0) begin
      longint unsigned seen = transfer_log[node][first+1].capture + TransferEdges;
      longint unsigned arrival = ring_log[third_index].cycle + SlotWords - 1 + node;
      skew += longint'(seen) - longint'(update);
      met = arrival == seen;
      $display("seed_at_update: %s: Update-DR in cycle %0d, last word in cycle %0d", label, seen,
               arrival);
    end
  end
  check(met, "seed_at_update: no seed arrived in the cycle of an Update-DR");

  // Back to the reset GAP
  void'(stream_send(config_slot(4'(node), SettingGap, 16'(GapReset)), "GAP back"));
  stream_wait("GAP back");
  port_gap = GapReset;
  repeat (100) @(posedge tck);
  ssn.seeds_settled();
  check_credits(32'hAAAA, "seed_at_update");
  check_err("seed_at_update");
  stream_end("seed_at_update");
endtask
