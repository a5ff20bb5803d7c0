// Meeting, repair and abort corner tests

  // START and start_i due at the same edge

  static task test_meet_start_pair_due();
    run_cfg_t cfg;
    bit ok;
    bit low_before;
    bit high_due;
    longint unsigned s_edge;
    int unsigned rises;
    clear_all_faults();

    // Leave done_o high, so that its fall marks S
    cfg = make_cfg(8'h04, int'(ProgMatsPlus), 4'b0001);
    write_config(cfg);
    run_and_wait(run_bound(cfg));
    check_clean_run();

    // Pick one memory and MATS+, far from the key-on configuration
    cfg = make_cfg(8'h01, int'(ProgMatsPlus), 4'b0001);
    cfg.verify_en = 1'b0;
    cfg.fail_index = 3;
    write_config(cfg, 200);
    prepare_run();
    s_edge = cycle + 10;
    note($sformatf(
         "START ends its setup phase at edge %0d, start_i seen rising at %0d", s_edge, s_edge - 1));
    fork
      reg_write_at(s_edge, RegCtrl, CtrlStart);
      begin
        wait_cycle(s_edge - 3);
        low_before = !start_i;
        @(posedge clk_i);
        #200ps;
        start_i = 1'b1;
        @(negedge clk_i);
        high_due = start_i && cycle == s_edge - 2;
      end
    join
    check(low_before && high_due, $sformatf(
          "start_i not seen low at edge %0d and high at edge %0d", s_edge - 2, s_edge - 1));
    run_start_edge = s_edge;

    // Check that the registers ran and start_i only set an error
    wait_done(run_bound(cfg), ok);
    check(ok, "start pair: run did not end");
    check(req_rise_count == run_req_rises + 1, $sformatf(
          "start pair: mem_req_o rose %0d times, expected once", req_rise_count - run_req_rises));
    check_clean_run(1, ErrStartBusy);

    // Hold start_i, then drop it, without a new run
    rises = req_rise_count;
    wait_cycles(20);
    start_i = 1'b0;
    wait_cycles(20);
    check(req_rise_count == rises && done_o && pass_o,
          "start pair: start_i started a run after the START run");
    reg_expect(RegError, 0);
  endtask

  // Functional traffic while a repair register write lands

  typedef struct {
    bit          write;
    int unsigned addr;
    logic [31:0] data;
  } func_op_t;

  localparam int unsigned StuckWord = 100;
  localparam int unsigned NeighbourWord = 101;
  localparam int unsigned StuckColumn = 7;

  static func_op_t traffic_ops[$];
  static logic [31:0] traffic_seen[$];

  // Write data of the traffic word leaves the stuck cell at 0, so that the
  // macro and the spare row always read differently there
  static function logic [31:0] traffic_data(input int unsigned addr);
    logic [31:0] data = $urandom;
    if (addr == StuckWord) data[StuckColumn] = 1'b0;
    return data;
  endfunction

  static function func_op_t traffic_op(input bit write, input int unsigned addr);
    func_op_t op;
    op.write = write;
    op.addr  = addr;
    op.data  = write ? traffic_data(addr) : 32'($urandom);
    return op;
  endfunction

  // Replay the traffic with the repair register changing at edge `change`.
  // The access in that cycle follows `at_change`, and the read data of the
  // access before it follows `before_change`. Every other access uses the
  // repair of its own cycle. Return the mismatching reads and the first one.
  static function int unsigned replay_traffic(
      input longint unsigned first, input longint unsigned change, input bit at_change,
      input bit before_change, input logic [31:0] macro_start[2], input logic [31:0] spare_start,
      output int first_bad);
    logic [31:0] macro[2] = macro_start;
    logic [31:0] spare = spare_start;
    int unsigned mismatches = 0;
    first_bad = -1;
    foreach (traffic_ops[k]) begin
      func_op_t op = traffic_ops[k];
      longint unsigned at = first + longint'(k);
      int unsigned word = op.addr == StuckWord ? 0 : 1;
      bit use_new = at > change;
      if (at == change) use_new = at_change;
      if (op.write) begin
        macro[word] = op.data;
        if (use_new && op.addr == StuckWord) spare = op.data;
      end else begin
        logic [31:0] expected;
        if (at + 1 == change) use_new = before_change;
        expected = macro[word];
        if (op.addr == StuckWord) begin
          expected[StuckColumn] = 1'b1;
          if (use_new) expected = spare;
        end
        if (traffic_seen[k] !== expected) begin
          if (first_bad < 0) first_bad = k;
          mismatches++;
        end
      end
    end
    return mismatches;
  endfunction

  static task test_meet_func_repair_write();
    logic [255:0] data;
    logic [31:0] macro_start[2];
    logic [31:0] spare_start;
    logic [31:0] last[2];
    bit busy_seen = 1'b0;
    longint unsigned first;
    longint unsigned w_edge;
    longint unsigned p_edge = 0;
    int unsigned count;
    int unsigned explained = 0;
    int unsigned fewest;
    int best_mode = 0;
    int best_bad = 0;
    longint unsigned best = 0;
    longint unsigned earliest = 0;
    longint unsigned latest = 0;
    clear_all_faults();
    add_stuck(0, StuckWord, StuckColumn, 1'b1);

    // Load the spare row, then hide it again
    note("spare row 0 of memory 0 loaded through word 100, then invalidated");
    spare_start = traffic_data(StuckWord);
    reg_write(mem_reg(0, MemRepRow0), 32'h8000_0000 | StuckWord);
    func_write(0, StuckWord, 256'(spare_start));
    func_read(0, StuckWord, data);
    check(data[31:0] == spare_start, $sformatf(
          "word 100 through the spare row reads 0x%08h, expected 0x%08h", data[31:0], spare_start));
    reg_write(mem_reg(0, MemRepRow0), StuckWord);
    func_read(0, StuckWord, data);
    check(data[31:0] == (spare_start | (32'd1 << StuckColumn)), $sformatf(
          "word 100 without a spare row reads 0x%08h, expected the stuck cell in 0x%08h",
          data[31:0],
          spare_start | (32'd1 << StuckColumn)
          ));
    do macro_start[0] = traffic_data(StuckWord); while (macro_start[0] == spare_start);
    macro_start[1] = traffic_data(NeighbourWord);
    func_write(0, StuckWord, 256'(macro_start[0]));
    func_write(0, NeighbourWord, 256'(macro_start[1]));

    // Mix random accesses of both words, one per cycle, with a fixed tail.
    // Reads of word 100 are denser from two cycles before the write to the
    // last cycle it may take, to pin down the cycle of the change.
    traffic_ops.delete();
    traffic_seen.delete();
    for (int k = 0; k < 48; k++) begin
      int unsigned pick = $urandom_range(99, 0);
      bit window = k >= 14 && k <= 26;
      if (pick < (window ? 55 : 40)) traffic_ops.push_back(traffic_op(1'b0, StuckWord));
      else if (pick < (window ? 85 : 70)) traffic_ops.push_back(traffic_op(1'b1, StuckWord));
      else if (pick < (window ? 92 : 85)) traffic_ops.push_back(traffic_op(1'b0, NeighbourWord));
      else traffic_ops.push_back(traffic_op(1'b1, NeighbourWord));
    end
    traffic_ops.push_back(traffic_op(1'b1, StuckWord));
    traffic_ops.push_back(traffic_op(1'b0, StuckWord));
    traffic_ops.push_back(traffic_op(1'b1, NeighbourWord));
    traffic_ops.push_back(traffic_op(1'b0, NeighbourWord));
    traffic_ops.push_back(traffic_op(1'b0, StuckWord));
    count  = traffic_ops.size();
    fewest = count + 1;

    // Drive the port directly, because the port model leaves a gap after a read
    clear_log(0);
    first  = cycle + 6;
    w_edge = first + 16;
    note($sformatf(
         "traffic from cycle %0d, REP_ROW0 write ends its setup phase at edge %0d", first, w_edge));
    fork
      reg_write_at(w_edge, mem_reg(0, MemRepRow0), 32'h8000_0000 | StuckWord);
      begin
        wait_cycle(first - 1);
        for (int k = 0; k <= int'(count); k++) begin
          @(posedge clk_i);
          #200ps;
          if (k < int'(count)) begin
            u_func0.ce_o = 1'b1;
            u_func0.we_o = traffic_ops[k].write;
            u_func0.addr_o = 8'(traffic_ops[k].addr);
            u_func0.wdata_o = traffic_ops[k].data;
          end else begin
            u_func0.ce_o = 1'b0;
            u_func0.we_o = 1'b0;
          end
          @(negedge clk_i);
          if (k < int'(count)) busy_seen |= mem0_busy;
          if (k > 0) traffic_seen.push_back(mem0_rdata);
          if (psel && penable && pready && p_edge == 0 && cycle >= w_edge) p_edge = cycle;
        end
      end
    join
    check(!busy_seen, "memory 0 busy_o high during the traffic");
    check(p_edge >= w_edge && p_edge <= w_edge + longint'(RepairWriteWaits), $sformatf(
          "REP_ROW0 write completed in cycle %0d, setup phase ended at %0d", p_edge, w_edge));
    note($sformatf("REP_ROW0 write completed in cycle %0d, %0d wait states", p_edge, p_edge - w_edge
         ));

    // Check that every access reached the macro at the next edge
    check(log_size(0) == count, $sformatf(
          "%0d macro accesses of memory 0 for %0d functional ones", log_size(0), count));
    for (int k = 0; k < int'(count) && k < int'(log_size(0)); k++) begin
      access_t entry = log_entry(0, k);
      func_op_t op = traffic_ops[k];
      bit data_ok = !op.write || entry.data == 256'(op.data);
      if (entry.cycle != first + longint'(k) + 1 || entry.write != op.write || entry.addr != op.addr ||
          !data_ok) begin
        check(1'b0, $sformatf(
              "access %0d: macro took %s word %0d data 0x%0h at edge %0d, sent %s word %0d 0x%08h",
              k,
              entry.write ? "write" : "read ",
              entry.addr,
              entry.data,
              entry.cycle,
              op.write ? "write" : "read ",
              op.addr,
              op.data
              ));
        break;
      end
    end

    // Find the change edges up to the end of the write that explain every read
    for (longint unsigned change = w_edge; change <= p_edge; change++) begin
      for (int mode = 0; mode < 4; mode++) begin
        int bad;
        int unsigned errors = replay_traffic(
            first, change, mode[0], mode[1], macro_start, spare_start, bad
        );
        if (errors == 0) begin
          explained++;
          if (explained == 1) earliest = change;
          latest = change;
        end
        if (errors < fewest) begin
          fewest = errors;
          best = change;
          best_mode = mode;
          best_bad = bad;
        end
      end
    end
    if (explained != 0) begin
      note($sformatf(
           "reads explained by %0d choices, the change at edges %0d to %0d",
           explained,
           earliest,
           latest
           ));
    end else begin
      foreach (traffic_ops[k]) begin
        if (traffic_ops[k].write) begin
          note($sformatf(
               "cycle %0d: write word %0d 0x%08h",
               first + longint'(k),
               traffic_ops[k].addr,
               traffic_ops[k].data
               ));
        end else begin
          note($sformatf(
               "cycle %0d: read word %0d, seen 0x%08h",
               first + longint'(k),
               traffic_ops[k].addr,
               traffic_seen[k]
               ));
        end
      end
      check(1'b0, $sformatf(
            {
              "no change edge from %0d to %0d explains the reads; the closest, edge %0d ",
              "with modes %0d, leaves %0d bad reads, the first in cycle %0d"
            },
            w_edge,
            p_edge,
            best,
            best_mode,
            fewest,
            first + longint'(best_bad)
            ));
    end

    // Read the last writes back from the spare row and the macro
    foreach (traffic_ops[k]) begin
      int unsigned word = traffic_ops[k].addr == StuckWord ? 0 : 1;
      if (traffic_ops[k].write) last[word] = traffic_ops[k].data;
    end
    reg_expect(mem_reg(0, MemRepRow0), 32'h8000_0000 | StuckWord);
    func_read(0, StuckWord, data);
    check(data[31:0] == last[0], $sformatf(
          "word 100 reads 0x%08h after the traffic, last written 0x%08h", data[31:0], last[0]));
    func_read(0, NeighbourWord, data);
    check(data[31:0] == last[1], $sformatf(
          "word 101 reads 0x%08h after the traffic, last written 0x%08h", data[31:0], last[1]));
    reg_write(mem_reg(0, MemRepRow0), StuckWord);
    func_read(0, StuckWord, data);
    check(data[31:0] == (last[0] | (32'd1 << StuckColumn)), $sformatf(
          "macro word 100 reads 0x%08h, expected 0x%08h with the stuck cell",
          data[31:0],
          last[0] | (32'd1 << StuckColumn)
          ));
  endtask

  // Repair load with the verify test off

  static task no_verify_run(input logic [7:0] mems, input string label);
    run_cfg_t cfg;
    run_result_t result;
    program_t march;
    longint unsigned e_edge;
    longint unsigned t0;
    longint unsigned f_edge = 0;
    longint unsigned slots;
    int unsigned index;
    cfg   = repair_cfg(mems, ProgMatsPlus, 4'b0001, 1'b1, 1'b0);
    march = march_of(cfg);
    model_run(cfg, label, result);
    expect_repaired(result, 0, 1, 0, repair_value(0, StuckWord, -1, 32, 33), label);
    check(!result.mems[0].verified, $sformatf("%s: the model runs a verify test", label));
    if (mems[1]) begin
      expect_model(result, 1, StatusPassed, VerdictNoFail, 0, 0, empty_repair(), label);
    end
    check(done_o && pass_o, $sformatf("%s: done_o %0d pass_o %0d", label, done_o, pass_o));

    // Check the raw test of memory 0 alone. The repair load adds four cycles.
    e_edge = u_sys.ack_high_edge;
    t0 = e_edge + 2;
    index = 0;
    check_pass_log(0, march, cfg.bg_mask, cfg.pause_cycles, t0, 1'b0, index, slots);
    check(index == log_size(0), $sformatf(
          "%s: memory 0 has %0d accesses, the raw test %0d", label, log_size(0), index));
    if (mems[1]) begin
      t0 += slots + 10;
      index = 0;
      check_pass_log(1, march, cfg.bg_mask, cfg.pause_cycles, t0, 1'b1, index, slots);
      check(index == log_size(1), $sformatf(
            "%s: memory 1 has %0d accesses, the raw test %0d", label, log_size(1), index));
      note($sformatf("%s: memory 1 slot 0 at E + %0d", label, t0 - e_edge));
      f_edge = t0 + slots + 4;
    end else begin
      f_edge = t0 + slots + 8;
    end
    check(req_fall_edge == f_edge, $sformatf(
          "%s: mem_req_o fell at edge %0d, expected F = %0d", label, req_fall_edge, f_edge));
    for (int m = 0; m < RefNumMems; m++) begin
      if (!mems[m]) continue;
      check(busy_fall_edge[m] == f_edge, $sformatf(
            "%s: memory %0d busy_o fell at edge %0d, expected F = %0d",
            label,
            m,
            busy_fall_edge[m],
            f_edge
            ));
    end
    check(done_rise_edge == f_edge + 1, $sformatf(
          "%s: done_o rose at edge %0d, expected %0d", label, done_rise_edge, f_edge + 1));
    note($sformatf("%s: E %0d, F %0d, G %0d", label, e_edge, req_fall_edge, done_rise_edge));
    reg_expect(RegError, 0);
    reg_write(RegIrqStatus, IrqDone);
  endtask

  static task test_repair_no_verify();
    clear_all_faults();
    add_stuck(0, StuckWord, StuckColumn, 1'b1);

    note("memory 0 alone, REPAIR on and VERIFY off");
    no_verify_run(8'b001, "no verify, last memory");
    sweep_clean(8'b001, "no verify, last memory");

    // Put the reset repair back, so that the second run must load again
    note("memories 0 and 1, REPAIR on and VERIFY off");
    set_repair(0, repair_to_reg(default_repair(0)));
    no_verify_run(8'b011, "no verify, memory 1 next");
    sweep_clean(8'b011, "no verify, memory 1 next");
  endtask

  // Aborts around the acknowledge

  // Outcome of an abort at A that the acknowledge of edge `ack_edge` follows
  static task check_abort_drain(input longint unsigned a_edge, input longint unsigned ack_edge,
                                input string label);
    check(req_rise_edge == run_start_edge + 1, $sformatf(
          "%s: mem_req_o rose at edge %0d, expected S + 1 = %0d",
          label,
          req_rise_edge,
          run_start_edge + 1
          ));
    check(u_sys.ack_high_edge == ack_edge, $sformatf(
          "%s: mem_ack_i first seen high at edge %0d, aimed at %0d",
          label,
          u_sys.ack_high_edge,
          ack_edge
          ));
    for (int m = 0; m < RefNumMems; m++) begin
      check(log_size(m) == 0, $sformatf(
            "%s: memory %0d took %0d BIST accesses", label, m, log_size(m)));
      if (!run_cfg.mem_select[m]) begin
        check(busy_rise_count[m] == run_busy_rises[m], $sformatf(
              "%s: memory %0d not selected, but busy_o rose", label, m));
        continue;
      end
      check(busy_rise_count[m] == run_busy_rises[m] + 1 && busy_rise_edge[m] == ack_edge, $sformatf(
            "%s: memory %0d busy_o rose %0d times, last at edge %0d, expected once at %0d",
            label,
            m,
            busy_rise_count[m] - run_busy_rises[m],
            busy_rise_edge[m],
            ack_edge
            ));
      check(busy_fall_edge[m] == a_edge + 5 && !busy_now[m], $sformatf(
            "%s: memory %0d busy_o fell at edge %0d, expected A + 5 = %0d",
            label,
            m,
            busy_fall_edge[m],
            a_edge + 5
            ));
    end
    reg_expect(RegFailCount, 0);
    reg_expect(RegCaptureAddr, 0);
    ctrl_tests::check_abort(a_edge, -1);
  endtask

  // Start a run, take an ABORT at A = R + k and let the acknowledge be first
  // seen high at A + j. The APB model cannot issue two writes back to back, so
  // an ABORT at R + 1 comes after a start_i run.
  static task abort_near_ack(input int unsigned k, input int unsigned j, input bit key_on,
                             input string label);
    bit ok;
    string how = "START";
    longint unsigned planned;
    longint unsigned a_edge;
    if (key_on) how = "start_i run";
    u_sys.rise_latency = k + j;
    prepare_run();
    planned = cycle + 10;
    run_start_edge = planned;
    a_edge = planned + 1 + longint'(k);
    note($sformatf(
         "%s: %s at edge %0d, ABORT at %0d, acknowledge at %0d",
         label,
         how,
         planned,
         a_edge,
         a_edge + longint'(j)
         ));
    fork
      if (key_on) begin
        wait_cycle(planned - 3);
        start_keyon(1'b0);
      end else begin
        reg_write_at(planned, RegCtrl, CtrlStart);
      end
      reg_write_at(a_edge, RegCtrl, CtrlAbort);
    join
    check(run_start_edge == planned, $sformatf(
          "%s: run started at edge %0d, planned %0d", label, run_start_edge, planned));
    wait_done(longint'(run_timeout) + 16, ok);
    check(ok, $sformatf("%s: run did not end within the abort bound", label));
    check_abort_drain(a_edge, a_edge + longint'(j), label);
  endtask

  static task test_abort_at_e();
    run_cfg_t cfg;
    int unsigned spans[2] = '{2, 8};
    clear_all_faults();
    cfg = make_cfg(8'h07, int'(ProgMatsPlus), 4'b0001);
    foreach (spans[i]) begin
      write_config(cfg);
      abort_near_ack(spans[i], 0, 1'b0, $sformatf("abort at E = R + %0d", spans[i]));
    end
    abort_near_ack(1, 0, 1'b1, "abort at E = R + 1");
    u_sys.defaults();
  endtask

  static task test_abort_ack_drain();
    run_cfg_t cfg;
    int unsigned spans[2] = '{2, 5};
    clear_all_faults();
    cfg = make_cfg(8'h05, int'(ProgMatsPlus), 4'b0001);
    foreach (spans[i]) begin
      for (int unsigned j = 1; j <= 4; j++) begin
        write_config(cfg);
        abort_near_ack(spans[i], j, 1'b0, $sformatf(
                       "ABORT at R + %0d, acknowledge at A + %0d", spans[i], j));
      end
    end
    for (int unsigned j = 1; j <= 4; j++) begin
      abort_near_ack(1, j, 1'b1, $sformatf("ABORT at R + 1, acknowledge at A + %0d", j));
    end
    u_sys.defaults();
  endtask

  static task run_extra_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "meet_start_pair_due": test_meet_start_pair_due();
      "meet_func_repair_write": test_meet_func_repair_write();
      "repair_no_verify": test_repair_no_verify();
      "abort_at_e": test_abort_at_e();
      "abort_ack_drain": test_abort_ack_drain();
      default: found = 1'b0;
    endcase
  endtask
