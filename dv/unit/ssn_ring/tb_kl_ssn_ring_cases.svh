// kl_ssn_top ring scenarios

// Wait until the chip TAP has the port of every node
task automatic wait_chip_owns(input string name, input longint unsigned limit = 2_000);
  longint unsigned start = cycle;
  bit all_chip = 1'b0;
  while (!all_chip && cycle - start <= limit) begin
    tick();
    all_chip = 1'b1;
    foreach (chip_owns[k]) all_chip &= chip_owns[k];
  end
  check(all_chip, $sformatf("%s: the chip TAP has every port within %0d cycles", name, limit));
endtask

task automatic set_ssn_en(input bit value);
  @(negedge tck);
  ssn_en = value;
endtask

function automatic void set_cut_ok(input bit value);
  for (int unsigned k = 0; k < NumNodes; k++) begin
    `KL_RING_MODEL(k, , cut_ok = value)
  end
endfunction

// Shift one transfer through the chip TAP side into the access TDR of node k
task automatic chip_transfer(input int unsigned k, input logic [63:0] value,
                             output logic [63:0] status);
  @(negedge tck);
  chip_manual = 1'b1;
  @(posedge tck);
  #1;
  chip_sel_access = '1;
  chip_sel_seed = '1;
  chip_sel_seed[k] = 1'b0;
  chip_capture_dr = 1'b1;
  chip_shift_dr = 1'b0;
  chip_update_dr = 1'b0;
  for (int j = 0; j < TdrWidth; j++) begin
    @(posedge tck);
    #1;
    chip_capture_dr = 1'b0;
    chip_shift_dr = 1'b1;
    chip_tdi = value[j];
    @(negedge tck);
    status[j] = chip_tdo[k];
  end
  @(posedge tck);
  #1;
  chip_shift_dr  = 1'b0;
  chip_update_dr = 1'b1;
  @(posedge tck);
  #1;
  chip_update_dr = 1'b0;
  chip_sel_seed  = '1;
  @(negedge tck);
  chip_manual = 1'b0;
endtask

// Power-on reset, with a request waiting for the first ready cycle
task automatic case_power_on();
  string name = "power-on reset and first access";
  int unsigned id;
  longint unsigned release_cycle;
  longint sent;
  longint shown;
  begin_case(name);

  // Fill the golden tables of the models
  for (int unsigned k = 0; k < NumNodes; k++) begin
    for (int unsigned i = 0; i < 64; i++) begin
      model_write(k, golden_addr(i, 0), $urandom);
      model_write(k, golden_addr(i, 1), $urandom);
    end
  end

  tick(4);
  check(!src_ready && !sink_valid && !err, "src_ready_o, sink_valid_o and err_o low in reset");
  id = host_read(HostRegId);
  tick(2);
  @(negedge tck);
  rst_n = 1'b1;
  release_cycle = cycle;
  wait_quiet(name);

  check(header_origin == release_cycle + 3, $sformatf(
        "first header %0d cycles after the release, expected 3", header_origin - release_cycle));
  check(ready_cycle == release_cycle + 3 && taken_after_reset && taken_cycle == ready_cycle,
        $sformatf("src_ready_o high %0d cycles after the release, first word taken %0d cycles after",
                  ready_cycle - release_cycle, taken_cycle - release_cycle));
  check(result_data(id)[31:0] == HostId, "ID read in the first ready cycle");

  // Measure the host RESULT latency
  sent  = find_slot(host_log, KindResult, AddrHost, result_tag(AnswerRead, CodeOk, HostRegId));
  shown = find_slot(sink_log, KindResult, AddrHost, result_tag(AnswerRead, CodeOk, HostRegId));
  check(sent >= 0 && shown == sent + SinkLatency, $sformatf(
        "host RESULT at the sink %0d cycles after it left the host, expected %0d", shown - sent,
        SinkLatency));
  end_case(name);
endtask

// Host registers with their reset values, writes and refusals
task automatic case_host_registers();
  string name = "host registers";
  int unsigned id;
  begin_case(name);

  // Read every register and a few unmapped addresses
  id = host_read(HostRegId);
  void'(host_read(HostRegFlags));
  void'(host_read(HostRegFramingCount));
  void'(host_read(HostRegWaitLimit));
  void'(host_read(HostRegCredits));
  void'(host_read(HostRegOwing));
  void'(host_read(HostRegNodes));
  void'(host_read(12'h01C));
  void'(host_read(12'h002));
  void'(host_read(12'h800));
  void'(host_read(12'hFFC));

  // Write read-only and unmapped registers
  void'(host_write(HostRegId, 32'h1234_5678));
  void'(host_write(HostRegFramingCount, 32'h0000_0005));
  void'(host_write(HostRegCredits, 32'h0));
  void'(host_write(HostRegOwing, 32'hFF));
  void'(host_write(HostRegNodes, 32'h0));
  void'(host_write(12'h020, 32'h1));
  void'(host_write(12'h00E, 32'h1));
  void'(host_read(HostRegId));
  void'(host_read(HostRegCredits));
  void'(host_read(HostRegNodes));

  // Write WAIT_LIMIT, keeping 20 bits
  void'(host_write(HostRegWaitLimit, 32'hFFFF_FFFF));
  void'(host_read(HostRegWaitLimit));
  void'(host_write(HostRegWaitLimit, 32'hABC1_2345));
  void'(host_read(HostRegWaitLimit));
  void'(host_write(HostRegWaitLimit, 32'(HostWaitReset)));
  void'(host_read(HostRegWaitLimit));
  wait_quiet(name);
  check_err(name);
  check(ssn.responses_of(id) == 1 && result_data(id)[31:0] == HostId, "ID reads 0x4B530102");
  end_case(name);
endtask

// Requests the host refuses, and FLAGS
task automatic case_host_errors();
  string name = "host-made errors and FLAGS";
  begin_case(name);

  // Kinds that are not requests
  void'(send(make_slot(4'h7, 4'h3, 16'($urandom), {$urandom, $urandom})));
  void'(send(make_slot(4'hB, 4'h0, 16'($urandom), {$urandom, $urandom})));
  void'(send(make_slot(4'hF, 4'hF, 16'($urandom), {$urandom, $urandom})));
  void'(send_read(4'h1, 12'h0A0));
  void'(send(make_slot(KindEmpty, 4'h2, 16'($urandom), {$urandom, $urandom})));
  void'(send(make_slot(KindEmpty, AddrHost, 16'h0, 64'h0)));
  void'(send(make_slot(KindResult, 4'h1, 16'($urandom), {$urandom, $urandom})));
  void'(send(make_slot(KindSignature, 4'h6, 16'($urandom), {$urandom, $urandom})));
  void'(send(make_slot(KindError, AddrHost, 16'($urandom), {$urandom, $urandom})));

  // Kinds the host does not take
  void'(send(seed_slot(AddrHost, 16'h7001, {$urandom, $urandom})));
  void'(send(collect_slot(AddrHost, 3, 2)));
  void'(send(config_slot(AddrHost, SettingGap, 16'h0009)));
  void'(send(flush_slot(AddrHost)));
  void'(send_read(4'h6, 12'h0A4));

  // Addresses outside the ring
  void'(send(read_slot(4'hA, 12'h010)));
  void'(send(seed_slot(4'hC, 16'h7002, {$urandom, $urandom})));
  void'(send(config_slot(4'hE, SettingWaitLimit, 16'h0100)));
  void'(send(write_slot(4'hB, 12'h040, $urandom)));
  void'(send(collect_slot(4'hD, 0, 1)));
  void'(send(flush_slot(4'hA)));
  wait_quiet(name);
  check_err(name);

  // Clear FLAGS bit by bit
  void'(host_read(HostRegFlags));
  void'(host_write(HostRegFlags, 32'h0000_0002));
  void'(host_read(HostRegFlags));
  wait_quiet(name);
  check_err(name);
  void'(host_write(HostRegFlags, 32'hFFFF_FFFF));
  void'(host_read(HostRegFlags));
  wait_quiet(name);
  check_err(name);
  check(!err, "err_o low once FLAGS is clear");
  end_case(name);
endtask

// Framing errors on the source
task automatic case_framing();
  string name = "source framing errors";
  slot_words_t words;
  marks_t marks = update_marks();
  begin_case(name);

  // Cut a READ of node 2 after three words
  words = encode_slot(read_slot(4'h2, 12'h0A8));
  u_src.push_word(words[0], 1'b1);
  u_src.push_word(words[1], 1'b0);
  u_src.push_word(words[2], 1'b0);
  ssn.framing_error();
  void'(host_read(HostRegFramingCount));

  // Send words without a first bit where a slot should start
  for (int i = 0; i < 3; i++) u_src.push_word(16'($urandom), 1'b0);
  ssn.framing_error();
  void'(host_read(HostRegFramingCount));
  void'(host_read(HostRegFlags));

  // Cut a SEED of node 4 after five words, then trail a whole slot with a stray word
  words = encode_slot(seed_slot(4'h4, 16'h7100, {$urandom, $urandom}));
  for (int w = 0; w < 5; w++) u_src.push_word(words[w], w == 0);
  ssn.framing_error();
  void'(send_read(4'h4, 12'h0AC));
  u_src.push_word(16'h0042, 1'b0);
  ssn.framing_error();
  void'(host_read(HostRegFramingCount));
  wait_quiet(name);
  check_err(name);
  check(framing_mirror == 4, $sformatf("source monitor counted %0d framing errors", framing_mirror));
  check(update_count(2) == marks[2], "the cut READ never reaches node 2");

  // Clear the flag, the count stays
  void'(host_write(HostRegFlags, 32'h0000_0001));
  void'(host_read(HostRegFlags));
  void'(host_read(HostRegFramingCount));
  wait_quiet(name);
  check_err(name);
  tick(400);
  for (int i = marks[4]; i < update_count(4); i++) begin
    check(!update_at(4, i).seed, "the cut SEED never reaches node 4");
  end
  end_case(name);
endtask

// Register accesses and settings of single nodes
task automatic case_node_access();
  string name = "single-node WRITE, READ and CONFIG";
  logic [31:0] value;
  begin_case(name);

  // Write, read back and read a default on every node
  for (int unsigned k = 0; k < NumNodes; k++) begin
    value = $urandom;
    shadow[{3'(k), 12'(12'h040 + 4 * k)}] = value;
    void'(send(make_slot(KindWrite, 4'(k), {4'($urandom), 12'(12'h040 + 4 * k)}, {$urandom, value}),
               "", answer_ok()));
  end
  for (int unsigned k = 0; k < NumNodes; k++) begin
    void'(send_read(4'(k), 12'(12'h040 + 4 * k)));
  end
  for (int unsigned k = 0; k < NumNodes; k++) void'(send_read(4'(k), 12'h0A0));

  // Refused and dropped accesses
  `KL_RING_MODEL(2, , slverr_addr[12'h0C0] = 1'b1)
  `KL_RING_MODEL(5, , drop_addr[12'h0C4] = 1'b1)
  void'(send_write(4'h2, 12'h0C0, $urandom, CodeSlverr));
  void'(send_read(4'h2, 12'h0C0, CodeSlverr));
  void'(send_write(4'h5, 12'h0C4, $urandom, CodeDropped));
  void'(send_read(4'h5, 12'h0C4));

  // Settings, one unknown
  void'(send_gap(4'h4, 10));
  void'(send(config_slot(4'h4, SettingWaitLimit, 16'd2000)));
  void'(send(config_slot(4'h4, 16'h0002, 16'h0007)));
  void'(send(config_slot(4'h3, 16'h0100, 16'h0001)));
  void'(send_read(4'h4, 12'h044));
  wait_quiet(name);
  gap_settled();
  `KL_RING_MODEL(2, , slverr_addr.delete())

  // Restore the settings
  void'(send_gap(4'h4, GapReset));
  void'(send(config_slot(4'h4, SettingWaitLimit, WaitLimitReset)));
  wait_quiet(name);
  gap_settled();
  end_case(name);
