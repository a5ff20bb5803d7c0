// Flow control, ordering, groups and seed rate

// Slot seen on the ring output or the sink, with its header cycle
typedef struct {
  longint unsigned cycle;
  int unsigned     position;
  slot_t           slot;
} timed_slot_t;

// One TDR transfer seen at an instance port
typedef struct {
  longint unsigned capture;
  bit              seed;
  bit              update;
  logic [63:0]     value;
  logic [63:0]     status;
} transfer_t;

// Slot the host must send for one source slot
typedef struct {
  logic [3:0]  kind;
  logic [3:0]  addr;
  logic [15:0] tag;
  logic [15:0] tag_mask;
  logic [63:0] data;
  logic [63:0] data_mask;
  string       label;
} host_out_t;

// Logs of the host output, the sink and the instance ports
timed_slot_t     ring_log            [$];
timed_slot_t     sink_log            [$];
transfer_t       transfer_log        [NumInst][$];
host_out_t       host_out            [$];
bit              host_out_check = 1'b0;

// Assembly state of the logs
int unsigned     ring_slots = 0;
int unsigned     ring_word = SlotWords;
slot_words_t     ring_words;
longint unsigned ring_header = 0;
int unsigned     sink_word = SlotWords;
slot_words_t     sink_words;
longint unsigned sink_header = 0;
transfer_t       transfer_now        [NumInst];
int unsigned     transfer_shifts     [NumInst];
bit              transfer_active     [NumInst];
bit              transfer_update_due [NumInst];

// First rise of err_o since it was last cleared
longint unsigned err_rise_cycle = 0;

always @(posedge tck) begin
  if (err && err_rise_cycle == 0) err_rise_cycle = cycle;
end

// Runs checked by stream_finish_runs
run_cfg_t        stream_cfgs         [NumInst];
signature_t      stream_sigs         [NumInst][$];
bit              stream_active       [NumInst];

// Compare every slot the host sends with what the source asked for
function automatic void host_slot_sent(input timed_slot_t sent);
  host_out_t want;
  ring_log.push_back(sent);
  if (!host_out_check) return;
  check(sent.slot.credit == '0, $sformatf("host sent CREDIT 0x%02h at slot %0d", sent.slot.credit,
                                          sent.position));
  if (sent.position == FrameSlots - 1) begin
    check(sent.slot.kind == KindEmpty && sent.slot.addr == AddrHost, $sformatf(
          "frame position 15 carries %s", slot_text(sent.slot)));
  end
  if (sent.slot.kind == KindEmpty) begin
    check(sent.slot.tag == '0 && sent.slot.data == '0 &&
              (sent.slot.addr == AddrHost || 32'(sent.slot.addr) < NumInst), $sformatf(
          "host sent a malformed EMPTY slot: %s", slot_text(sent.slot)));
    return;
  end
  if (host_out.size() == 0) begin
    check(1'b0, {"host sent a slot that no source slot asked for: ", slot_text(sent.slot)});
    return;
  end
  want = host_out.pop_front();
  check(sent.slot.kind == want.kind && sent.slot.addr == want.addr &&
            ((sent.slot.tag ^ want.tag) & want.tag_mask) == '0 &&
            ((sent.slot.data ^ want.data) & want.data_mask) == '0, $sformatf(
        "%s: host sent %s, expected %s addr %h tag %04h", want.label, slot_text(sent.slot),
        kind_name(want.kind), want.addr, want.tag));
endfunction

// Log the host output
// It reads the ring inside the RTL, so a build on the netlist leaves it out.
`ifndef KL_SSN_GATE_LEVEL
always @(posedge tck) begin
  if (!rst_n) begin
    ring_slots = 0;
    ring_word  = SlotWords;
  end else if (u_dut.ring[0].first) begin
    ring_words[0] = u_dut.ring[0].data;
    ring_word = 1;
    ring_header = cycle;
  end else if (ring_word < SlotWords) begin
    ring_words[ring_word] = u_dut.ring[0].data;
    ring_word++;
    if (ring_word == SlotWords) begin
      host_slot_sent('{cycle: ring_header, position: ring_slots % FrameSlots,
                       slot: decode_slot(ring_words)});
      ring_slots++;
    end
  end
end
`endif

