// Register access over the ring, host registers and host-made errors

task automatic test_smoke();
  int unsigned id;
  logic [31:0] value;
  int unsigned chip_target_list[2] = '{0, 5};

  set_watchdog(60_000);
  power_on(1'b0);

  // Read two instances through the chip TAP while the network is off
  port_check = 1'b0;
  foreach (chip_target_list[i]) begin
    chip_target = chip_target_list[i];
    u_chip_tap.read_expect(RegId, BlockId);
    $display("smoke: chip TAP read the ID of instance %0d", chip_target);
  end
  chip_target = 0;
  ssn_en = 1'b1;
  port_check = 1'b1;

  // Host ID over the ring
  host_read(HostRegId, value);
  $display("smoke: host ID 0x%08h", value);

  // LBIST ID of every instance by node address
  for (int unsigned k = 0; k < NumInst; k++) void'(lbist_read(k, RegId, BlockId));
  wait_quiet("ID by node");
  $display("smoke: ID read from every node");

  // The same by group address, four answers each
  void'(send(read_slot(AddrGroupBase, RegId), "ID of group 0", answer_read(BlockId)));
  void'(send(read_slot(AddrGroupBase + 1, RegId), "ID of group 1", answer_read(BlockId)));
  wait_quiet("ID by group");
  $display("smoke: ID read from both groups");

  // Write and read back a RW register of every instance
  for (int unsigned k = 0; k < NumInst; k++) void'(lbist_write(k, RegHoldoff, 32'h30 + k));
  for (int unsigned k = 0; k < NumInst; k++) void'(lbist_read(k, RegHoldoff, 32'h30 + k));
  wait_quiet("HOLDOFF by node");

  // Group writes, read back by node
  void'(send(write_slot(AddrGroupBase, RegIrqEnable, 32'h5), "IRQ_ENABLE of group 0"));
  void'(send(write_slot(AddrGroupBase + 1, RegIrqEnable, 32'h3), "IRQ_ENABLE of group 1"));
  for (int unsigned k = 0; k < NumInst; k++) begin
    void'(lbist_read(k, RegIrqEnable, k < 4 ? 32'h5 : 32'h3));
  end
  wait_quiet("IRQ_ENABLE by group");
  $display("smoke: RW registers written and read back on every instance");

  // A read-only register refuses the write
  void'(lbist_write(2, RegStatus, 32'h1, CodeSlverr));
  wait_quiet("STATUS write");
  check_err("smoke");
endtask

task automatic test_host_registers();
  logic [31:0] value;
  int unsigned id;
  logic [11:0] unmapped[5] = '{12'h01C, 12'h020, 12'h0FC, 12'hFFC, 12'h002};
  logic [11:0] read_only[5] = '{HostRegId, HostRegFramingCount, HostRegCredits, HostRegOwing,
                                HostRegNodes};
  logic [31:0] wait_limit_values[3] = '{32'hFFFF_FFFF, 32'h0001_2345, 32'h0000_0001};

  set_watchdog(60_000);
  power_on();
  u_src.gap_percent = 25;

  // Reset values
  for (logic [11:0] a = HostRegId; a <= HostRegNodes; a += 4) begin
    void'(send(read_slot(AddrHost, a), $sformatf("reset value of host 0x%03h", a)));
  end
  wait_quiet("reset values");
  $display("host_registers: reset values checked");

  // Unmapped addresses
  foreach (unmapped[i]) begin
    void'(send(read_slot(AddrHost, unmapped[i]), $sformatf("read of unmapped 0x%03h", unmapped[i])));
    void'(send(write_slot(AddrHost, unmapped[i], 32'hFFFF_FFFF), $sformatf(
               "write of unmapped 0x%03h", unmapped[i])));
  end
  wait_quiet("unmapped");

  // Read-only registers keep their value
  foreach (read_only[i]) begin
    void'(send(write_slot(AddrHost, read_only[i], 32'h5A5A_5A5A), $sformatf(
               "write of read-only 0x%03h", read_only[i])));
    void'(send(read_slot(AddrHost, read_only[i]), $sformatf(
               "read-only 0x%03h after the write", read_only[i])));
  end
  wait_quiet("read-only");
  $display("host_registers: SLVERR on unmapped and read-only registers");

  // WAIT_LIMIT holds 20 bits
  foreach (wait_limit_values[i]) begin
    void'(send(write_slot(AddrHost, HostRegWaitLimit, wait_limit_values[i])));
    void'(send(read_slot(AddrHost, HostRegWaitLimit)));
  end
  void'(send(write_slot(AddrHost, HostRegWaitLimit, 32'(HostWaitReset))));
  wait_quiet("WAIT_LIMIT");

  // Set two flags, then clear them one at a time
  void'(send(make_slot(4'h7, 4'h0, 16'h0101, 64'h0), "unknown kind for FLAGS"));
  void'(send(read_slot(4'hA, RegId), "bad address for FLAGS"));
  void'(send(read_slot(AddrHost, HostRegFlags), "FLAGS with two flags"));
  wait_quiet("flags set");
  check_err("two flags");
  host_write(HostRegFlags, 32'h0);
  host_write(HostRegFlags, 32'h2);
  host_read(HostRegFlags, value);
  check_err("one flag left");
  host_write(HostRegFlags, 32'hFFFF_FFFF);
  host_read(HostRegFlags, value);
  check_err("flags cleared");
  $display("host_registers: FLAGS cleared by W1C, err_o follows");

  // OWING while node 3 works on a read
  u_src.gap_percent = 0;
  void'(lbist_read(3, RegId, BlockId));
  id = send(read_slot(AddrHost, HostRegOwing), "OWING during a node read");
  wait_quiet("OWING");
  check(result_data(id) == 32'h8, $sformatf("OWING 0x%08h during a read of node 3, expected 0x8",
                                            result_data(id)));

  // CREDITS after two seeds to node 6
  void'(send(seed_slot(4'h6, 16'h0600, {$urandom, $urandom}), "seed 0 of node 6"));
  void'(send(seed_slot(4'h6, 16'h0601, {$urandom, $urandom}), "seed 1 of node 6"));
  id = send(read_slot(AddrHost, HostRegCredits), "CREDITS after two seeds");
  wait_quiet("CREDITS");
  check(result_data(id) == 32'h8AAA, $sformatf(
        "CREDITS 0x%08h after two seeds to node 6, expected 0x8AAA", result_data(id)));

  // Both credits come back once the seeds have reached the instance
  void'(lbist_read(6, RegTapSeedCount, 32'd2));
  wait_quiet("seed count of node 6");
  repeat (200) @(posedge tck);
  ssn.seeds_settled();
  void'(send(read_slot(AddrHost, HostRegCredits), "CREDITS with the seeds delivered"));
  void'(send(read_slot(AddrHost, HostRegOwing), "OWING with nothing owed"));
  wait_quiet("credits back");
  $display("host_registers: OWING and CREDITS follow the traffic");