endtask

// Requests to groups
task automatic case_groups();
  string name = "group requests";
  begin_case(name);
  void'(send_write(4'h8, 12'h050, $urandom));
  void'(send_read(4'h8, 12'h050));
  void'(send_read(4'h9, 12'h050));
  void'(send_gap(4'h9, 12));
  void'(send(config_slot(4'h9, SettingWaitLimit, 16'd3000)));
  void'(send_collect(4'h8, 5, 2));
  void'(send_read(4'h9, 12'h054));
  wait_quiet(name);
  gap_settled();
  void'(send_gap(4'h9, GapReset));
  void'(send(config_slot(4'h9, SettingWaitLimit, WaitLimitReset)));
  wait_quiet(name);
  gap_settled();
  end_case(name);
endtask

// COLLECT against the golden tables of the models
task automatic case_collect();
  string name = "COLLECT";
  begin_case(name);
  `KL_RING_MODEL(1, , slverr_addr[golden_addr(20, 1)] = 1'b1)
  void'(send_collect(4'h2, 62, 4));
  void'(send_collect(4'h6, 0, 1));
  void'(send_collect(4'h1, 19, 3, 20));
  void'(send_collect(4'h9, 40, 2));
  wait_quiet(name, 30_000);
  `KL_RING_MODEL(1, , slverr_addr.delete())
  end_case(name);