// Log the sink
always @(posedge tck) begin
  if (!rst_n) begin
    sink_word = SlotWords;
  end else if (sink_valid && sink_first) begin
    sink_words[0] = sink_data;
    sink_word = 1;
    sink_header = cycle;
  end else if (sink_valid && sink_word < SlotWords) begin
    sink_words[sink_word] = sink_data;
    sink_word++;
    if (sink_word == SlotWords) begin
      sink_log.push_back('{cycle: sink_header, position: 0, slot: decode_slot(sink_words)});
    end
  end
end

// Log every transfer at the instance ports, value shifted in and status shifted out
always @(posedge tck) begin
  for (int k = 0; k < NumInst; k++) begin
    if (!rst_n) begin
      transfer_active[k] = 1'b0;
      transfer_update_due[k] = 1'b0;
    end else begin
      if (transfer_update_due[k]) begin
        transfer_update_due[k] = 1'b0;
        transfer_now[k].update = inst_update_dr[k];
        transfer_log[k].push_back(transfer_now[k]);
      end
      if (transfer_active[k] && inst_shift_dr[k]) begin
        transfer_now[k].value[transfer_shifts[k]]  = inst_tdi[k];
        transfer_now[k].status[transfer_shifts[k]] = inst_tdo[k];
        transfer_shifts[k]++;
        if (transfer_shifts[k] == TdrWidth) begin
          transfer_active[k] = 1'b0;
          transfer_update_due[k] = 1'b1;
        end
      end
      if (inst_capture_dr[k]) begin
        transfer_active[k] = 1'b1;
        transfer_shifts[k] = 0;
        transfer_now[k] = '{capture: cycle, seed: inst_sel_seed[k], update: 1'b0, value: '0,
                            status: '0};
      end
    end
  end
end

// Power on and start the logs afresh
task automatic stream_power_on(input bit network_on = 1'b1);
  host_out_check = 1'b0;
  power_on(network_on);
  ring_log.delete();
  sink_log.delete();
  host_out.delete();
  foreach (transfer_log[k]) transfer_log[k].delete();
  foreach (stream_active[k]) stream_active[k] = 1'b0;
  u_src.gap_percent = 0;
  host_out_check = 1'b1;
endtask

// Queue a request with its responses and with the slot the host must send for it
function automatic int unsigned stream_send(input slot_t slot, input string label = "",
                                            input answer_t answer = answer_ok());
  int unsigned host_items = ssn.host_queue.size();
  int unsigned id = send(slot, label, answer);
  host_out_t out;
  out.label = label == "" ? slot_text(slot) : label;
  if (ssn.host_queue.size() > host_items) begin
    out.kind = ssn.host_queue[$].kind;
    out.addr = AddrHost;
    out.tag = ssn.host_queue[$].tag;
    out.tag_mask = ssn.host_queue[$].tag_mask;
    out.data = ssn.host_queue[$].data;
    out.data_mask = ssn.host_queue[$].data_mask;
  end else begin
    out.kind = slot.kind;
    out.addr = slot.addr;
    out.tag = slot.tag;
    out.tag_mask = '1;
    out.data = slot.data;
    out.data_mask = '1;
  end
  host_out.push_back(out);
  return id;
endfunction

// Queue a request that the host must refuse with HOST_TIMEOUT
function automatic int unsigned stream_send_late(input slot_t slot, input string label);
  int unsigned id;
  ssn.requests++;
  id = ssn.requests;
  ssn.host_error(id, slot, ErrHostTimeout, label);
  ssn.flags[FlagHostTimeout] = 1'b1;
  u_src.push_slot(slot);
  host_out.push_back('{kind: KindError, addr: AddrHost,
                       tag: error_tag(ErrHostTimeout, slot.kind, slot.addr), tag_mask: '1,
                       data: {48'h0, slot.tag}, data_mask: '1, label: label});
  return id;
endfunction

// Expect an ERROR that a node makes for one of its seeds
function automatic void expect_seed_error(input int unsigned id, input int unsigned node,
                                          input logic [3:0] code, input logic [15:0] sequence_number,
                                          input string label);
  ssn.push(id, 4'(node), KindError, error_tag(code, KindSeed, 4'(node)), '1,
           {48'h0, sequence_number}, '1, label);
endfunction

function automatic int unsigned stream_write(input int unsigned node, input logic [11:0] reg_addr,
                                             input logic [31:0] value,
                                             input logic [1:0] code = CodeOk);
  return stream_send(write_slot(4'(node), reg_addr, value), $sformatf(
                     "write 0x%03h of node %0d", reg_addr, node), answer_code(code));
endfunction

function automatic int unsigned stream_read(input int unsigned node, input logic [11:0] reg_addr,
                                            input logic [31:0] expected,
                                            input logic [31:0] mask = '1,
                                            input logic [1:0] code = CodeOk);
  return stream_send(read_slot(4'(node), reg_addr), $sformatf(
                     "read 0x%03h of node %0d", reg_addr, node), answer_read(expected, mask, code));
endfunction

function automatic int unsigned stream_seed(input int unsigned addr,
                                            input logic [15:0] sequence_number,
                                            input logic [63:0] seed);
  return stream_send(seed_slot(4'(addr), sequence_number, seed), $sformatf(
                     "seed %04h to 0x%0h", sequence_number, addr));
endfunction

// Wait until the source is empty, the host has sent everything and every response has shown
task automatic stream_wait(input string label, input longint unsigned limit = 20_000);
  longint unsigned start = cycle;
  while (ssn.outstanding() != 0 || u_src.backlog() != 0 || host_out.size() != 0) begin
    @(posedge tck);
    if (cycle - start > limit) begin
      check(1'b0, $sformatf("%s: %0d responses and %0d host slots still due after %0d tck cycles",
                            label, ssn.outstanding(), host_out.size(), limit));
      return;
    end
  end
endtask

// Host register access with the host output checked
task automatic stream_host_read(input logic [11:0] reg_addr, output logic [31:0] value);
  int unsigned id = stream_send(read_slot(AddrHost, reg_addr), $sformatf(
                                "host read 0x%03h", reg_addr));
  wait_request(id, $sformatf("host read 0x%03h", reg_addr));
  value = result_data(id);
endtask

task automatic stream_host_write(input logic [11:0] reg_addr, input logic [31:0] value);
  int unsigned id = stream_send(write_slot(AddrHost, reg_addr, value), $sformatf(
                                "host write 0x%03h", reg_addr));
  wait_request(id, $sformatf("host write 0x%03h", reg_addr));
endtask

// Read CREDITS and compare it exactly
task automatic check_credits(input logic [31:0] expected, input string label);
  logic [31:0] value;
  stream_host_read(HostRegCredits, value);
  check(value == expected, $sformatf("%s: CREDITS 0x%08h, expected 0x%08h", label, value,
                                     expected));
endtask

// Search the logs

function automatic int ring_find(input logic [3:0] kind, input logic [3:0] addr,
                                 input logic [15:0] tag, input int from = 0);
  for (int i = from; i < ring_log.size(); i++) begin
    if (ring_log[i].slot.kind == kind && ring_log[i].slot.addr == addr &&
        ring_log[i].slot.tag == tag) begin
      return i;
    end
  end
  return -1;
endfunction

function automatic int sink_find(input logic [3:0] kind, input logic [3:0] addr,
                                 input logic [15:0] tag, input logic [15:0] tag_mask = '1,
                                 input int from = 0);
  for (int i = from; i < sink_log.size(); i++) begin
    if (sink_log[i].slot.kind == kind && sink_log[i].slot.addr == addr &&
        ((sink_log[i].slot.tag ^ tag) & tag_mask) == '0) begin
      return i;
    end
  end
  return -1;
endfunction

// Header cycle of a logged slot, or 0 when it is missing
function automatic longint unsigned ring_cycle(input int index);
  return index < 0 ? 0 : ring_log[index].cycle;
endfunction

function automatic longint unsigned sink_cycle(input int index);
  return index < 0 ? 0 : sink_log[index].cycle;
endfunction

// Updated seeds of one port from a log index on
function automatic int unsigned port_seed_count(input int unsigned node, input int from = 0);
  int unsigned count = 0;
  for (int i = from; i < transfer_log[node].size(); i++) begin
    if (transfer_log[node][i].seed && transfer_log[node][i].update) count++;
  end
  return count;
endfunction

function automatic logic [63:0] port_seed(input int unsigned node, input int unsigned index,
                                          input int from = 0);
  int unsigned count = 0;
  for (int i = from; i < transfer_log[node].size(); i++) begin
    if (transfer_log[node][i].seed && transfer_log[node][i].update) begin
      if (count == index) return transfer_log[node][i].value;
      count++;
    end
  end
  return 'x;
endfunction

// Check the seeds updated at a port against the list sent
function automatic void check_port_seeds(input int unsigned node, input logic [63:0] seeds[$],
                                         input int from, input string label);
  check(port_seed_count(node, from) == seeds.size(), $sformatf(
        "%s: instance %0d saw %0d seed updates, expected %0d", label, node,
        port_seed_count(node, from), seeds.size()));
  foreach (seeds[i]) begin
    if (i >= port_seed_count(node, from)) break;
    check(port_seed(node, i, from) === seeds[i], $sformatf(
          "%s: seed %0d of instance %0d is %016h, expected %016h", label, i, node,
          port_seed(node, i, from), seeds[i]));
  end
endfunction

task automatic wait_port_seeds(input int unsigned node, input int from, input int unsigned count,
                               input string label, input longint unsigned limit = 20_000);
  longint unsigned start = cycle;
  while (port_seed_count(node, from) < count) begin
    @(posedge tck);
    if (cycle - start > limit) begin
      check(1'b0, $sformatf("%s: instance %0d took %0d of %0d seeds in %0d tck cycles", label,
                            node, port_seed_count(node, from), count, limit));
      return;
    end
  end
endtask

// Transfers of one port whose shifted value is the given seed
function automatic int unsigned seed_attempts(input int unsigned node, input logic [63:0] seed,
                                              input int from, output longint unsigned last);
  int unsigned count = 0;
  last = 0;
  for (int i = from; i < transfer_log[node].size(); i++) begin
    if (transfer_log[node][i].seed && transfer_log[node][i].value == seed) begin
      count++;
      last = transfer_log[node][i].capture;
    end
  end
  return count;
endfunction

// Last access transfer whose result was due by a given cycle
function automatic longint unsigned access_capture_before(input int unsigned node,
                                                          input longint unsigned limit);
  longint unsigned found = 0;
  foreach (transfer_log[node][i]) begin
    if (!transfer_log[node][i].seed && transfer_log[node][i].capture <= limit) begin
      found = transfer_log[node][i].capture;
    end
  end
  return found;
endfunction

// Program and check runs

function automatic logic [31:0] mode_word(input run_cfg_t cfg);
  logic [31:0] word = '0;
  word[1:0] = cfg.shift_rate;
  word[2]   = cfg.capture_mode;
  word[3]   = cfg.seed_source;
  word[4]   = cfg.diag_mode;
  word[9:8] = cfg.se_settle[1:0];
  return word;
endfunction

// Dump-mode run on TAP seeds, one seed per pattern after the first
function automatic run_cfg_t stream_cfg(input int unsigned index, input int unsigned seeds,
                                        input int unsigned interval_len);
  run_cfg_t cfg = run_cfg_default();
  cfg.chain_len = 4 + index % 5;
  cfg.pattern_count = seeds + 2;
  cfg.interval_len = interval_len;
  cfg.seed_source = SeedTap;
  cfg.diag_mode = DiagDump;
  cfg.capture_mode = index % 2 == 0 ? CaptureStuck : CaptureLoc;
  cfg.shift_rate = RateFull;
  cfg.se_settle = 1;
  cfg.seed_count = seeds;
  cfg.reseed_start = 1;
  cfg.reseed_period = 1;
  for (int unsigned s = 0; s < seeds; s++) cfg.seeds.push_back({$urandom, $urandom});
  for (int unsigned c = 0; c < NumChains; c++) cfg.mask_sets[0][c] = $urandom_range(7, 0) == 0;
  cfg.mask_ranges = 1;
  return cfg;
endfunction

// Program one instance for its run in stream_cfgs and predict its signatures
function automatic void stream_configure(input int unsigned node);
  run_cfg_t cfg = stream_cfgs[node];
  logic [255:0] low = cfg.mask_sets[0][255:0];
  logic [255:0] high = '0;
  high[143:0] = cfg.mask_sets[0][399:256];
  lbist_model::predict(cfg, stream_sigs[node]);
  chain_len[node] = cfg.chain_len;
  stream_active[node] = 1'b1;
  void'(stream_write(node, RegMode, mode_word(cfg)));
  void'(stream_write(node, RegChainLen, cfg.chain_len));
  void'(stream_write(node, RegPatternCount, cfg.pattern_count));
  void'(stream_write(node, RegIntervalLen, cfg.interval_len));
  void'(stream_write(node, RegReseedStart, cfg.reseed_start));
  void'(stream_write(node, RegReseedPeriod, cfg.reseed_period));
  void'(stream_write(node, RegSeedCount, cfg.seed_count));
  void'(stream_write(node, RegMaskRanges, cfg.mask_ranges));
  void'(stream_write(node, WinMaskBase + 12'h400, 32'h0));
  for (int unsigned b = 0; b < 8; b++) void'(stream_write(node, WinMaskBase + 12'(4 * b), low[32*b+:32]));
  for (int unsigned b = 0; b < 5; b++) begin
    void'(stream_write(node, WinMaskBase + 12'(32 + 4 * b), high[32*b+:32]));
  end