endtask

task automatic test_errors_basic();
  logic [31:0] value;
  logic [3:0] unknown_kinds[10] = '{
      4'h7, 4'hB, 4'hC, 4'hD, 4'hE, 4'hF, KindEmpty, KindResult, KindSignature, KindError
  };
  logic [3:0] host_kinds[4] = '{KindSeed, KindCollect, KindConfig, KindFlush};

  set_watchdog(80_000);
  power_on();
  u_src.gap_percent = 30;

  // Unknown kinds to a node, each followed by a good read of another node
  foreach (unknown_kinds[i]) begin
    void'(send(make_slot(unknown_kinds[i], 4'h2, 16'(16'hA000 + i), {$urandom, $urandom}), $sformatf(
               "unknown kind 0x%0h", unknown_kinds[i])));
    void'(lbist_read(i % NumInst, RegId, BlockId));
  end

  // Request kinds that the host does not take
  foreach (host_kinds[i]) begin
    void'(send(make_slot(host_kinds[i], AddrHost, 16'(16'hB000 + i), {$urandom, $urandom}),
               $sformatf("%s to the host", kind_name(host_kinds[i]))));
  end

  // An unknown kind outside the ring is reported as unknown
  void'(send(make_slot(4'hC, 4'hB, 16'hC0DE, '0), "unknown kind to group 3"));
  wait_quiet("unknown kinds");
  check_err("unknown kinds");
  $display("errors_basic: unknown kinds refused");

  // Addresses outside the ring
  for (logic [3:0] a = 4'hA; a <= 4'hE; a++) begin
    void'(send(read_slot(a, RegId), $sformatf("read of group %0d", a - AddrGroupBase)));
  end
  void'(send(seed_slot(4'hC, 16'h5EED, {$urandom, $urandom}), "seed to group 4"));
  void'(send(write_slot(4'hE, RegHoldoff, 32'h20), "write to group 6"));
  void'(send(collect_slot(4'hD, 0, 4), "collect from group 5"));
  void'(lbist_read(7, RegId, BlockId));
  void'(send(read_slot(AddrHost, HostRegFlags), "FLAGS after refused requests"));
  wait_quiet("bad addresses");
  check_err("bad addresses");
  $display("errors_basic: addresses outside the ring refused");

  // Clear the flags
  host_write(HostRegFlags, 32'h1F);
  check_err("flags cleared");

  // Slot cut short by a new first word
  u_src.push_word(16'h0030 | 16'h1, 1'b1);
  u_src.push_word(16'h0000, 1'b0);
  u_src.push_word(16'h0000, 1'b0);
  ssn.framing_error();
  void'(lbist_read(1, RegId, BlockId));

  // Words without a first bit where a slot should start
  for (int unsigned w = 0; w < 3; w++) u_src.push_word(16'($urandom), 1'b0);
  ssn.framing_error();
  void'(lbist_read(4, RegId, BlockId));

  // A long run of them counts once
  for (int unsigned w = 0; w < 9; w++) u_src.push_word(16'($urandom), 1'b0);
  ssn.framing_error();
  void'(send(read_slot(AddrHost, HostRegId), "host ID after a long run"));

  // A lone first word followed by another slot
  u_src.push_word(16'h0035, 1'b1);
  ssn.framing_error();
  void'(send(read_slot(AddrHost, HostRegFramingCount), "FRAMING_COUNT after four errors"));
  void'(send(read_slot(AddrHost, HostRegFlags), "FLAGS after framing errors"));
  wait_quiet("framing errors");
  check_err("framing errors");
  $display("errors_basic: framing errors counted, count %0d", ssn.framing_count);

  // Clearing FRAMING leaves the count
  host_write(HostRegFlags, 32'h1);
  host_read(HostRegFramingCount, value);
  check_err("after the framing clear");

  // Framing error at the end of the stream, seen only when the next slot starts
  u_src.push_word(16'h0030, 1'b1);
  u_src.push_word(16'h0000, 1'b0);
  repeat (100) @(posedge tck);
  check(!err, "err_o high before the cut slot is known");
  ssn.framing_error();
  void'(send(read_slot(AddrHost, HostRegFramingCount), "FRAMING_COUNT after a late cut"));
  wait_quiet("late cut");
  check_err("late cut");
  $display("errors_basic: err_o and FLAGS follow every error");
endtask