endtask

// A second command to a node waits for the responses owed
task automatic case_command_order();
  string name = "one command per node";
  kl_ssn_collect_tag_t collect_tag = '{reserved: '0, last_offset: 6'd2, first: 6'd7};
  longint first_back;
  longint second_sent;
  longint collect_back;
  longint last_sent;
  begin_case(name);
  void'(send_read(4'h3, 12'h0A0));
  void'(send_read(4'h4, 12'h0A0));
  void'(send_read(4'h3, 12'h0A4));
  void'(send_collect(4'h3, 7, 3));
  void'(send_read(4'h3, 12'h0A8));
  void'(host_read(HostRegOwing));
  wait_quiet(name, 30_000);

  first_back  = find_slot(tail_log, KindResult, 4'h3, result_tag(AnswerRead, CodeOk, 12'h0A0), '1,
                          case_start);
  second_sent = find_slot(host_log, KindRead, 4'h3, 16'h00A4, '1, case_start);
  check(first_back >= 0 && second_sent >= first_back + 2, $sformatf(
        "second READ left at cycle %0d, first RESULT at the tail at %0d", second_sent, first_back));
  collect_back = find_slot(tail_log, KindSignature, 4'h3, signature_tag(CodeOk, 6'd9), '1,
                           case_start);
  last_sent = find_slot(host_log, KindRead, 4'h3, 16'h00A8, '1, case_start);
  check(collect_back >= 0 && last_sent >= collect_back + 2, $sformatf(
        "READ after COLLECT left at cycle %0d, last SIGNATURE at the tail at %0d", last_sent,
        collect_back));
  check(find_slot(host_log, KindCollect, 4'h3, collect_tag, '1, case_start) >= 0,
        "COLLECT left the host");
  end_case(name);
endtask

// Seeds to every node, interleaved
task automatic case_seed_stream();
  string name = "seeds streamed to all nodes";
  marks_t marks = update_marks();
  logic [15:0] tag;
  logic [63:0] value;
  int shortest = 1 << 30;
  int longest = 0;
  begin_case(name);
  for (int round = 0; round < 6; round++) begin
    for (int unsigned k = 0; k < NumNodes; k++) begin
      void'(send_seed(4'(k), tag, value));
      expect_seed(k, value);
    end
    if (round == 2) begin
      void'(send_seed(4'h8, tag, value));
      for (int unsigned k = 0; k < 4; k++) expect_seed(k, value);
      void'(send_seed(4'h9, tag, value));
      for (int unsigned k = 4; k < NumNodes; k++) expect_seed(k, value);
    end
  end
  wait_settled(name);
  check_updates(name, marks);

  // Measure the seed interval of each node
  for (int unsigned k = 0; k < NumNodes; k++) begin
    for (int i = marks[k] + 1; i < update_count(k); i++) begin
      int interval = update_at(k, i).edge_no - update_at(k, i - 1).edge_no;
      if (interval < shortest) shortest = interval;
      if (interval > longest) longest = interval;
    end
  end
  $display("ssn_ring: seed interval per node %0d to %0d edges with all nodes streaming", shortest,
           longest);
  check(shortest >= int'(Transfer) + int'(GapReset), $sformatf(
        "seed interval %0d edges, below one transfer and GAP", shortest));
  end_case(name);