endfunction

// Poll every active run to its end, then collect and compare its signatures
task automatic stream_finish_runs(input string label);
  int unsigned status_id[NumInst];
  bit done[NumInst];
  int unsigned waiting = 0;
  int unsigned rounds = 0;
  logic [31:0] value;
  answer_t answer;

  foreach (done[k]) begin
    done[k] = !stream_active[k];
    if (stream_active[k]) waiting++;
  end

  // Poll STATUS
  while (waiting != 0 && rounds < 60) begin
    for (int unsigned k = 0; k < NumInst; k++) begin
      if (!done[k]) status_id[k] = stream_read(k, RegStatus, 32'h0, 32'h0);
    end
    stream_wait({label, ": STATUS poll"});
    for (int unsigned k = 0; k < NumInst; k++) begin
      if (done[k]) continue;
      value = result_data(status_id[k]);
      if (value[LbistStDone]) begin
        done[k] = 1'b1;
        waiting--;
        check(value == LbistStatusPassed, $sformatf("%s: instance %0d STATUS 0x%08h at the end",
                                                    label, k, value));
      end
    end
    rounds++;
    if (waiting != 0) repeat (100) @(posedge tck);
  end
  check(waiting == 0, $sformatf("%s: %0d runs still going after %0d polls", label, waiting,
                                rounds));

  // Collect the signatures
  for (int unsigned k = 0; k < NumInst; k++) begin
    if (!stream_active[k]) continue;
    answer = answer_ok();
    answer.signatures = stream_sigs[k];
    answer.check_signatures = 1'b1;
    void'(stream_send(collect_slot(4'(k), 0, stream_sigs[k].size()), $sformatf(
                      "signatures of node %0d", k), answer));
  end
  stream_wait({label, ": COLLECT"}, 40_000);
  for (int unsigned k = 0; k < NumInst; k++) begin
    if (!stream_active[k]) continue;
    check(bist_done[k] && !bist_fail[k], $sformatf("%s: instance %0d bist_done %b bist_fail %b",
                                                   label, k, bist_done[k], bist_fail[k]));
  end
  $display("%s: runs ended after %0d polls, signatures match the LBIST model", label, rounds);
endtask