endtask

// Two credits per node
task automatic case_credits();
  string name = "seed credits";
  marks_t marks = update_marks();
  logic [15:0] tags[3];
  logic [63:0] values[3];
  int unsigned credits_id;
  int unsigned owing_id;
  longint unsigned rise;
  longint credit_back;
  longint third_sent;
  begin_case(name);
  set_ssn_en(1'b0);
  wait_chip_owns(name);

  // Use both credits of node 3
  void'(send_seed(4'h3, tags[0], values[0]));
  void'(send_seed(4'h3, tags[1], values[1]));
  credits_id = host_read(HostRegCredits);
  wait_request(credits_id, name);
  check(result_data(credits_id)[31:0] == 32'hAA2A, $sformatf(
        "CREDITS %08h with node 3 holding two seeds", result_data(credits_id)[31:0]));

  // A third seed waits at the head, and the READ behind it
  void'(send_seed(4'h3, tags[2], values[2]));
  owing_id = host_read(HostRegOwing);
  tick(300);
  check(find_slot(host_log, KindSeed, 4'h3, tags[2]) < 0, "third seed waits for a credit");
  check(ssn.pending(owing_id) == 1, "the READ behind the third seed waits");
  rise = cycle;
  set_ssn_en(1'b1);
  wait_settled(name);
  for (int i = 0; i < 3; i++) expect_seed(3, values[i]);
  check_updates(name, marks);

  // The third seed goes once a credit reaches the tail
  credit_back = -1;
  foreach (tail_log[i]) begin
    if (tail_log[i].cycle > rise && tail_log[i].slot.credit[3]) begin
      credit_back = longint'(tail_log[i].cycle);
      break;
    end
  end
  third_sent = find_slot(host_log, KindSeed, 4'h3, tags[2]);
  check(credit_back >= 0 && third_sent >= credit_back + 2, $sformatf(
        "third seed left at cycle %0d, first credit at the tail at %0d", third_sent, credit_back));
  credits_id = host_read(HostRegCredits);
  wait_quiet(name);
  check(result_data(credits_id)[31:0] == 32'hAAAA, "CREDITS back to 0xAAAA");
  end_case(name);
endtask

// FLUSH of held seeds
task automatic case_flush();
  string name = "FLUSH";
  marks_t marks = update_marks();
  logic [15:0] tags[2];
  logic [63:0] values[2];
  logic [15:0] tag;
  logic [63:0] value;
  int unsigned flush_id;
  int unsigned credits_id;
  begin_case(name);

  // Seeds held while the network is off, flushed by group
  set_ssn_en(1'b0);
  wait_chip_owns(name);
  void'(send_seed(4'h9, tags[0], values[0]));
  void'(send_seed(4'h9, tags[1], values[1]));
  for (int unsigned k = 4; k < NumNodes; k++) begin
    expect_seed_error(ssn.requests - 1, k, ErrSeedFlushed, tags[0]);
    expect_seed_error(ssn.requests, k, ErrSeedFlushed, tags[1]);
  end
  flush_id = send_flush(4'h9, 2);
  void'(send_seed(4'h5, tag, value));
  expect_seed(5, value);
  wait_request(flush_id, name);
  tick(150);
  credits_id = host_read(HostRegCredits);
  wait_request(credits_id, name);
  check(!ssn_en, "FLUSH answered with the network off");
  check(result_data(credits_id)[31:0] == 32'hA6AA, $sformatf(
        "CREDITS %08h after the FLUSH with one seed held by node 5", result_data(credits_id)[31:0]));
  set_ssn_en(1'b1);
  wait_settled(name);

  // Seeds waiting on PENDING, flushed by node
  `KL_RING_MODEL(2, , pending_stuck = 1'b1)
  void'(send_seed(4'h2, tags[0], values[0]));
  expect_seed_error(ssn.requests, 2, ErrSeedFlushed, tags[0]);
  void'(send_seed(4'h2, tags[1], values[1]));
  expect_seed_error(ssn.requests, 2, ErrSeedFlushed, tags[1]);
  tick(150);
  flush_id = send_flush(4'h2, 2);
  wait_request(flush_id, name);
  `KL_RING_MODEL(2, , pending_stuck = 1'b0)
  void'(send_seed(4'h2, tag, value));
  expect_seed(2, value);

  // Nothing to flush
  void'(send_flush(4'h0, 0));
  wait_settled(name);
  check_updates(name, marks);
  end_case(name);
endtask

// Errors that the models provoke
task automatic case_node_errors();
  string name = "node errors";
  marks_t marks = update_marks();
  logic [15:0] tag;
  logic [63:0] value;
  int unsigned id;
  int unsigned read_id;
  longint sent;
  longint shown;
  begin_case(name);

  // An update the instance does not take
  value = {$urandom, $urandom};
  tag = 16'(sequence_number++);
  `KL_RING_MODEL(6, , drop_seed[value] = 1'b1)
  id = send(seed_slot(4'h6, tag, value));
  expect_seed_error(id, 6, ErrSeedLost, tag);
  expect_seed(6, value, 1'b0);
  void'(send_seed(4'h6, tag, value));
  expect_seed(6, value);
  `KL_RING_MODEL(7, , drop_addr[12'h070] = 1'b1)
  void'(send_write(4'h7, 12'h070, $urandom, CodeDropped));
  void'(send_read(4'h7, 12'h070));

  // PENDING stuck past a short wait limit
  id = send(config_slot(4'h1, SettingWaitLimit, 16'd60));
  wait_request(id, name);
  `KL_RING_MODEL(1, , pending_stuck = 1'b1)
  read_id = send_read(4'h1, 12'h080, CodeTimeout);
  id = send_seed(4'h1, tag, value);
  expect_seed_error(id, 1, ErrSeedTimeout, tag);
  wait_request(id, name);
  sent  = find_slot(host_log, KindRead, 4'h1, 16'h0080, '1, case_start);
  shown = find_slot(sink_log, KindResult, 4'h1, result_tag(AnswerRead, CodeTimeout, 12'h080), '1,
                    case_start);
  $display("ssn_ring: TIMEOUT RESULT at the sink %0d cycles after the READ left the host",
           shown - sent);
  check(sent >= 0 && shown >= sent + 60 + int'(Transfer) &&
            shown <= sent + 60 + 4 * (int'(Transfer) + int'(GapReset)) + 300, $sformatf(
        "TIMEOUT RESULT %0d cycles after the READ with WAIT_LIMIT 60", shown - sent));

  // A full TAP seed FIFO past the wait limit
  `KL_RING_MODEL(1, , pending_stuck = 1'b0)
  `KL_RING_MODEL(1, , fifo_full = 1'b1)
  id = send_seed(4'h1, tag, value);
  expect_seed_error(id, 1, ErrSeedTimeout, tag);
  wait_request(id, name);
  `KL_RING_MODEL(1, , fifo_full = 1'b0)
  void'(send(config_slot(4'h1, SettingWaitLimit, WaitLimitReset)));
  void'(send_seed(4'h1, tag, value));
  expect_seed(1, value);
  wait_settled(name);
  check_updates(name, marks, 1'b1);
  end_case(name);
endtask

// Host wait limit
task automatic case_host_wait_limit();
  string name = "host wait limit";
  marks_t marks = update_marks();
  logic [15:0] tag;
  logic [63:0] value;
  int unsigned id;
  begin_case(name);
  // Use multiples of the slot length, so that a count one cycle off moves the refusal
  void'(host_write(HostRegWaitLimit, 32'd36));
  wait_quiet(name);
  set_ssn_en(1'b0);
  wait_chip_owns(name);

  // A seed without a credit and a command to a node that owes
  for (int i = 0; i < 2; i++) begin
    void'(send_seed(4'h5, tag, value));
    expect_seed(5, value);
  end
  void'(send_refused(seed_slot(4'h5, 16'(sequence_number++), {$urandom, $urandom}),
                     ErrHostTimeout));
  void'(send_read(4'h6, 12'h090));
  void'(send_refused(read_slot(4'h6, 12'h094), ErrHostTimeout));

  void'(host_write(HostRegWaitLimit, 32'd6));
  void'(send_refused(seed_slot(4'h5, 16'(sequence_number++), {$urandom, $urandom}),
                     ErrHostTimeout));

  // WAIT_LIMIT 0 refuses at once
  void'(host_write(HostRegWaitLimit, 32'd0));
  void'(send_refused(seed_slot(4'h5, 16'(sequence_number++), {$urandom, $urandom}),
                     ErrHostTimeout));
  void'(send_refused(collect_slot(4'h6, 1, 1), ErrHostTimeout));
  void'(host_write(HostRegWaitLimit, 32'(HostWaitReset)));
  id = host_read(HostRegFlags);
  wait_request(id, name);
  check_err(name);
  void'(host_write(HostRegFlags, 32'h0000_0008));
  id = host_read(HostRegFlags);
  wait_request(id, name);
  check_err(name);
  set_ssn_en(1'b1);
  wait_settled(name);
  check_updates(name, marks, 1'b1);
  end_case(name);
endtask

// Reserved and free EMPTY slots with every node owing
task automatic case_schedule();
  string name = "EMPTY schedule with all nodes owing";
  int unsigned reserved_before = reserved_count;
  int unsigned by_node_before[NumNodes] = reserved_by_node;
  longint unsigned last_shown[NumNodes];
  longint unsigned longest[NumNodes];
  longint unsigned bound = ReservedBoundSlots * SlotCycles + 3 * (Transfer + GapReset);
  int unsigned sink_start = sink_log.size();
  begin_case(name);
  for (int unsigned k = 0; k < NumNodes; k++) void'(send_collect(4'(k), 3 * k, 12));
  for (int i = 0; i < 700; i++) begin
    case (i % 10)
      3: void'(host_read(HostRegOwing));
      7: void'(host_read(HostRegCredits));
      default: void'(host_read(HostRegId));
    endcase
  end
  wait_quiet(name, 60_000);

  // Spread of each node's responses at the sink
  for (int unsigned k = 0; k < NumNodes; k++) begin
    last_shown[k] = 0;
    longest[k] = 0;
  end
  for (int i = sink_start; i < sink_log.size(); i++) begin
    int unsigned k = sink_log[i].slot.addr;
    if (sink_log[i].slot.kind != KindSignature || k >= NumNodes) continue;
    if (last_shown[k] != 0 && sink_log[i].cycle - last_shown[k] > longest[k]) begin
      longest[k] = sink_log[i].cycle - last_shown[k];
    end
    last_shown[k] = sink_log[i].cycle;
  end
  for (int unsigned k = 0; k < NumNodes; k++) begin
    check(reserved_by_node[k] > by_node_before[k], $sformatf(
          "node %0d got reserved slots", k));
    check(longest[k] <= bound, $sformatf(
          "node %0d: %0d cycles between SIGNATUREs at the sink, bound %0d", k, longest[k], bound));
  end
  $display("ssn_ring: %0d reserved slots, longest SIGNATURE spacing %0d cycles (node 0) to %0d (node 7)",
           reserved_count - reserved_before, longest[0], longest[NumNodes-1]);
  end_case(name);