// Nothing may be left for the host to send
function automatic void stream_end(input string label);
  foreach (host_out[i]) check(1'b0, {label, ": host never sent ", host_out[i].label});
endfunction

// Tests

task automatic test_seed_rate();
  int unsigned seeds = 24;
  int first[NumInst];
  int ring_first;
  longint unsigned start;
  longint unsigned overall_max = 0;
  longint unsigned overall_min = 0;
  int unsigned reserved = 0;
  longint unsigned updates[$];
  longint unsigned low;
  longint unsigned high;
  string intervals;

  set_watchdog(80_000);
  stream_power_on();

  // Program every instance for a run on its TAP seeds
  for (int unsigned k = 0; k < NumInst; k++) begin
    stream_cfgs[k] = stream_cfg(k, seeds, 4);
    stream_configure(k);
  end
  stream_wait("configuration", 30_000);
  $display("seed_rate: %0d instances programmed for runs of %0d TAP seeds", NumInst, seeds);

  // Stream the seeds interleaved over the nodes with nothing owed
  foreach (first[k]) first[k] = transfer_log[k].size();
  ring_first = ring_log.size();
  start = cycle;
  for (int unsigned s = 0; s < seeds; s++) begin
    for (int unsigned k = 0; k < NumInst; k++) begin
      void'(stream_seed(k, 16'(256 * k + s), stream_cfgs[k].seeds[s]));
    end
  end
  for (int unsigned k = 0; k < NumInst; k++) wait_port_seeds(k, first[k], seeds, "seed_rate");
  $display("seed_rate: %0d seeds reached every instance in %0d tck cycles", seeds, cycle - start);
  for (int i = ring_first; i < ring_log.size(); i++) begin
    if (ring_log[i].slot.kind == KindEmpty && ring_log[i].slot.addr != AddrHost) reserved++;
  end
  check(reserved == 0, $sformatf("seed_rate: %0d reserved slots while nothing was owed", reserved));

  // Measure the intervals between seed Update-DRs of each instance
  for (int unsigned k = 0; k < NumInst; k++) begin
    updates.delete();
    low = 0;
    high = 0;
    for (int i = first[k]; i < transfer_log[k].size(); i++) begin
      if (transfer_log[k][i].seed && transfer_log[k][i].update) begin
        updates.push_back(transfer_log[k][i].capture + TdrWidth + 1);
      end
    end
    intervals = "";
    for (int i = 1; i < updates.size(); i++) begin
      longint unsigned interval = updates[i] - updates[i-1];
      if (low == 0 || interval < low) low = interval;
      if (interval > high) high = interval;
      intervals = {intervals, $sformatf(" %0d", interval)};
    end
    $display("seed_rate: intervals of instance %0d:%s", k, intervals);
    $display("MEASURE ssn_seed_interval_node%0d_tck min %0d max %0d mean %0d", k, low, high,
             updates.size() > 1 ? (updates[$] - updates[0]) / (updates.size() - 1) : 0);
    check(high <= 80, $sformatf("seed_rate: instance %0d waited %0d tck cycles between seeds", k,
                                high));
    if (high > overall_max) overall_max = high;
    if (overall_min == 0 || low < overall_min) overall_min = low;
    check_port_seeds(k, stream_cfgs[k].seeds, first[k], "seed_rate");
  end
  $display("MEASURE ssn_seed_interval_tck min %0d max %0d (limit 80)", overall_min, overall_max);

  // Read back the counters of every instance and the host credits
  for (int unsigned k = 0; k < NumInst; k++) begin
    void'(stream_read(k, RegTapSeedCount, seeds));
    void'(stream_read(k, RegSeedFifo, seeds));
  end
  stream_wait("seed counts");
  repeat (100) @(posedge tck);
  ssn.seeds_settled();
  check_credits(32'hAAAA, "seed_rate");
  $display("seed_rate: TAP_SEED_COUNT and SEED_FIFO show %0d on every instance", seeds);

  // Run every instance on the streamed seeds
  for (int unsigned k = 0; k < NumInst; k++) void'(stream_write(k, RegCtrl, LbistCtrlStart));
  stream_finish_runs("seed_rate");
  for (int unsigned k = 0; k < NumInst; k++) void'(stream_read(k, RegSeedFifo, 0));
  stream_wait("FIFO after the runs");
  check_err("seed_rate");
  stream_end("seed_rate");
endtask

task automatic test_group_requests();
  logic [63:0] group0_seeds[$];
  logic [63:0] group1_seeds[$];
  logic [63:0] node1_seeds[$];
  int unsigned id;
  int unsigned second_id;
  int first[NumInst];
  int index;
  int read2;
  int release_index;
  int behind_index;
  longint unsigned confirm;

  set_watchdog(40_000);
  stream_power_on();

  // Send group seeds, each taking a credit from every member
  foreach (first[k]) first[k] = transfer_log[k].size();
  for (int unsigned s = 0; s < 2; s++) begin
    group0_seeds.push_back({$urandom, $urandom});
    void'(stream_seed(AddrGroupBase, 16'(16'h8000 + s), group0_seeds[s]));
  end
  id = stream_send(read_slot(AddrHost, HostRegCredits), "CREDITS after two group 0 seeds");
  group1_seeds.push_back({$urandom, $urandom});
  void'(stream_seed(AddrGroupBase + 1, 16'h9000, group1_seeds[0]));
  second_id = stream_send(read_slot(AddrHost, HostRegCredits), "CREDITS after a group 1 seed");
  stream_wait("group seeds");
  check(result_data(id) == 32'hAA00, $sformatf(
        "group_requests: CREDITS 0x%08h after two group 0 seeds, expected 0x0000AA00",
        result_data(id)));
  check(result_data(second_id) == 32'h5500, $sformatf(
        "group_requests: CREDITS 0x%08h after a group 1 seed, expected 0x00005500",
        result_data(second_id)));
  for (int unsigned k = 0; k < NumInst; k++) begin
    wait_port_seeds(k, first[k], k < 4 ? 2 : 1, "group seeds");
  end
  for (int unsigned k = 0; k < NumInst; k++) begin
    if (k < 4) check_port_seeds(k, group0_seeds, first[k], "group seeds");
    else check_port_seeds(k, group1_seeds, first[k], "group seeds");
  end
  void'(stream_send(read_slot(AddrGroupBase, RegTapSeedCount), "seed count of group 0",
                    answer_read(2)));
  void'(stream_send(read_slot(AddrGroupBase + 1, RegTapSeedCount), "seed count of group 1",
                    answer_read(1)));
  stream_wait("group seed counts");
  repeat (100) @(posedge tck);
  ssn.seeds_settled();
  check_credits(32'hAAAA, "group seeds settled");
  $display("group_requests: group seeds reached every member, credits taken from each");

  // Write by group and read back from every node
  void'(stream_send(write_slot(AddrGroupBase, RegHoldoff, 32'h40), "HOLDOFF of group 0"));
  void'(stream_send(write_slot(AddrGroupBase + 1, RegHoldoff, 32'h41), "HOLDOFF of group 1"));
  for (int unsigned k = 0; k < NumInst; k++) void'(stream_read(k, RegHoldoff, k < 4 ? 32'h40 : 32'h41));
  void'(stream_send(read_slot(AddrGroupBase + 1, RegHoldoff), "HOLDOFF of group 1",
                    answer_read(32'h41)));
  stream_wait("group commands");
  $display("group_requests: group commands answered by every member");

  // Hold a group command behind the one member that owes
  index = sink_log.size();
  void'(stream_read(2, RegId, BlockId));
  void'(stream_send(write_slot(AddrGroupBase, RegIrqEnable, 32'h5), "IRQ_ENABLE of group 0"));
  void'(stream_read(5, RegId, BlockId));
  stream_wait("group command behind node 2");
  read2 = sink_find(KindResult, 4'h2, result_tag(AnswerRead, CodeOk, RegId), '1, index);
  release_index = ring_find(KindWrite, AddrGroupBase, 16'(RegIrqEnable));
  behind_index = ring_find(KindRead, 4'h5, 16'(RegId), release_index < 0 ? 0 : release_index);
  check(read2 >= 0 && release_index >= 0 && behind_index >= 0,
        "group_requests: read of node 2, group write or read of node 5 not seen");
  if (read2 >= 0 && release_index >= 0 && behind_index >= 0) begin
    longint unsigned released = ring_cycle(release_index);
    $display("MEASURE ssn_group_release_tck %0d (node 2 RESULT at the sink to the group WRITE leaving)",
             released - sink_cycle(read2));
    check(released > sink_cycle(read2) && released <= sink_cycle(read2) + 12, $sformatf(
          "group_requests: group write left %0d tck cycles after the RESULT of node 2 reached the sink",
          longint'(released) - longint'(sink_cycle(read2))));
    check(ring_cycle(behind_index) > released,
          "group_requests: read of node 5 passed the waiting group write");
    for (int unsigned k = 0; k < 4; k++) begin
      if (k == 2) continue;
      check(sink_find(KindResult, 4'(k), result_tag(AnswerWrite, CodeOk, RegIrqEnable), '1,
                      index) > read2, $sformatf(
            "group_requests: node %0d answered the group write before node 2 answered its read", k));
    end
  end
  $display("group_requests: group write waited for node 2 and blocked the slots behind it");

  // Hold a group seed behind the one member without a credit
  foreach (first[k]) first[k] = transfer_log[k].size();
  for (int unsigned s = 0; s < 2; s++) begin
    node1_seeds.push_back({$urandom, $urandom});
    void'(stream_seed(1, 16'(16'h1000 + s), node1_seeds[s]));
  end
  group0_seeds.delete();
  group0_seeds.push_back({$urandom, $urandom});
  void'(stream_seed(AddrGroupBase, 16'h8002, group0_seeds[0]));
  void'(stream_read(6, RegTapSeedCount, 1));
  stream_wait("group seed behind node 1");
  wait_port_seeds(1, first[1], 3, "group seed behind node 1");
  wait_port_seeds(0, first[0], 1, "group seed behind node 1");
  node1_seeds.push_back(group0_seeds[0]);
  check_port_seeds(1, node1_seeds, first[1], "group seed behind node 1");
  for (int unsigned k = 0; k < 4; k++) begin
    if (k != 1) check_port_seeds(k, group0_seeds, first[k], "group seed behind node 1");
  end

  // Check that the group seed left only after node 1's first credit came
  // back, which the node returns at that seed's Update-DR
  release_index = ring_find(KindSeed, AddrGroupBase, 16'h8002);
  confirm = 0;
  begin
    int seed_transfers = 0;
    for (int i = first[1]; i < transfer_log[1].size(); i++) begin
      if (transfer_log[1][i].seed) begin
        seed_transfers++;
        if (seed_transfers == 1) confirm = transfer_log[1][i].capture;
      end
    end
  end
  check(release_index >= 0 && confirm != 0, "group_requests: group seed or node 1's first seed not seen");
  if (release_index >= 0 && confirm != 0) begin
    $display("MEASURE ssn_group_seed_wait_tck %0d (Update-DR of node 1's first seed to the group SEED leaving)",
             ring_cycle(release_index) - (confirm + 65));
    check(ring_cycle(release_index) > confirm + 65, $sformatf(
          "group_requests: group seed left %0d tck cycles after the capture of node 1's first seed",
          longint'(ring_cycle(release_index)) - longint'(confirm)));
  end
  repeat (100) @(posedge tck);
  ssn.seeds_settled();
  check_credits(32'hAAAA, "group seeds settled");
  id = stream_send(read_slot(AddrGroupBase, RegTapSeedCount), "seed count of group 0",
                   answer_read(0, 0));
  stream_wait("final seed counts");
  for (int unsigned k = 0; k < 4; k++) begin
    logic [31:0] count = 0;
    for (int unsigned r = 0; r < ssn.responses_of(id); r++) begin
      slot_t slot = ssn.response_of(id, r);
      if (slot.addr == 4'(k)) count = slot.data[31:0];
    end
    check(count == (k == 1 ? 5 : 3), $sformatf(
          "group_requests: TAP_SEED_COUNT of instance %0d is %0d", k, count));
  end
  $display("group_requests: group seed waited for node 1's credit");
  check_err("group_requests");
  stream_end("group_requests");
endtask

// Fill the TAP seed FIFO of one instance while it is idle
task automatic fill_fifo(input int unsigned node, input logic [63:0] seeds[$], input string label);
  int first = transfer_log[node].size();
  longint unsigned start = cycle;
  foreach (seeds[s]) void'(stream_seed(node, 16'(256 * node + s), seeds[s]));
  wait_port_seeds(node, first, seeds.size(), label, 30_000);
  void'(stream_read(node, RegTapSeedCount, seeds.size()));
  void'(stream_read(node, RegSeedFifo, seeds.size()));
  stream_wait(label);
  check_port_seeds(node, seeds, first, label);
  $display("%s: %0d seeds in the FIFO of instance %0d after %0d tck cycles", label, seeds.size(),
           node, cycle - start);
endtask

task automatic test_credits_exhausted();
  logic [63:0] fill[$];
  logic [63:0] late[3];
  int unsigned late_id[3];
  int unsigned credits_id[2];
  int first;
  int seed_index;
  int read_index;
  int credits_index;
  longint unsigned last;

  set_watchdog(40_000);
  stream_power_on();
  for (int unsigned s = 0; s < FifoDepth; s++) fill.push_back({$urandom, $urandom});
  fill_fifo(3, fill, "credits_exhausted");

  // Shorten the wait on a full FIFO
  void'(stream_send(config_slot(4'h3, SettingWaitLimit, 16'd300), "node 3 WAIT_LIMIT 300"));
  stream_wait("node 3 wait limit");

  // Park two seeds in node 3 and the third at the head of the host
  first = transfer_log[3].size();
  foreach (late[i]) late[i] = {$urandom, $urandom};
  late_id[0] = stream_seed(3, 16'h0340, late[0]);
  late_id[1] = stream_seed(3, 16'h0341, late[1]);
  credits_id[0] = stream_send(read_slot(AddrHost, HostRegCredits), "CREDITS with node 3 full");
  late_id[2] = stream_seed(3, 16'h0342, late[2]);
  void'(stream_read(5, RegId, BlockId));
  credits_id[1] = stream_send(read_slot(AddrHost, HostRegCredits), "CREDITS behind the third seed");
  foreach (late[i]) begin
    expect_seed_error(late_id[i], 3, ErrSeedTimeout, 16'(16'h0340 + i), $sformatf(
                      "timeout of late seed %0d", i));
  end
  stream_wait("late seeds", 6_000);
  check(result_data(credits_id[0]) == 32'hAA2A, $sformatf(
        "credits_exhausted: CREDITS 0x%08h with two seeds held by node 3, expected 0x0000AA2A",
        result_data(credits_id[0])));
  check(result_data(credits_id[1]) == 32'hAA2A, $sformatf(
        "credits_exhausted: CREDITS 0x%08h after the third seed went, expected 0x0000AA2A",
        result_data(credits_id[1])));

  // Check that the third seed waited for the first timeout and blocked node 5's read
  foreach (late[i]) begin
    int unsigned attempts = seed_attempts(3, late[i], first, last);
    $display("credits_exhausted: late seed %0d tried %0d times", i, attempts);
    check(attempts == 6, $sformatf(
          "credits_exhausted: late seed %0d tried %0d times before its timeout, expected 6", i,
          attempts));
  end
  void'(seed_attempts(3, late[0], first, last));
  seed_index = ring_find(KindSeed, 4'h3, 16'h0342);
  read_index = ring_find(KindRead, 4'h5, 16'(RegId));
  credits_index = ring_find(KindResult, AddrHost, result_tag(AnswerRead, CodeOk, HostRegCredits));
  check(seed_index >= 0 && read_index > seed_index && credits_index >= 0,
        "credits_exhausted: third seed, read of node 5 or CREDITS missing or out of order");
  if (seed_index >= 0) begin
    check(ring_cycle(seed_index) > last + 55, $sformatf(
          "credits_exhausted: third seed left at %0d, before the first timed out (capture %0d)",
          ring_cycle(seed_index), last));
    $display("MEASURE ssn_seed_head_wait_tck %0d (third seed to node 3 at the head)",
             ring_cycle(seed_index) - ring_cycle(credits_index));
  end
  check(port_seed_count(3, first) == 0, "credits_exhausted: a seed entered the full FIFO");

  // Check the credits and that the FIFO still holds the first 64
  repeat (100) @(posedge tck);
  ssn.seeds_settled();
  check_credits(32'hAAAA, "credits_exhausted");
  void'(stream_read(3, RegTapSeedCount, FifoDepth));
  void'(stream_read(3, RegSeedFifo, FifoDepth));
  stream_wait("FIFO after the timeouts");
  $display("credits_exhausted: third seed held the head until a credit came back");
  check_err("credits_exhausted");
  stream_end("credits_exhausted");
endtask

task automatic test_host_wait_limit();
  int read_index;
  int error_index;
  int behind_index;
  int limit = 60;
  int first;
  logic [63:0] seeds[$];
  logic [31:0] value;

  set_watchdog(30_000);
  stream_power_on();
  stream_host_write(HostRegWaitLimit, 32'(limit));

  // Hold a command behind a read of the same node past the limit
  first = transfer_log[2].size();
  void'(stream_read(2, RegId, BlockId));
  void'(stream_send_late(write_slot(4'h2, RegHoldoff, 32'h55), "write of node 2 behind its read"));
  void'(stream_read(6, RegId, BlockId));
  void'(stream_send(read_slot(AddrHost, HostRegFlags), "FLAGS after a host timeout"));
  stream_wait("command past the limit");
  read_index = ring_find(KindRead, 4'h2, 16'(RegId));
  error_index = ring_find(KindError, AddrHost, error_tag(ErrHostTimeout, KindWrite, 4'h2));
  behind_index = ring_find(KindRead, 4'h6, 16'(RegId));
  check(read_index >= 0 && error_index > read_index && behind_index > error_index,
        "host_wait_limit: read, refusal and the read behind it not in order");
  if (read_index >= 0 && error_index > read_index && behind_index > error_index) begin
    longint unsigned waited = ring_cycle(error_index) - ring_cycle(read_index) - 6;
    $display("MEASURE ssn_host_timeout_tck %0d at WAIT_LIMIT %0d (read at frame position %0d, refusal at %0d)",
             waited, limit, ring_log[read_index].position, ring_log[error_index].position);
    check(waited >= limit && waited <= limit + 12, $sformatf(
          "host_wait_limit: refused after %0d tck cycles at WAIT_LIMIT %0d", waited, limit));
    check(ring_log[error_index].position % 4 != 3, $sformatf(
          "host_wait_limit: refusal at frame position %0d", ring_log[error_index].position));
    check(ring_cycle(behind_index) - ring_cycle(error_index) <= 12,
          "host_wait_limit: slot behind the refusal did not follow it");
  end
  begin
    int updates = 0;
    for (int i = first; i < transfer_log[2].size(); i++) begin
      if (!transfer_log[2][i].seed && transfer_log[2][i].update) updates++;
    end
    check(updates == 1, $sformatf("host_wait_limit: instance 2 took %0d commands, expected 1",
                                  updates));
  end
  check_err("command past the limit");
  $display("host_wait_limit: command refused with HOST_TIMEOUT, the slots behind it went");

  // Refuse a seed that has no credit
  first = transfer_log[4].size();
  for (int unsigned s = 0; s < 2; s++) begin
    seeds.push_back({$urandom, $urandom});
    void'(stream_seed(4, 16'(16'h4400 + s), seeds[s]));
  end
  void'(stream_send_late(seed_slot(4'h4, 16'h4402, {$urandom, $urandom}),
                         "third seed of node 4"));
  void'(stream_read(4, RegTapSeedCount, 2));
  stream_wait("seed past the limit");
  check_port_seeds(4, seeds, first, "seed past the limit");
  $display("host_wait_limit: seed without a credit refused, the read behind it counted two seeds");

  // Refuse at the first decision with a limit of 0
  stream_host_write(HostRegFlags, 32'h1F);
  stream_host_write(HostRegWaitLimit, 32'h0);
  void'(stream_read(1, RegId, BlockId));
  void'(stream_send_late(read_slot(4'h1, RegHoldoff), "second read of node 1"));
  void'(stream_read(3, RegId, BlockId));
  stream_wait("limit 0");
  read_index = ring_find(KindRead, 4'h1, 16'(RegId));
  error_index = ring_find(KindError, AddrHost, error_tag(ErrHostTimeout, KindRead, 4'h1));
  if (read_index >= 0 && error_index > read_index) begin
    $display("MEASURE ssn_host_timeout_limit0_tck %0d", ring_cycle(error_index) -
                                                       ring_cycle(read_index) - 6);
    check(ring_cycle(error_index) - ring_cycle(read_index) <= 12, $sformatf(
          "host_wait_limit: refusal at limit 0 came %0d tck cycles after the read",
          ring_cycle(error_index) - ring_cycle(read_index)));
  end else begin
    check(1'b0, "host_wait_limit: refusal at limit 0 not seen");
  end
  check_err("limit 0");

  // Let waits shorter than the limit go
  stream_host_write(HostRegFlags, 32'h1F);
  stream_host_write(HostRegWaitLimit, 32'd400);
  void'(stream_read(2, RegHoldoff, 32'h0, 32'h0));
  void'(stream_write(2, RegHoldoff, 32'h66));
  void'(stream_read(2, RegHoldoff, 32'h66));
  void'(stream_send(read_slot(AddrHost, HostRegFlags), "FLAGS after waits within the limit"));
  stream_wait("within the limit");
  stream_host_write(HostRegWaitLimit, 32'(HostWaitReset));
  stream_host_read(HostRegWaitLimit, value);
  check_err("host_wait_limit");
  $display("host_wait_limit: waits within the limit left no error");
  stream_end("host_wait_limit");
endtask

task automatic test_flush();
  logic [63:0] seeds[$];
  logic [63:0] kept[$];
  int unsigned id;
  int first[NumInst];
  int flush_index;
  int seed_index;
  answer_t answer;

  set_watchdog(30_000);
  stream_power_on(1'b0);
  foreach (first[k]) first[k] = transfer_log[k].size();

  // Flush a node that holds nothing
  answer = answer_ok();
  answer.check_flushed = 1'b1;
  answer.flushed = 0;
  void'(stream_send(flush_slot(4'h1), "FLUSH of node 1 with no seed", answer));
  stream_wait("flush of nothing");
  $display("flush: FLUSH with no seed answered 0");

  // Flush one and two held seeds while the network is off
  seeds.push_back({$urandom, $urandom});
  id = stream_seed(3, 16'h3100, seeds[0]);
  expect_seed_error(id, 3, ErrSeedFlushed, 16'h3100, "flushed seed of node 3");
  answer.flushed = 1;
  void'(stream_send(flush_slot(4'h3), "FLUSH of node 3 with one seed", answer));
  for (int unsigned s = 0; s < 2; s++) begin
    seeds.push_back({$urandom, $urandom});
    id = stream_seed(4, 16'(16'h4100 + s), seeds[$]);
    expect_seed_error(id, 4, ErrSeedFlushed, 16'(16'h4100 + s), $sformatf(
                      "flushed seed %0d of node 4", s));
  end
  answer.flushed = 2;
  void'(stream_send(flush_slot(4'h4), "FLUSH of node 4 with two seeds", answer));
  kept.push_back({$urandom, $urandom});
  void'(stream_seed(4, 16'h4102, kept[0]));
  stream_wait("flush while off");
  repeat (60) @(posedge tck);
  check_credits(32'hA9AA, "flush while off");
  $display("flush: one and two held seeds flushed in order, a later seed kept");

  // Turn the network on and serve the kept seed
  ssn_en = 1'b1;
  wait_port_seeds(4, first[4], 1, "kept seed");
  void'(stream_read(4, RegTapSeedCount, 1));
  void'(stream_read(3, RegTapSeedCount, 0));
  stream_wait("kept seed");
  check_port_seeds(4, kept, first[4], "kept seed");
  check(port_seed_count(3, first[3]) == 0, "flush: a flushed seed of node 3 reached its instance");
  $display("flush: kept seed reached instance 4, none of the flushed ones did");

  // Flush while the first seed is being pushed
  first[2] = transfer_log[2].size();
  seeds.delete();
  for (int unsigned s = 0; s < 3; s++) seeds.push_back({$urandom, $urandom});
  void'(stream_seed(2, 16'h2100, seeds[0]));
  id = stream_seed(2, 16'h2101, seeds[1]);
  expect_seed_error(id, 2, ErrSeedFlushed, 16'h2101, "flushed second seed of node 2");
  answer.flushed = 1;
  void'(stream_send(flush_slot(4'h2), "FLUSH of node 2 during a seed push", answer));
  void'(stream_seed(2, 16'h2102, seeds[2]));
  stream_wait("flush during a push");
  wait_port_seeds(2, first[2], 2, "flush during a push");
  void'(stream_read(2, RegTapSeedCount, 2));
  stream_wait("seed count after the flush");
  kept.delete();
  kept.push_back(seeds[0]);
  kept.push_back(seeds[2]);
  check_port_seeds(2, kept, first[2], "flush during a push");

  // Check that the FLUSH reached the node during the first transfer
  flush_index = ring_find(KindFlush, 4'h2, 16'h0);
  seed_index = -1;
  for (int i = first[2]; i < transfer_log[2].size(); i++) begin
    if (transfer_log[2][i].seed) begin
      seed_index = i;
      break;
    end
  end
  if (flush_index >= 0 && seed_index >= 0) begin
    longint unsigned arrival = ring_cycle(flush_index) + 2 + SlotWords - 1;
    longint unsigned capture = transfer_log[2][seed_index].capture;
    $display("flush: FLUSH reached node 2 %0d tck cycles after the first seed's capture",
             arrival - capture);
    check(arrival > capture && arrival < capture + TdrWidth + 1, $sformatf(
          "flush: FLUSH reached node 2 outside the first seed transfer (capture %0d, arrival %0d)",
          capture, arrival));
  end else begin
    check(1'b0, "flush: FLUSH of node 2 or its first seed transfer not seen");
  end
  repeat (100) @(posedge tck);
  ssn.seeds_settled();
  check_credits(32'hAAAA, "flush");
  $display("flush: updated seed confirmed, the held one flushed, the later one served");
  check_err("flush");
  stream_end("flush");
endtask

task automatic test_fifo_full_engine();
  int unsigned node = 5;
  int unsigned total = FifoDepth + 2;
  logic [63:0] fill[$];
  logic [63:0] resent[$];
  int unsigned id;
  int unsigned count_id;
  int unsigned held_id[2];
  int first;
  int error_index;
  longint unsigned last;
  answer_t answer;

  set_watchdog(60_000);
  stream_power_on();

  // Program a run that uses 66 seeds
  stream_cfgs[node] = stream_cfg(node, total, 8);
  stream_configure(node);
  stream_wait("configuration", 20_000);
  for (int unsigned s = 0; s < FifoDepth; s++) fill.push_back(stream_cfgs[node].seeds[s]);
  fill_fifo(node, fill, "fifo_full_engine");

  // Time out a seed that waits on the full FIFO
  void'(stream_send(config_slot(4'(node), SettingWaitLimit, 16'd300), "node 5 WAIT_LIMIT 300"));
  stream_wait("node 5 wait limit");
  first = transfer_log[node].size();
  id = stream_seed(node, 16'h05F0, stream_cfgs[node].seeds[FifoDepth]);
  expect_seed_error(id, node, ErrSeedTimeout, 16'h05F0, "seed on a full FIFO");
  stream_wait("seed timeout", 4_000);
  error_index = sink_find(KindError, 4'(node), error_tag(ErrSeedTimeout, KindSeed, 4'(node)));
  begin
    int unsigned attempts = seed_attempts(node, stream_cfgs[node].seeds[FifoDepth], first, last);
    check(attempts == 6, $sformatf("fifo_full_engine: seed tried %0d times at WAIT_LIMIT 300, expected 6",
                                   attempts));
    if (error_index >= 0) begin
      $display("MEASURE ssn_seed_timeout_tck %0d at node WAIT_LIMIT 300 (%0d tries, first capture to ERROR at the sink)",
               sink_cycle(error_index) - transfer_log[node][first].capture, attempts);
    end
  end
  $display("fifo_full_engine: SEED_TIMEOUT on the full FIFO");

  // Flush two seeds held in the engine and the buffer
  id = stream_send(config_slot(4'(node), SettingWaitLimit, 16'd4096), "node 5 WAIT_LIMIT 4096");
  wait_request(id, "node 5 wait limit back");
  for (int unsigned s = 0; s < 2; s++) begin
    held_id[s] = stream_seed(node, 16'(16'h0540 + s), stream_cfgs[node].seeds[FifoDepth+s]);
  end
  while (host_out.size() != 0) @(posedge tck);
  repeat (200) @(posedge tck);
  for (int unsigned s = 0; s < 2; s++) begin
    expect_seed_error(held_id[s], node, ErrSeedFlushed, 16'(16'h0540 + s), $sformatf(
                      "flushed seed %0d on the full FIFO", s));
  end
  answer = answer_ok();
  answer.flushed = 2;
  answer.check_flushed = 1'b1;
  void'(stream_send(flush_slot(4'(node)), "FLUSH of node 5 with a full FIFO", answer));
  stream_wait("flush on a full FIFO", 20_000);
  begin
    int flush_index = ring_find(KindFlush, 4'(node), 16'h0);
    int result_index = sink_find(KindResult, 4'(node), result_tag(AnswerFlush, CodeOk, 12'h0),
                                 16'hF000);
    $display("fifo_full_engine: FLUSH left the host at tck cycle %0d, its RESULT reached the sink at %0d",
             ring_cycle(flush_index), sink_cycle(result_index));
  end
  check(port_seed_count(node, first) == 0, "fifo_full_engine: a seed entered the full FIFO");
  $display("fifo_full_engine: seeds in the engine and the buffer flushed");

  // Start the run, then resend from TAP_SEED_COUNT
  count_id = stream_read(node, RegTapSeedCount, FifoDepth);
  void'(stream_read(node, RegSeedFifo, FifoDepth));
  stream_wait("count before the run");
  first = transfer_log[node].size();
  void'(stream_write(node, RegCtrl, LbistCtrlStart));
  for (int unsigned s = result_data(count_id); s < total; s++) begin
    resent.push_back(stream_cfgs[node].seeds[s]);
    void'(stream_seed(node, 16'(16'h0560 + s), stream_cfgs[node].seeds[s]));
  end
  stream_wait("resent seeds");
  wait_port_seeds(node, first, resent.size(), "resent seeds");
  check_port_seeds(node, resent, first, "resent seeds");
  stream_finish_runs("fifo_full_engine");
  void'(stream_read(node, RegTapSeedCount, resent.size()));
  void'(stream_read(node, RegSeedFifo, 0));
  stream_wait("counts after the run");
  repeat (100) @(posedge tck);
  ssn.seeds_settled();
  check_credits(32'hAAAA, "fifo_full_engine");
  check_err("fifo_full_engine");
  stream_end("fifo_full_engine");
endtask

// Spell the transfers of one port as letters: S and s for a seed with and without
// update, A and a for an access
function automatic string port_trace(input int unsigned node, input int from, input int count);
  string text = "";
  for (int i = from; i < transfer_log[node].size() && i < from + count; i++) begin
    if (transfer_log[node][i].seed) text = {text, transfer_log[node][i].update ? "S" : "s"};
    else text = {text, transfer_log[node][i].update ? "A" : "a"};
  end
  return text;
endfunction

task automatic test_order_seed_start();
  int unsigned node = 6;
  int first;
  logic [63:0] seeds[$];
  string trace;
  kl_ssn_access_cmd_t command;

  set_watchdog(30_000);
  stream_power_on();
  stream_cfgs[node] = stream_cfg(node, 2, 2);
  stream_configure(node);
  stream_wait("configuration", 20_000);

  // Send SEED, SEED and START back to back
  first = transfer_log[node].size();
  for (int unsigned s = 0; s < 2; s++) begin
    seeds.push_back(stream_cfgs[node].seeds[s]);
    void'(stream_seed(node, 16'(16'h0600 + s), seeds[s]));
  end
  void'(stream_write(node, RegCtrl, LbistCtrlStart));
  stream_wait("seeds and START");
  repeat (20) @(posedge tck);

  // Check that both seeds were updated and confirmed before the START
  trace = port_trace(node, first, 5);
  $display("order_seed_start: transfers at instance %0d: %s", node, trace);
  check(trace == "SSsAa", $sformatf(
        "order_seed_start: transfers %s at instance %0d, expected SSsAa", trace, node));
  check_port_seeds(node, seeds, first, "order_seed_start");
  if (trace == "SSsAa") begin
    command = transfer_log[node][first+3].value;
    check(command.valid && command.write && command.addr == RegCtrl && command.wdata == LbistCtrlStart,
          $sformatf("order_seed_start: access command %016h is not the START", command));
  end

  // Run on the two seeds
  stream_finish_runs("order_seed_start");
  check_err("order_seed_start");
  stream_end("order_seed_start");
endtask

task automatic test_order_seed_read();
  int unsigned node = 7;
  int first;
  int unsigned id;
  int unsigned group_id;
  logic [63:0] seeds[$];
  string trace;

  set_watchdog(30_000);
  stream_power_on();

  // Send SEED, SEED and a READ of the count
  first = transfer_log[node].size();
  for (int unsigned s = 0; s < 2; s++) begin
    seeds.push_back({$urandom, $urandom});
    void'(stream_seed(node, 16'(16'h0700 + s), seeds[s]));
  end
  void'(stream_read(node, RegTapSeedCount, 2));
  void'(stream_read(node, RegSeedFifo, 2));
  stream_wait("seeds and read");
  repeat (20) @(posedge tck);
  trace = port_trace(node, first, 7);
  $display("order_seed_read: transfers at instance %0d: %s", node, trace);
  check(trace == "SSsAaAa", $sformatf(
        "order_seed_read: transfers %s at instance %0d, expected SSsAaAa", trace, node));
  check_port_seeds(node, seeds, first, "order_seed_read");

  // Repeat through group 1
  for (int unsigned s = 0; s < 2; s++) begin
    seeds.push_back({$urandom, $urandom});
    void'(stream_seed(AddrGroupBase + 1, 16'(16'h9700 + s), seeds[$]));
  end
  group_id = stream_send(read_slot(AddrGroupBase + 1, RegTapSeedCount), "seed count of group 1",
                         answer_read(0, 0));
  stream_wait("group seeds and read");
  for (int unsigned r = 0; r < ssn.responses_of(group_id); r++) begin
    slot_t slot = ssn.response_of(group_id, r);
    check(slot.data[31:0] == (slot.addr == 4'(node) ? 4 : 2), $sformatf(
          "order_seed_read: TAP_SEED_COUNT %0d from node %0d after the group seeds",
          slot.data[31:0], slot.addr));
  end

  // Send a seed after each READ, which must wait for it
  repeat (100) @(posedge tck);
  ssn.seeds_settled();
  for (int unsigned s = 0; s < 2; s++) begin
    seeds.push_back({$urandom, $urandom});
    void'(stream_seed(node, 16'(16'h0710 + s), seeds[$]));
    void'(stream_read(node, RegTapSeedCount, 5 + s));
  end
  stream_wait("seed, read, seed, read");
  check_port_seeds(node, seeds, first, "order_seed_read");
  $display("order_seed_read: reads counted exactly the seeds that arrived before them");

  // Hold the instance in core reset, so that an ERROR and a RESULT come in order
  void'(stream_send(config_slot(4'(node), SettingWaitLimit, 16'd150), "node 7 WAIT_LIMIT 150"));
  stream_wait("node 7 wait limit");
  core_rst_n[node] = 1'b0;
  repeat (4) @(posedge tck);
  id = stream_seed(node, 16'h0720, {$urandom, $urandom});
  expect_seed_error(id, node, ErrSeedTimeout, 16'h0720, "seed to an instance in reset");
  void'(stream_read(node, RegId, 32'h0, 32'h0, CodeTimeout));
  stream_wait("instance in reset", 4_000);
  core_rst_n[node] = 1'b1;
  repeat (100) @(posedge tck);
  void'(stream_send(config_slot(4'(node), SettingWaitLimit, 16'd4096), "node 7 WAIT_LIMIT 4096"));
  void'(stream_read(node, RegTapSeedCount, 0));
  void'(stream_read(node, RegId, BlockId));
  stream_wait("instance out of reset");
  ssn.seeds_settled();
  check_credits(32'hAAAA, "order_seed_read");
  $display("order_seed_read: ERROR and RESULT left in request order");
  check_err("order_seed_read");
  stream_end("order_seed_read");
endtask

task automatic test_unowed_response_streaming();
  int unsigned node = 2;
  int unsigned slots = 220;
  logic [11:0] host_regs[4] = '{HostRegId, HostRegNodes, HostRegWaitLimit, HostRegFramingCount};
  logic [63:0] seeds[2];
  int unsigned id;
  int first;
  int last_request;
  longint unsigned worst = 0;

  set_watchdog(30_000);
  stream_power_on();
  void'(stream_send(config_slot(4'(node), SettingWaitLimit, 16'd200), "node 2 WAIT_LIMIT 200"));
  stream_wait("node 2 wait limit");

  // Hold instance 2 in core reset, so that its seeds time out
  core_rst_n[node] = 1'b0;
  repeat (4) @(posedge tck);
  first = transfer_log[node].size();
  foreach (seeds[s]) begin
    seeds[s] = {$urandom, $urandom};
    id = stream_seed(node, 16'(16'h0200 + s), seeds[s]);
    expect_seed_error(id, node, ErrSeedTimeout, 16'(16'h0200 + s), $sformatf(
                      "unowed timeout of seed %0d", s));
  end

  // Keep every slot busy with host reads and seeds to nodes after node 2
  for (int unsigned i = 0; i < slots; i++) begin
    if (i % 8 == 7) begin
      void'(stream_seed(5 + (i / 8) % 3, 16'(16'h5000 + i), {$urandom, $urandom}));
    end else begin
      void'(stream_send(read_slot(AddrHost, host_regs[i%4])));
    end
  end
  stream_wait("stream", 8_000);
  last_request = ring_log.size() - 1;
  while (last_request > 0 && ring_log[last_request].slot.kind == KindEmpty) last_request--;

  // Check that each ERROR rode a free EMPTY slot within 16 slots
  foreach (seeds[s]) begin
    int sink_index = sink_find(KindError, 4'(node), error_tag(ErrSeedTimeout, KindSeed, 4'(node)),
                               '1, 0);
    int carrier;
    longint unsigned last;
    longint unsigned ready;
    longint unsigned at_node;
    int unsigned attempts = seed_attempts(node, seeds[s], first, last);
    while (sink_index >= 0 && sink_log[sink_index].slot.data[15:0] != 16'(16'h0200 + s)) begin
      sink_index = sink_find(KindError, 4'(node), error_tag(ErrSeedTimeout, KindSeed, 4'(node)),
                             '1, sink_index + 1);
    end
    if (sink_index < 0 || attempts == 0) begin
      check(1'b0, $sformatf("unowed_response_streaming: timeout of seed %0d not seen", s));
      continue;
    end
    carrier = -1;
    foreach (ring_log[i]) begin
      if (ring_log[i].cycle + NumInst + 1 == sink_cycle(sink_index)) carrier = i;
    end
    check(carrier >= 0 && ring_log[carrier].slot.kind == KindEmpty &&
              ring_log[carrier].slot.addr == AddrHost, $sformatf(
          "unowed_response_streaming: ERROR of seed %0d did not ride a free EMPTY slot", s));
    check(carrier >= 0 && carrier < last_request, $sformatf(
          "unowed_response_streaming: ERROR of seed %0d left after the stream ended", s));
    ready = last + 55;
    at_node = sink_cycle(sink_index) - (NumInst - node + 1);
    $display("unowed_response_streaming: seed %0d tried %0d times, ERROR waited %0d tck cycles",
             s, attempts, at_node - ready);
    check(at_node <= ready + 16 * SlotWords + 2, $sformatf(
          "unowed_response_streaming: ERROR of seed %0d waited %0d tck cycles for a slot", s,
          at_node - ready));
    if (at_node - ready > worst) worst = at_node - ready;
  end
  $display("MEASURE ssn_unowed_error_wait_tck %0d (limit 16 slots, 96 cycles)", worst);

  // Release the instance
  core_rst_n[node] = 1'b1;
  repeat (100) @(posedge tck);
  void'(stream_read(node, RegTapSeedCount, 0));
  stream_wait("instance out of reset");
  repeat (100) @(posedge tck);
  ssn.seeds_settled();
  check_credits(32'hAAAA, "unowed_response_streaming");
  check_err("unowed_response_streaming");
  stream_end("unowed_response_streaming");
endtask

task automatic test_reserved_bound();
  int unsigned intervals = 6;
  int unsigned slots = 360;
  int collect_index[NumInst];
  int last_sink[NumInst];
  longint unsigned wait_max = 0;
  int unsigned gap_max = 0;
  answer_t answer;

  set_watchdog(30_000);
  stream_power_on();

  // Send a COLLECT to every node, then host reads in every slot
  for (int unsigned k = 0; k < NumInst; k++) begin
    answer = answer_ok();
    void'(stream_send(collect_slot(4'(k), 8 * k, intervals), $sformatf("COLLECT of node %0d", k),
                      answer));
  end
  for (int unsigned i = 0; i < slots; i++) void'(stream_send(read_slot(AddrHost, HostRegId)));
  stream_wait("collect under load", 10_000);

  foreach (collect_index[k]) collect_index[k] = ring_find(KindCollect, 4'(k), {
      4'h0, 6'(intervals - 1), 6'(8 * k)});
  foreach (last_sink[k]) last_sink[k] = -1;
  foreach (sink_log[i]) begin
    if (sink_log[i].slot.kind == KindSignature) last_sink[sink_log[i].slot.addr[2:0]] = i;
  end

  // Measure the wait of every SIGNATURE from its result capture to its slot
  foreach (sink_log[i]) begin
    int unsigned k = sink_log[i].slot.addr[2:0];
    longint unsigned at_node;
    longint unsigned capture;
    if (sink_log[i].slot.kind != KindSignature) continue;
    at_node = sink_log[i].cycle - (NumInst - k + 1);
    capture = access_capture_before(k, at_node - 53);
    if (at_node - (capture + 53) > wait_max) wait_max = at_node - (capture + 53);
    check(at_node - (capture + 53) <= 48 * SlotWords + SlotWords, $sformatf(
          "reserved_bound: SIGNATURE of node %0d waited %0d tck cycles for a slot", k,
          at_node - (capture + 53)));
  end

  // Count the reserved slots between offers to a node that owes
  for (int unsigned k = 0; k < NumInst; k++) begin
    int unsigned since = 0;
    longint unsigned owing_end;
    if (collect_index[k] < 0 || last_sink[k] < 0) begin
      check(1'b0, $sformatf("reserved_bound: COLLECT of node %0d or its answers not seen", k));
      continue;
    end
    owing_end = sink_cycle(last_sink[k]) - (NumInst + 1);
    for (int i = collect_index[k] + 1; i < ring_log.size() && ring_log[i].cycle < owing_end; i++) begin
      if (ring_log[i].slot.kind != KindEmpty || ring_log[i].slot.addr == AddrHost) continue;
      if (ring_log[i].slot.addr == 4'(k)) begin
        since = 0;
      end else begin
        since++;
        if (since > gap_max) gap_max = since;
      end
    end
  end
  $display("MEASURE ssn_reserved_wait_max_tck %0d (bound 48 slots, 288 cycles)", wait_max);
  $display("MEASURE ssn_reserved_offer_gap_max %0d reserved slots to other nodes (bound 7)",
           gap_max);
  check(gap_max <= 7, $sformatf(
        "reserved_bound: a node that owed saw %0d reserved slots of other nodes in a row", gap_max));
  check_err("reserved_bound");
  stream_end("reserved_bound");
endtask

task automatic test_errors_stream();
  logic [3:0] bad_kinds[10] = '{
      4'h7, 4'hB, 4'hC, 4'hD, 4'hE, 4'hF, KindEmpty, KindResult, KindSignature, KindError
  };
  logic [3:0] host_kinds[4] = '{KindSeed, KindCollect, KindConfig, KindFlush};
  logic [3:0] request_kinds[6] = '{KindSeed, KindWrite, KindRead, KindCollect, KindConfig, KindFlush};
  int unsigned next_node = 0;
  int error_index;
  logic [31:0] value;

  set_watchdog(40_000);
  stream_power_on();
  u_src.gap_percent = 20;

  // Stream refused slots between host reads and node requests
  err_rise_cycle = 0;
  foreach (bad_kinds[i]) begin
    void'(stream_send(make_slot(bad_kinds[i], 4'(i % 8), 16'(16'hE000 + i), {$urandom, $urandom}),
                      $sformatf("kind 0x%0h to node %0d", bad_kinds[i], i % 8)));
    void'(stream_read(next_node, RegId, BlockId));
    next_node = (next_node + 3) % NumInst;
    void'(stream_send(make_slot(bad_kinds[i], AddrHost, 16'(16'hE100 + i), '0), $sformatf(
                      "kind 0x%0h to the host", bad_kinds[i])));
    void'(stream_send(read_slot(AddrHost, HostRegFlags), "FLAGS in the stream"));
  end
  foreach (host_kinds[i]) begin
    void'(stream_send(make_slot(host_kinds[i], AddrHost, 16'(16'hE200 + i), {$urandom, $urandom}),
                      $sformatf("%s to the host", kind_name(host_kinds[i]))));
  end
  for (logic [3:0] a = 4'hA; a <= 4'hE; a++) begin
    foreach (request_kinds[i]) begin
      void'(stream_send(make_slot(request_kinds[i], a, 16'(16'hE300 + 16 * a + i), {$urandom, $urandom}),
                        $sformatf("%s to group %0d", kind_name(request_kinds[i]), a - AddrGroupBase)));
    end
    void'(stream_send(make_slot(4'hC, a, 16'(16'hE400 + a), '0), $sformatf(
                      "unknown kind to group %0d", a - AddrGroupBase)));
    void'(stream_send(read_slot(AddrGroupBase + 4'(a % 2), RegId), "", answer_read(BlockId)));
    void'(stream_send(read_slot(AddrHost, HostRegFlags), "FLAGS in the stream"));
  end
  void'(stream_send(read_slot(AddrHost, HostRegCredits), "CREDITS after refused seeds"));
  stream_wait("refused stream", 20_000);
  check_err("refused stream");
  error_index = ring_find(KindError, AddrHost, error_tag(ErrUnknownKind, 4'h7, 4'h0));
  if (error_index >= 0 && err_rise_cycle != 0) begin
    $display("MEASURE ssn_err_rise_tck %0d (first refusal leaving the host to err_o)",
             err_rise_cycle - ring_cycle(error_index));
    check(err_rise_cycle >= ring_cycle(error_index) - 1 && err_rise_cycle <= ring_cycle(error_index) + 8,
          $sformatf("errors_stream: err_o rose %0d tck cycles after the first refusal left",
                    longint'(err_rise_cycle) - longint'(ring_cycle(error_index))));
  end else begin
    check(1'b0, "errors_stream: first refusal or the rise of err_o not seen");
  end
  $display("errors_stream: %0d refusals in place among the host responses", 10 * 2 + 4 + 5 * 7);

  // Check that each class alone sets its own flag
  stream_host_write(HostRegFlags, 32'h1F);
  check_err("flags cleared");
  void'(stream_send(make_slot(4'hD, 4'h5, 16'hE500, '0), "unknown kind alone"));
  void'(stream_send(read_slot(AddrHost, HostRegFlags), "FLAGS after an unknown kind"));
  stream_wait("unknown kind alone");
  stream_host_read(HostRegFlags, value);
  check(value == 32'h2, $sformatf("errors_stream: FLAGS 0x%08h after an unknown kind", value));
  check_err("unknown kind alone");
  stream_host_write(HostRegFlags, 32'h2);
  void'(stream_send(seed_slot(4'hB, 16'hE501, {$urandom, $urandom}), "seed to group 3 alone"));
  void'(stream_send(read_slot(AddrHost, HostRegFlags), "FLAGS after a bad address"));
  stream_wait("bad address alone");
  stream_host_read(HostRegFlags, value);
  check(value == 32'h4, $sformatf("errors_stream: FLAGS 0x%08h after a bad address", value));
  check_err("bad address alone");
  stream_host_write(HostRegFlags, 32'h4);
  check_err("errors_stream");
  check_credits(32'hAAAA, "errors_stream");
  $display("errors_stream: each refusal sets its own flag and err_o follows FLAGS");
  stream_end("errors_stream");
endtask