endtask

// The chip TAP has the ports while ssn_en_i is low
task automatic case_network_off();
  string name = "ssn_en_i low and back high";
  marks_t marks = update_marks();
  marks_t off_marks;
  logic [15:0] tag;
  logic [63:0] value;
  logic [63:0] status;
  logic [63:0] last_status;
  int captures;
  int unsigned read_id;
  int unsigned gap_id;
  longint unsigned fall;
  longint unsigned bound;
  longint unsigned longest = 0;
  longint change[NumNodes];
  longint first_capture[NumNodes];
  kl_ssn_access_cmd_t command;
  logic [31:0] chip_value = $urandom;
  begin_case(name);

  // Fall during traffic
  for (int unsigned k = 0; k < NumNodes; k++) begin
    void'(send_seed(4'(k), tag, value));
    expect_seed(k, value);
  end
  void'(send_read(4'h3, 12'h0B0));
  void'(send_collect(4'h5, 30, 2));
  tick(120);
  fall = cycle + 1;
  set_ssn_en(1'b0);
  wait_chip_owns(name);
  bound = 2 * (Transfer + GapReset) + Transfer + 2 * ReservedBoundSlots * SlotCycles;
  for (int unsigned k = 0; k < NumNodes; k++) begin
    if (owner_change[k] - fall > longest) longest = owner_change[k] - fall;
  end
  $display("ssn_ring: ports with the chip TAP at most %0d cycles after ssn_en_i fell", longest);
  check(longest <= bound, $sformatf("hand-over after %0d cycles, bound %0d", longest, bound));

  // Requests are buffered, CONFIG completes
  off_marks = update_marks();
  void'(send_seed(4'h0, tag, value));
  expect_seed(0, value);
  void'(send_seed(4'h7, tag, value));
  expect_seed(7, value);
  read_id = send_read(4'h4, 12'h0B4);
  gap_id = send_gap(4'h2, 9);
  wait_request(gap_id, name);
  gap_settled();

  // Write a register of node 6 through the chip TAP side
  command = '{reserved: '0, valid: 1'b1, write: 1'b1, addr: 12'h0E0, wdata: chip_value};
  chip_transfer(6, command, status);
  `KL_RING_MODEL(6, captures =, captures.size())
  `KL_RING_MODEL(6, last_status =, captures[captures - 1].status)
  check(status == last_status, $sformatf(
        "chip_tdo_o shifted %016h, node 6 model captured %016h", status, last_status));
  shadow[{3'd6, 12'h0E0}] = chip_value;
  tick(200);
  for (int unsigned k = 0; k < NumNodes; k++) begin
    int expected = off_marks[k] + (k == 6 ? 1 : 0);
    check(update_count(k) == expected, $sformatf(
          "node %0d model saw %0d updates while ssn_en_i was low, expected %0d", k,
          update_count(k) - off_marks[k], expected - off_marks[k]));
  end
  check(update_count(6) > 0 && update_at(6, update_count(6) - 1).value == command,
        "chip TAP update reaches the node 6 model");
  check(ssn.pending(read_id) == 1, "READ held while ssn_en_i is low");

  // Rise, the port changes and a capture follows on the next edge
  for (int unsigned k = 0; k < NumNodes; k++) begin
    change[k] = -1;
    first_capture[k] = -1;
  end
  set_ssn_en(1'b1);
  repeat (300) begin
    @(negedge tck);
    #1;
    for (int unsigned k = 0; k < NumNodes; k++) begin
      if (change[k] < 0 && !chip_owns[k]) change[k] = longint'(cycle);
      if (change[k] >= 0 && first_capture[k] < 0 && inst_capture_dr[k] &&
          !(inst_sel_access[k] && inst_sel_seed[k])) begin
        first_capture[k] = longint'(cycle);
      end
    end
  end
  foreach (change[k]) check(change[k] >= 0, $sformatf("node %0d took its port back", k));
  check(first_capture[0] == change[0] + 1 && first_capture[4] == change[4] + 1 &&
            first_capture[7] == change[7] + 1, $sformatf(
        "first capture %0d, %0d, %0d cycles after the port change of nodes 0, 4 and 7",
        first_capture[0] - change[0], first_capture[4] - change[4], first_capture[7] - change[7]));
  void'(send_read(4'h6, 12'h0E0));
  void'(send_gap(4'h2, GapReset));
  wait_settled(name);
  gap_settled();
  check_updates(name, marks, 1'b1);
  end_case(name);
endtask

// Network reset in the middle of traffic
task automatic case_network_reset();
  string name = "network reset in mid-traffic";
  logic [15:0] tag;
  logic [63:0] value;
  int unsigned credits_id;
  int unsigned read_id;
  longint unsigned start = cycle;
  longint unsigned release_cycle;
  begin_case(name);
  for (int unsigned k = 0; k < NumNodes; k++) begin
    void'(send_seed(4'(k), tag, value));
    void'(send_read(4'(k), 12'(12'h0A0 + 4 * k)));
  end
  void'(send_collect(4'h2, 10, 6));
  void'(send_seed(4'h8, tag, value));
  while ((u_src.backlog() != 0 || source_slots.size() != 0) && cycle - start < 5_000) tick();
  tick(int'($urandom_range(20, 5)));
  check(ssn.outstanding() != 0, "responses still owed when the reset falls");

  // Reset inside a cycle and queue the first requests
  @(negedge tck);
  #3;
  set_cut_ok(1'b1);
  rst_n = 1'b0;
  model_errors_saved += ssn.error_count;
  responses_saved += ssn.responses;
  ssn.reset();
  for (int unsigned k = 0; k < NumNodes; k++) begin
    model_gap[k] = GapReset;
    gap_pending[k] = GapReset;
  end
  tick(4);
  credits_id = host_read(HostRegCredits);
  read_id = send_read(4'h0, 12'h0A4);
  void'(send_seed(4'h7, tag, value));
  tick(3);
  @(negedge tck);
  rst_n = 1'b1;
  release_cycle = cycle;
  wait_settled(name);
  set_cut_ok(1'b0);

  check(header_origin == release_cycle + 3, "first header on the third edge after the release");
  check(ready_cycle == release_cycle + 3 && taken_cycle == ready_cycle, $sformatf(
        "first word taken %0d cycles after the release, src_ready_o high after %0d",
        taken_cycle - release_cycle, ready_cycle - release_cycle));
  check(result_data(credits_id)[31:0] == 32'hAAAA, "CREDITS 0xAAAA in the first slot");
  check(ssn.responses_of(read_id) == 1, "READ after the reset answered");
  check(update_count(7) > 0 && update_at(7, update_count(7) - 1).value == value &&
            update_at(7, update_count(7) - 1).taken, "seed after the reset delivered to node 7");
  end_case(name);
endtask

// Final state
task automatic case_end();
  string name = "end of test";
  int unsigned ids[4];
  bit counters_back = 1'b1;
  begin_case(name);
  wait_settled(name);
  ids[0] = host_read(HostRegCredits);
  ids[1] = host_read(HostRegOwing);
  ids[2] = host_read(HostRegFlags);
  ids[3] = host_read(HostRegFramingCount);
  wait_quiet(name);
  check(result_data(ids[0])[31:0] == 32'hAAAA, "CREDITS 0xAAAA at the end");
  check(result_data(ids[1])[31:0] == 32'h0, "OWING 0 at the end");
  check(result_data(ids[2])[31:0] == 32'(ssn.flags), "FLAGS as expected at the end");
  foreach (credit_mirror[k]) counters_back &= credit_mirror[k] == int'(SeedCredits);
  foreach (owed_mirror[k]) counters_back &= owed_mirror[k] == 0;
  check(counters_back, "two credits and nothing owed for every node");
  check(source_slots.size() == 0 && u_src.backlog() == 0, "no slot left at the host");
  ssn.final_check();
  check(ssn.outstanding() == 0, "no response missing");
  $display("ssn_ring: %0d responses checked at the sink, %0d slots sent", ssn.responses +
           responses_saved, u_src.slots_queued);
  end_case(name);
endtask
