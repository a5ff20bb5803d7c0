// Memory BIST control tests

class ctrl_tests extends mbist_steps;

  // Shared checks

  // RESULT and SOL registers of every memory, from expected statuses and verdicts
  static task expect_results(input kl_mbist_status_e status[RefNumMems],
                             input kl_mbist_verdict_e verdict[RefNumMems]);
    for (int m = 0; m < RefNumMems; m++) begin
      logic [31:0] value = '0;
      value[2:0] = status[m];
      value[5:4] = verdict[m];
      reg_expect(mem_reg(m, MemResult), value);
      reg_expect(mem_reg(m, MemSolRow0), 0);
      reg_expect(mem_reg(m, MemSolRow1), 0);
      reg_expect(mem_reg(m, MemSolCols), 0);
    end
  endtask

  static task expect_untested();
    kl_mbist_status_e  status [RefNumMems];
    kl_mbist_verdict_e verdict[RefNumMems];
    foreach (status[m]) begin
      status[m]  = StatusNotTested;
      verdict[m] = VerdictNone;
    end
    expect_results(status, verdict);
  endtask

  // Outcome of a run cut at edge A: memories before `under` passed, `under`
  // aborted, the rest not tested
  static task check_abort(input longint unsigned a_edge, input int under,
                          input logic [31:0] errors = 0, input int unsigned fall_latency = 1);
    kl_mbist_status_e status[RefNumMems];
    kl_mbist_verdict_e verdict[RefNumMems];
    longint unsigned last = 0;
    check(req_fall_edge == a_edge + 5, $sformatf(
          "abort at edge %0d: mem_req_o fell at edge %0d, expected A + 5", a_edge, req_fall_edge));
    for (int m = 0; m < RefNumMems; m++) begin
      if (run_cfg.mem_select[m] && busy_rise_count[m] != run_busy_rises[m]) begin
        check(busy_fall_edge[m] == a_edge + 5, $sformatf(
              "abort at edge %0d: memory %0d busy_o fell at edge %0d, expected A + 5",
              a_edge,
              m,
              busy_fall_edge[m]
              ));
      end
      for (int unsigned i = 0; i < log_size(m); i++) begin
        access_t entry = log_entry(m, i);
        if (entry.cycle > last) last = entry.cycle;
      end
      status[m]  = StatusNotTested;
      verdict[m] = VerdictNone;
      if (run_cfg.mem_select[m] && m < under) begin
        status[m]  = StatusPassed;
        verdict[m] = VerdictNoFail;
      end
      if (m == under) status[m] = StatusAborted;
    end
    check(last <= a_edge + 2, $sformatf(
          "abort at edge %0d: a macro access was taken at edge %0d, after A + 2", a_edge, last));
    check(done_rise_edge == a_edge + 5 + fall_latency, $sformatf(
          "abort at edge %0d: done_o rose at edge %0d, expected %0d",
          a_edge,
          done_rise_edge,
          a_edge + 5 + fall_latency
          ));
    check(done_rise_edge <= a_edge + 5 + run_timeout + 1, "done_o later than the abort bound");
    expect_results(status, verdict);
    reg_expect(RegStatus, StDone, StBusy | StDone | StPass | 32'h700);
    check(done_o && !pass_o, "an aborted run must end with done_o high and pass_o low");
    reg_expect(RegError, errors);
    reg_expect(RegIrqStatus, IrqDone | (errors != 0 ? IrqError : 0));
    clear_flags();
  endtask

  // A run that tested nothing and ended with an error
  static task check_nothing_tested(input logic [31:0] errors);
    expect_untested();
    check(done_o && !pass_o, $sformatf("done_o %0d pass_o %0d, expected 1 and 0", done_o, pass_o));
    reg_expect(RegStatus, StDone, StBusy | StDone | StPass | 32'h700);
    reg_expect(RegError, errors);
    reg_expect(RegIrqStatus, IrqDone | IrqError);
    reg_expect(RegFailCount, 0);
    for (int m = 0; m < RefNumMems; m++) begin
      check(log_size(m) == 0, $sformatf("memory %0d accessed in a run that tested nothing", m));
      check(busy_rise_count[m] == run_busy_rises[m], $sformatf(
            "memory %0d: busy_o rose in a run that tested nothing", m));
    end
    clear_flags();
  endtask

  // Clean run of a configuration, checked whole
  static task clean_run(input run_cfg_t cfg, input string label);
    note($sformatf(
         "%s: select 0x%02h program %0d backgrounds 0x%0h pause %0d",
         label,
         cfg.mem_select,
         cfg.prog,
         cfg.bg_mask,
         cfg.pause_cycles
         ));
    write_config(cfg);
    run_and_wait(run_bound(cfg));
    check_clean_run();
  endtask

  // Wait for the edge at which the block first sees mem_ack_i high
  static task wait_for_e(output longint unsigned e_edge);
    while (!(busy_now != '0)) @(negedge clk_i);
    e_edge = u_sys.ack_high_edge;
  endtask

  // Built-in programs

  static task test_builtin(input kl_mbist_prog_e prog);
    run_cfg_t cfg;
    int mismatches;
    for (int m = 0; m < RefNumMems; m++) begin
      cfg = make_cfg(8'(1 << m), prog, 4'b0011);
      clean_run(cfg, $sformatf("memory %0d alone", m));
    end
    cfg = make_cfg(8'hFF, prog, 4'b0011);
    clean_run(cfg, "every memory");
    cfg = make_cfg(8'h05, prog, 4'b1100);
    clean_run(cfg, "memories 0 and 2, stripes");
    for (int m = 0; m < RefNumMems; m++) begin
      func_sweep_check(m, mismatches);
    end
  endtask

  static task test_backgrounds();
    run_cfg_t cfg;
    for (int bg = 0; bg < NumBackgrounds; bg++) begin
      cfg = make_cfg(8'h07, ProgMatsPlus, 4'(1 << bg));
      clean_run(cfg, $sformatf("background %0d alone", bg));
    end
    cfg = make_cfg(8'h07, ProgMatsPlus, 4'b1111);
    clean_run(cfg, "every background");
  endtask

  // Key-on run

  static task test_keyon_start();
    run_cfg_t cfg;
    bit ok;
    logic [31:0] prog_words[4];

    // Registers far from the key-on values
    cfg = make_cfg(8'h04, ProgUser, 4'b1000, 3);
    cfg.repair_en = 1'b0;
    cfg.verify_en = 1'b0;
    cfg.early_stop = 1'b1;
    cfg.prog_length = 2;
    cfg.fail_index = 9;
    cfg.user_program[0] = 32'h0001_0003;
    cfg.user_program[1] = 32'h0012_0005;
    cfg.user_program[2] = 32'h0020_0000;
    cfg.user_program[3] = 32'h0015_0002;
    write_config(cfg, 20);
    reg_write(RegIrqEnable, IrqDone);

    // Key-on run ignores them
    note("key-on run with the registers away from key-on");
    start_keyon();
    wait_done(run_bound(key_on_cfg()), ok);
    check(ok, "key-on run did not end");
    check(irq_o, "irq_o low after a key-on run with the DONE interrupt enabled");
    check_clean_run();

    // and keeps them
    reg_expect(RegMemSelect, 32'h04);
    reg_expect(RegMode, mode_word(ProgUser, 4'b1000, 1'b0, 1'b0, 1'b1));
    reg_expect(RegPauseCycles, 3);
    reg_expect(RegTimeout, 20);
    reg_expect(RegProgLength, 2);
    reg_expect(RegFailIndex, 9);
    for (int k = 0; k < 4; k++) reg_expect(RegProgBase + 12'(4 * k), cfg.user_program[k]);
    reg_expect(RegIrqEnable, IrqDone);

    // START uses them
    note("START with the same registers");
    run_cfg = cfg;
    run_timeout = 20;
    run_and_wait(run_bound(cfg));
    check(done_fall_edge == run_start_edge, $sformatf(
          "done_o fell at edge %0d, expected S = %0d", done_fall_edge, run_start_edge));
    check_clean_run();

    // The key-on run waits 1024 edges for the acknowledge, not TIMEOUT
    note("key-on run against a system that never answers");
    u_sys.hang_mode = u_sys.HangNoRise;
    start_keyon();
    wait_done(3000, ok);
    check(ok, "key-on run without an acknowledge did not end");
    check(req_rise_edge == run_start_edge + 1, $sformatf(
          "mem_req_o rose at edge %0d, expected S + 1 = %0d", req_rise_edge, run_start_edge + 1));
    check(req_fall_edge == req_rise_edge + 1025, $sformatf(
          "mem_req_o fell at edge %0d, expected R + 1025 = %0d", req_fall_edge, req_rise_edge + 1025
          ));
    check_nothing_tested(ErrAckRise);
    u_sys.defaults();
    reg_write(RegIrqEnable, 0);
  endtask

  // User programs

  // Random program whose reads always expect what the last write stored, so a
  // clean macro gives no fail; unused fields carry random bits
  static function void random_program(output logic [31:0] words[MaxElements],
                                      output int unsigned length, input int unsigned max_length,
                                      input int unsigned max_ops, input bit pauses);
    bit known = 1'b0;
    bit state = 1'b0;
    length = $urandom_range(max_length, 1);
    foreach (words[k]) words[k] = $urandom;
    for (int unsigned k = 0; k < length; k++) begin
      int unsigned count;
      if (pauses && k > 0 && $urandom_range(3, 0) == 0) begin
        words[k][21] = 1'b1;
        continue;
      end
      count = $urandom_range(max_ops, 1);
      words[k][21] = 1'b0;
      words[k][19:16] = 4'(count);
      for (int unsigned j = 0; j < count; j++) begin
        if (!known || $urandom_range(1, 0) == 1) begin
          words[k][2*j+1] = 1'b1;
          words[k][2*j] = 1'($urandom);
          state = words[k][2*j];
          known = 1'b1;
        end else begin
          words[k][2*j+1] = 1'b0;
          words[k][2*j]   = state;
        end
      end
    end
  endfunction

  static function logic [31:0] element(input bit down, input string ops);
    logic [31:0] word = '0;
    int unsigned count = 0;
    word[20] = down;
    for (int i = 0; i + 1 < ops.len(); i += 2) begin
      word[2*count+1] = ops.getc(i) == "w";
      word[2*count]   = ops.getc(i + 1) == "1";
      count++;
    end
    word[19:16] = 4'(count);
    return word;
  endfunction

  localparam logic [31:0] PauseElement = 32'h0020_0000;

  static task user_run(input run_cfg_t cfg, input string label);
    clean_run(cfg, label);
    for (int k = 0; k < MaxElements; k++) begin
      reg_expect(RegProgBase + 12'(4 * k), cfg.user_program[k] & ProgMask);
    end
  endtask

  static task test_user_programs();
    run_cfg_t cfg;
    int unsigned length;

    // Eight operations, both orders, a pause
    cfg = make_cfg(8'h05, ProgUser, 4'b1111, 7);
    foreach (cfg.user_program[k]) cfg.user_program[k] = 32'(k) * 32'h0101_0101;
    cfg.user_program[0] = element(1'b0, "w1r1w0r0w1r1w0r0");
    cfg.user_program[1] = element(1'b1, "r0w1");
    cfg.user_program[2] = PauseElement | 32'h000F_FFFF;
    cfg.user_program[3] = element(1'b1, "r1");
    cfg.prog_length = 4;
    user_run(cfg, "eight operations, down order and a pause");

    // Pauses first and last, a pause of one cycle
    cfg = make_cfg(8'h04, ProgUser, 4'b0001, 1);
    foreach (cfg.user_program[k]) cfg.user_program[k] = '0;
    cfg.user_program[0] = PauseElement;
    cfg.user_program[1] = element(1'b1, "w0");
    cfg.user_program[2] = PauseElement;
    cfg.user_program[3] = element(1'b0, "r0");
    cfg.user_program[4] = PauseElement;
    cfg.prog_length = 5;
    user_run(cfg, "pauses of one cycle around the elements");

    // Sixteen elements of one operation
    cfg = make_cfg(8'h04, ProgUser, 4'b0010, 2);
    cfg.user_program = '{
        element(1'b0, "w0"),
        element(1'b1, "r0"),
        element(1'b0, "w1"),
        element(1'b1, "r1"),
        PauseElement,
        element(1'b1, "w0"),
        element(1'b0, "w1"),
        element(1'b1, "r1"),
        element(1'b0, "w0"),
        PauseElement,
        element(1'b0, "r0"),
        element(1'b1, "w1"),
        element(1'b0, "r1"),
        element(1'b1, "r1"),
        PauseElement,
        element(1'b0, "r1")
    };
    cfg.prog_length = 16;
    user_run(cfg, "sixteen elements");

    // A long pause
    cfg = make_cfg(8'h04, ProgUser, 4'b0001, 1000);
    foreach (cfg.user_program[k]) cfg.user_program[k] = '0;
    cfg.user_program[0] = element(1'b0, "w1");
    cfg.user_program[1] = PauseElement;
    cfg.user_program[2] = element(1'b1, "r1w0r0");
    cfg.prog_length = 3;
    user_run(cfg, "a pause of 1000 cycles");

    // Random programs
    for (int i = 0; i < 6; i++) begin
      logic [7:0] select = i % 3 == 2 ? 8'h05 : 8'h04;
      cfg = make_cfg(select, ProgUser, 4'($urandom_range(15, 1)), $urandom_range(40, 1));
      random_program(cfg.user_program, length, 8, 8, 1'b1);
      cfg.prog_length = length;
      user_run(cfg, $sformatf("random program %0d of %0d elements", i, length));
    end
  endtask

  // Programs that read what they did not write fail on every word; the
  // model gives the fail count, the capture and the verdict
  static task fail_run(input run_cfg_t cfg, input string label);
    run_result_t result;
    program_t march;
    longint unsigned t0;
    longint unsigned slots;
    note($sformatf(
         "%s: select 0x%02h backgrounds 0x%0h fail index %0d",
         label,
         cfg.mem_select,
         cfg.bg_mask,
         cfg.fail_index
         ));
    write_config(cfg);
    run_and_wait(run_bound(cfg));
    predict(result);

    // Raw passes only, since no memory is repairable
    march = march_of(cfg);
    t0 = u_sys.ack_high_edge + 2;
    for (int m = 0; m < RefNumMems; m++) begin
      int unsigned index = 0;
      if (!cfg.mem_select[m]) continue;
      check(result.mems[m].status == StatusUnrepairable, "the model predicts a repairable memory");
      check_pass_log(m, march, cfg.bg_mask, cfg.pause_cycles, t0, 1'b0, index, slots);
      t0 += slots + 6;
    end
    check(req_fall_edge == t0 - 2, $sformatf(
          "mem_req_o fell at edge %0d, expected %0d", req_fall_edge, t0 - 2));
    check(
        longint'(u_sys.ack_high_edge) + result.release_edge == longint'(req_fall_edge), $sformatf(
        "mem_req_o fell at edge %0d, model release edge E + %0d", req_fall_edge, result.release_edge
        ));
    note($sformatf(
         "model: fail count %0d, capture %s",
         result.fail_count,
         result.capture_valid ? record_text(
             result.capture
         ) : "none"
         ));
    check_results(result);
    reg_expect(RegError, 0);
    clear_flags();
  endtask

  static task test_user_fails();
    run_cfg_t cfg;

    // Reads of data 1 after writes of data 0
    cfg = make_cfg(8'h04, ProgUser, 4'b0001, 5);
    cfg.repair_en = 1'b0;
    cfg.fail_index = 5;
    foreach (cfg.user_program[k]) cfg.user_program[k] = '0;
    cfg.user_program[0] = element(1'b0, "w0");
    cfg.user_program[1] = element(1'b0, "r1");
    cfg.prog_length = 2;
    fail_run(cfg, "u(w0); u(r1)");

    // The last read of the element expects the old data
    cfg = make_cfg(8'h05, ProgUser, 4'b0110, 5);
    cfg.fail_index = 300;
    foreach (cfg.user_program[k]) cfg.user_program[k] = '0;
    cfg.user_program[0] = element(1'b0, "w0");
    cfg.user_program[1] = PauseElement;
    cfg.user_program[2] = element(1'b1, "r0w1r1r0");
    cfg.prog_length = 3;
    fail_run(cfg, "u(w0); P; d(r0,w1,r1,r0)");

    // Capture index past the last record
    cfg.fail_index = 5000;
    fail_run(cfg, "capture index past the last record");
  endtask

  // Registers

  typedef struct {
    logic [11:0] addr;
    logic [31:0] value;
    logic [31:0] mask;
    bit          writable;
    bit          mapped;
  } reg_desc_t;

  static function reg_desc_t reg_desc(input logic [11:0] addr, input logic [31:0] value,
                                      input logic [31:0] mask, input bit writable);
    reg_desc_t desc;
    desc.addr = addr;
    desc.value = value;
    desc.mask = mask;
    desc.writable = writable;
    desc.mapped = 1'b1;
    return desc;
  endfunction

  // Every register with its reset value and stored bits
  static function void register_map(output reg_desc_t regs[$]);
    regs.delete();
    regs.push_back(reg_desc(RegId, MbistId, '1, 1'b0));
    regs.push_back(reg_desc(RegStatus, 0, '1, 1'b0));
    regs.push_back(reg_desc(RegIrqEnable, 0, 32'h3, 1'b1));
    regs.push_back(reg_desc(RegIrqStatus, 0, '1, 1'b0));
    regs.push_back(reg_desc(RegError, 0, '1, 1'b0));
    regs.push_back(reg_desc(RegMemSelect, 32'hFF, 32'hFF, 1'b1));
    regs.push_back(reg_desc(RegMode, 32'h331, ModeMask, 1'b1));
    regs.push_back(reg_desc(RegPauseCycles, 4096, '1, 1'b1));
    regs.push_back(reg_desc(RegTimeout, 1024, 32'hFFFF, 1'b1));
    regs.push_back(reg_desc(RegProgLength, 0, 32'h1F, 1'b1));
    regs.push_back(reg_desc(RegFailIndex, 1, 32'hFFFF, 1'b1));
    regs.push_back(reg_desc(RegFailCount, 0, '1, 1'b0));
    regs.push_back(reg_desc(RegCaptureAddr, 0, '1, 1'b0));
    regs.push_back(reg_desc(RegCaptureCols, 0, '1, 1'b0));
    regs.push_back(reg_desc(RegCaptureTag, 0, '1, 1'b0));
    for (int k = 0; k < MaxElements; k++) begin
      regs.push_back(reg_desc(RegProgBase + 12'(4 * k), 0, ProgMask, 1'b1));
    end
    for (int m = 0; m < RefNumMems; m++) begin
      regs.push_back(reg_desc(mem_reg(m, MemResult), 0, '1, 1'b0));
      regs.push_back(reg_desc(mem_reg(m, MemSolRow0), 0, '1, 1'b0));
      regs.push_back(reg_desc(mem_reg(m, MemSolRow1), 0, '1, 1'b0));
      regs.push_back(reg_desc(mem_reg(m, MemSolCols), 0, '1, 1'b0));
      regs.push_back(reg_desc(mem_reg(m, MemRepRow0), 0, '1, 1'b0));
      regs.push_back(reg_desc(mem_reg(m, MemRepRow1), 0, '1, 1'b0));
      regs.push_back(reg_desc(mem_reg(m, MemRepCols), reset_cols_value(m), '1, 1'b0));
      regs.push_back(reg_desc(mem_reg(m, MemGeometry), geometry_value(m), '1, 1'b0));
    end
  endfunction

  static function bit is_read_only(input logic [11:0] addr);
    if (addr == RegId || addr == RegStatus || addr == RegFailCount) return 1'b1;
    if (addr >= RegCaptureAddr && addr <= RegCaptureTag) return 1'b1;
    if (addr >= RegMemBase && addr < RegMemBase + 12'(MemStride * RefNumMems)) begin
      logic [4:0] offset = 5'(addr - RegMemBase);
      return offset <= MemSolCols || offset == MemGeometry;
    end
    return 1'b0;
  endfunction

  static task test_registers();
    reg_desc_t regs[$];
    logic [31:0] value;
    logic slverr;

    // Reset values
    note("reset values");
    register_map(regs);
    foreach (regs[i]) reg_expect(regs[i].addr, regs[i].value);
    reg_expect(RegCtrl, 0);

    // ID, with the byte address bits ignored
    for (int b = 1; b < 4; b++) reg_expect(RegId + 12'(b), MbistId);

    // Read and write, twice with complementary data
    note("read and write");
    foreach (regs[i]) begin
      if (!regs[i].writable) continue;
      value = $urandom;
      reg_write(regs[i].addr, value);
      reg_expect(regs[i].addr, value & regs[i].mask);
      reg_write(regs[i].addr, ~value);
      reg_expect(regs[i].addr, ~value & regs[i].mask);
      reg_write(regs[i].addr, regs[i].value);
      reg_expect(regs[i].addr, regs[i].value);
    end

    // A write always writes the whole register
    u_apb.write(RegPauseCycles, 32'h1234_5678, slverr, 4'h1);
    check(!slverr, "write with a partial strobe returned pslverr");
    reg_expect(RegPauseCycles, 32'h1234_5678);
    u_apb.write(RegPauseCycles + 12'd2, 32'h0000_1000, slverr, 4'h0);
    check(!slverr, "write with the low address bits set returned pslverr");
    reg_expect(RegPauseCycles, 32'h1000);

    // Read-only registers refuse writes
    note("read-only registers");
    foreach (regs[i]) begin
      if (!is_read_only(regs[i].addr)) continue;
      reg_write(regs[i].addr, ~regs[i].value, 1'b1);
      reg_expect(regs[i].addr, regs[i].value);
    end

    // CTRL reads 0, and a write of 0 does nothing
    reg_write(RegCtrl, 0);
    reg_expect(RegCtrl, 0);
    reg_expect(RegStatus, 0);

    // Repair registers of the fields that each memory has
    note("repair registers");
    reg_write(mem_reg(0, MemRepRow0), 32'h8000_0005);
    reg_expect(mem_reg(0, MemRepRow0), 32'h8000_0005);
    reg_write(mem_reg(0, MemRepRow1), 32'h0000_00FF);
    reg_expect(mem_reg(0, MemRepRow1), 32'h0000_00FF);
    reg_write(mem_reg(0, MemRepCols), 32'h0003_0000 | 32'd2);
    reg_expect(mem_reg(0, MemRepCols), 32'h0003_0002);
    reg_write(mem_reg(1, MemRepRow1), 32'h8000_07FF);
    reg_expect(mem_reg(1, MemRepRow1), 32'h8000_07FF);
    reg_write(mem_reg(1, MemRepCols), 32'h0001_0000);
    reg_expect(mem_reg(1, MemRepCols), 0);
    reg_write(mem_reg(2, MemRepRow0), 32'h8000_003F);
    reg_expect(mem_reg(2, MemRepRow0), 32'h8000_003F);
    reg_write(mem_reg(2, MemRepRow1), 32'h8000_0001);
    reg_expect(mem_reg(2, MemRepRow1), 0);
    reg_write(mem_reg(2, MemRepCols), 32'h0001_0000);
    reg_expect(mem_reg(2, MemRepCols), 32'h0001_0000);

    // por_ni puts them back
    por_pulse(4);
    register_map(regs);
    foreach (regs[i]) reg_expect(regs[i].addr, regs[i].value);
  endtask

  // Unmapped addresses, read-only writes and illegal repair values
  static task test_register_errors();
    logic [11:0] unmapped[$] = '{
        12'h080,
        12'h0A4,
        12'h0FC,
        12'h160,
        12'h170,
        12'h17C,
        12'h1E0,
        12'h1FC,
        12'h200,
        12'h400,
        12'h7FC,
        12'hFFC
    };
    logic [31:0] data;
    logic slverr;
    kl_mbist_repair_t rep;

    note("unmapped addresses");
    foreach (unmapped[i]) begin
      u_apb.read(unmapped[i], data, slverr);
      check(slverr && data == 0, $sformatf(
            "read of unmapped 0x%03h: data 0x%08h pslverr %0d", unmapped[i], data, slverr));
      reg_write(unmapped[i], 32'hFFFF_FFFF, 1'b1);
    end

    // Illegal repair values
    note("illegal repair values");
    reg_write(mem_reg(0, MemRepRow0), 32'h8000_0100, 1'b1);
    reg_write(mem_reg(0, MemRepRow0), 32'h0000_FFFF, 1'b1);
    reg_write(mem_reg(0, MemRepRow1), 32'h0000_0100, 1'b1);
    reg_write(mem_reg(0, MemRepCols), 32'h0005_0005, 1'b1);
    reg_write(mem_reg(0, MemRepCols), 32'h0004_0005, 1'b1);
    reg_write(mem_reg(0, MemRepCols), 32'h0022_0000, 1'b1);
    reg_write(mem_reg(1, MemRepRow0), 32'h8000_0800, 1'b1);
    reg_write(mem_reg(2, MemRepRow0), 32'h0000_0040, 1'b1);
    reg_write(mem_reg(2, MemRepCols), 32'h0100_0000, 1'b1);
    reg_write(mem_reg(2, MemRepCols), 32'h00FE_00FF, 1'b1);
    for (int m = 0; m < RefNumMems; m++) begin
      reg_expect(mem_reg(m, MemRepRow0), 0);
      reg_expect(mem_reg(m, MemRepRow1), 0);
      reg_expect(mem_reg(m, MemRepCols), reset_cols_value(m));
    end

    // set_repair picks the illegal register
    rep = '0;
    rep.rows[0].addr = 16'd300;
    rep.cols[0] = 9'd1;
    rep.cols[1] = 9'd2;
    set_repair(0, rep, 1'b1);
    reg_expect(mem_reg(0, MemRepCols), 32'h0002_0001);

    // Legal edges of the ranges
    rep = '0;
    rep.rows[0] = '{valid: 1'b1, addr: 16'd255};
    rep.rows[1] = '{valid: 1'b0, addr: 16'd0};
    rep.cols[0] = 9'd32;
    rep.cols[1] = 9'd33;
    set_repair(0, rep);
    reg_expect(mem_reg(0, MemRepRow0), 32'h8000_00FF);
    por_pulse(2);
  endtask

  // Writes while a run is busy
  static task test_busy_writes();
    run_cfg_t cfg;
    logic [31:0] status;
    bit ok;
    logic [11:0] config_regs[$] = '{
        RegMemSelect,
        RegMode,
        RegPauseCycles,
        RegTimeout,
        RegProgLength,
        RegFailIndex,
        RegProgBase,
        RegProgBase + 12'h3C,
        12'h110,
        12'h134,
        12'h158
    };
    logic [31:0] saved[$];
    longint unsigned a_edge;

    cfg = make_cfg(8'h02, ProgMatsPlus, 4'b0001);
    write_config(cfg);
    foreach (config_regs[i]) begin
      logic [31:0] value;
      reg_read(config_regs[i], value);
      saved.push_back(value);
    end
    start_run();
    wait_cycles(200);

    note("writes while busy");
    reg_read(RegStatus, status);
    check(status[0] && !status[1] && status[6:4] == 3'd1 && status[10:8] == 3'(StepRaw), $sformatf(
          "STATUS 0x%08h in the raw test of memory 1", status));
    reg_write(RegCtrl, CtrlStart, 1'b1);
    foreach (config_regs[i]) reg_write(config_regs[i], ~saved[i], 1'b1);
    reg_write(RegIrqEnable, 32'h3);
    reg_write(RegError, 32'h1F);
    reg_write(RegIrqStatus, 32'h3);
    reg_write(RegCtrl, 0);
    foreach (config_regs[i]) reg_expect(config_regs[i], saved[i]);
    reg_expect(RegIrqEnable, 32'h3);
    check(!irq_o, "irq_o high with nothing pending");
    wait_done(run_bound(cfg), ok);
    check(ok, "run did not end");
    check(irq_o, "irq_o low after the run with DONE enabled");
    check_clean_run();
    check(!irq_o, "irq_o high after IRQ_STATUS was cleared");
    foreach (config_regs[i]) reg_expect(config_regs[i], saved[i]);

    // START with ABORT while busy aborts, with pslverr
    note("START and ABORT while busy");
    start_run();
    wait_cycles(300);
    reg_write(RegCtrl, CtrlStart | CtrlAbort, 1'b1);
    a_edge = apb_setup_edge;
    wait_done(200, ok);
    check(ok, "run did not end after START and ABORT");
    check_abort(a_edge, 1);
    reg_write(RegIrqEnable, 0);
  endtask

  // Interrupts
  static task test_interrupts();
    run_cfg_t cfg;
    longint unsigned irq_edge;

    cfg = make_cfg(8'h04, ProgMatsPlus, 4'b0001);
    write_config(cfg);

    // DONE without enable
    note("DONE with the interrupt disabled");
    run_and_wait(run_bound(cfg));
    reg_expect(RegIrqStatus, IrqDone);
    check(!irq_o, "irq_o high with IRQ_ENABLE clear");
    reg_write(RegIrqEnable, IrqError);
    check(!irq_o, "irq_o high with only ERROR enabled and DONE pending");
    reg_write(RegIrqEnable, IrqDone);
    @(negedge clk_i);
    check(irq_o, "irq_o low with DONE pending and enabled");

    // Writing 0 clears nothing, writing 1 clears
    reg_write(RegIrqStatus, 0);
    reg_expect(RegIrqStatus, IrqDone);
    reg_write(RegIrqStatus, IrqError);
    reg_expect(RegIrqStatus, IrqDone);
    reg_write(RegIrqStatus, IrqDone);
    reg_expect(RegIrqStatus, 0);
    @(negedge clk_i);
    check(!irq_o, "irq_o high after the clear");

    // irq_o rises with done_o
    note("DONE with the interrupt enabled");
    start_run();
    irq_edge = 0;
    while (!done_o) begin
      @(negedge clk_i);
      if (irq_o && irq_edge == 0) irq_edge = cycle;
    end
    check(irq_edge == done_rise_edge, $sformatf(
          "irq_o rose at edge %0d, done_o at %0d", irq_edge, done_rise_edge));
    check_clean_run();

    // ERROR from an illegal START
    note("ERROR interrupt");
    reg_write(RegIrqEnable, IrqError);
    reg_write(RegTimeout, 0);
    reg_write(RegCtrl, CtrlStart);
    reg_write(RegTimeout, 1024);
    reg_expect(RegError, ErrConfig);
    reg_expect(RegIrqStatus, IrqError);
    @(negedge clk_i);
    check(irq_o, "irq_o low with ERROR pending and enabled");
    reg_write(RegIrqEnable, IrqDone);
    @(negedge clk_i);
    check(!irq_o, "irq_o high with ERROR pending and only DONE enabled");
    reg_write(RegError, ErrConfig);
    reg_expect(RegError, 0);
    reg_write(RegIrqStatus, IrqError);
    reg_expect(RegIrqStatus, 0);
    reg_write(RegIrqEnable, 0);
  endtask

  // Errors

  // START with an illegal configuration starts nothing
  static task illegal_start(input run_cfg_t cfg, input int unsigned timeout, input string label);
    int unsigned rises = req_rise_count;
    note({"illegal: ", label});
    write_config(cfg, timeout);
    reg_write(RegCtrl, CtrlStart);
    wait_cycles(8);
    check(req_rise_count == rises, {label, ": mem_req_o rose"});
    check(done_o && pass_o, {label, ": done_o or pass_o of the last run changed"});
    reg_expect(RegStatus, StDone | StPass, StBusy | StDone | StPass);
    reg_expect(RegError, ErrConfig);
    reg_expect(RegIrqStatus, IrqError);
    reg_expect(mem_reg(2, MemResult), 32'h11);
    clear_flags();
  endtask

  static task test_illegal_config();
    run_cfg_t legal;
    run_cfg_t cfg;

    legal = make_cfg(8'h04, ProgMatsPlus, 4'b0001);
    clean_run(legal, "legal run first");

    cfg = legal;
    cfg.mem_select = 8'h00;
    illegal_start(cfg, 1024, "no memory selected");
    cfg.mem_select = 8'hF8;
    illegal_start(cfg, 1024, "only absent memories selected");
    cfg = legal;
    cfg.bg_mask = 4'b0000;
    illegal_start(cfg, 1024, "no background");
    for (int prog = 5; prog < 8; prog++) begin
      cfg = legal;
      cfg.prog = prog;
      illegal_start(cfg, 1024, $sformatf("PROGRAM %0d", prog));
    end
    cfg = legal;
    illegal_start(cfg, 0, "TIMEOUT 0");
    cfg = legal;
    cfg.prog = ProgRetention;
    cfg.pause_cycles = 0;
    illegal_start(cfg, 1024, "retention with PAUSE_CYCLES 0");

    // User programs
    cfg = legal;
    cfg.prog = ProgUser;
    foreach (cfg.user_program[k]) cfg.user_program[k] = element(1'b0, "w0r0");
    cfg.prog_length = 3;
    cfg.user_program[1] = PauseElement;
    cfg.pause_cycles = 0;
    illegal_start(cfg, 1024, "user pause element with PAUSE_CYCLES 0");
    cfg.user_program[1] = element(1'b1, "r0");
    cfg.pause_cycles = 4;
    cfg.prog_length = 0;
    illegal_start(cfg, 1024, "PROG_LENGTH 0");
    cfg.prog_length = 17;
    illegal_start(cfg, 1024, "PROG_LENGTH 17");
    cfg.prog_length = 31;
    illegal_start(cfg, 1024, "PROG_LENGTH 31");
    cfg.prog_length = 3;
    cfg.user_program[2] = element(1'b0, "r0") & ~32'h000F_0000;
    illegal_start(cfg, 1024, "element with COUNT 0");
    cfg.user_program[2] = element(1'b0, "r0") | 32'h0009_0000;
    illegal_start(cfg, 1024, "element with COUNT 9");
    cfg.user_program[2] = element(1'b0, "r0") | 32'h000F_0000;
    illegal_start(cfg, 1024, "element with COUNT 15");

    // Legal neighbours of the illegal cases
    cfg = legal;
    cfg.pause_cycles = 0;
    clean_run(cfg, "PAUSE_CYCLES 0 without a pause element");
    cfg = legal;
    cfg.mem_select = 8'h0C;
    clean_run(cfg, "memory 2 with an absent memory selected");
    cfg = legal;
    cfg.prog = ProgUser;
    foreach (cfg.user_program[k]) cfg.user_program[k] = 32'h000F_0000;
    cfg.user_program[0] = element(1'b0, "w1");
    cfg.user_program[1] = PauseElement;
    cfg.user_program[2] = element(1'b1, "r1");
    cfg.prog_length = 3;
    cfg.pause_cycles = 3;
    clean_run(cfg, "pause element with COUNT 0, bad elements past PROG_LENGTH");
    cfg.user_program[1] = PauseElement | 32'h000F_0000;
    clean_run(cfg, "pause element with COUNT 15");
  endtask

  // START and start_i while busy
  static task test_start_busy();
    run_cfg_t cfg;
    bit ok;
    cfg = make_cfg(8'h03, ProgMatsPlus, 4'b0001);
    write_config(cfg);
    start_run();
    wait_cycles(500);
    note("START while busy");
    reg_write(RegCtrl, CtrlStart, 1'b1);
    note("start_i while busy");
    @(posedge clk_i);
    #200ps;
    start_i = 1'b1;
    wait_cycles(4);
    reg_expect(RegError, ErrStartBusy);
    reg_expect(RegIrqStatus, IrqError);
    wait_done(run_bound(cfg), ok);
    check(ok, "run did not end");
    check_clean_run(1, ErrStartBusy);

    // start_i still high is no new rise
    wait_cycles(20);
    check(done_o && req_rise_count == run_req_rises + 1, "start_i held high started a run");
    start_i = 1'b0;
    clear_flags();
  endtask

  // The system never drops or never raises the acknowledge
  static task test_ack_rise_timeout();
    run_cfg_t cfg;
    bit ok;
    longint unsigned s_edge;
    cfg = make_cfg(8'h04, ProgMatsPlus, 4'b0001);
    write_config(cfg, 16);

    note("acknowledge never seen low");
    u_sys.stick_high();
    start_run();
    wait_done(100, ok);
    check(done_rise_edge == run_start_edge + 17, $sformatf(
          "done_o rose at edge %0d, expected S + TIMEOUT + 1 = %0d",
          done_rise_edge,
          run_start_edge + 17
          ));
    check(req_rise_count == run_req_rises, "mem_req_o rose while mem_ack_i was seen high");
    check_nothing_tested(ErrAckRise);

    note("acknowledge first seen low at S + TIMEOUT");
    prepare_run();
    s_edge = cycle + 10;
    fork
      reg_write_at(s_edge, RegCtrl, CtrlStart);
      begin
        wait_cycle(s_edge + 16 - 2);
        u_sys.release_hang();
      end
    join
    run_start_edge = s_edge;
    wait_done(run_bound(cfg), ok);
    check(req_rise_edge == s_edge + 16, $sformatf(
          "mem_req_o rose at edge %0d, expected %0d", req_rise_edge, s_edge + 16));
    check_clean_run();

    note("acknowledge never rises");
    u_sys.hang_mode = u_sys.HangNoRise;
    start_run();
    wait_done(100, ok);
    check(req_rise_edge == run_start_edge + 1, "mem_req_o did not rise at S + 1");
    check(req_fall_edge == req_rise_edge + 17, $sformatf(
          "mem_req_o fell at edge %0d, expected R + TIMEOUT + 1 = %0d",
          req_fall_edge,
          req_rise_edge + 17
          ));
    check(done_rise_edge == req_fall_edge + 1, "done_o did not rise at F + 1");
    check_nothing_tested(ErrAckRise);

    note("acknowledge seen at R + TIMEOUT");
    u_sys.defaults();
    u_sys.rise_latency = 16;
    start_run();
    wait_done(run_bound(cfg), ok);
    check(u_sys.ack_high_edge == req_rise_edge + 16, "acknowledge latency not as set");
    check_clean_run();

    note("acknowledge seen at R + TIMEOUT + 1");
    u_sys.rise_latency = 17;
    start_run();
    wait_done(100, ok);
    check(req_fall_edge == req_rise_edge + 17, $sformatf(
          "mem_req_o fell at edge %0d, expected R + TIMEOUT + 1 = %0d",
          req_fall_edge,
          req_rise_edge + 17
          ));
    check_nothing_tested(ErrAckRise);
    u_sys.defaults();
  endtask

  // The acknowledge is withdrawn during a run
  static task test_ack_drop();
    run_cfg_t cfg;
    bit ok;
    longint unsigned a_edge;
    cfg = make_cfg(8'h07, ProgMatsPlus, 4'b0001);
    write_config(cfg);

    note("acknowledge withdrawn in the raw test of memory 0");
    u_sys.withdraw_after = 100;
    start_run();
    wait_done(run_bound(cfg), ok);
    a_edge = u_sys.ack_low_edge;
    check(a_edge == u_sys.ack_high_edge + 100, "withdrawal not at E + 100");
    check_abort(a_edge, 0, ErrAckDrop);

    note("acknowledge withdrawn in the raw test of memory 1");
    u_sys.withdraw_after = 2 + 5 * 256 + 6 + 777;
    start_run();
    wait_done(run_bound(cfg), ok);
    check_abort(u_sys.ack_low_edge, 1, ErrAckDrop);

    note("run after the drop");
    u_sys.defaults();
    cfg = make_cfg(8'h04, ProgMatsPlus, 4'b0001);
    clean_run(cfg, "clean run after the drop");
  endtask

  // The acknowledge stays high after the release
  static task test_ack_fall_timeout();
    run_cfg_t cfg;
    run_result_t result;
    bit ok;
    cfg = make_cfg(8'h04, ProgMatsPlus, 4'b0001);
    write_config(cfg, 30);

    note("acknowledge never falls");
    u_sys.hang_mode = u_sys.HangNoFall;
    start_run();
    wait_done(run_bound(cfg), ok);
    check(done_rise_edge == req_fall_edge + 31, $sformatf(
          "done_o rose at edge %0d, expected F + TIMEOUT + 1 = %0d",
          done_rise_edge,
          req_fall_edge + 31
          ));
    predict(result);
    check_results(result, 1'b1);
    reg_expect(RegError, ErrAckFall);
    reg_expect(RegIrqStatus, IrqDone | IrqError);
    clear_flags();
    u_sys.release_hang();
    wait_cycles(3);

    note("acknowledge seen low at F + TIMEOUT");
    u_sys.defaults();
    u_sys.fall_latency = 30;
    start_run();
    wait_done(run_bound(cfg), ok);
    check_clean_run(30);

    note("acknowledge seen low at F + TIMEOUT + 1");
    u_sys.fall_latency = 31;
    start_run();
    wait_done(run_bound(cfg), ok);
    check(done_rise_edge == req_fall_edge + 31, "done_o did not rise at F + TIMEOUT + 1");
    predict(result);
    check_results(result, 1'b1);
    reg_expect(RegError, ErrAckFall);
    clear_flags();
    u_sys.defaults();
  endtask

  // A system that drops the acknowledge only after busy_o falls, with slow
  // answers, and the STATUS steps on the way
  static task test_ack_wait_busy();
    run_cfg_t cfg;
    logic [31:0] status;
    longint unsigned t0;
    bit ok;
    cfg = make_cfg(8'h07, ProgMatsPlus, 4'b0001);
    write_config(cfg);
    u_sys.wait_busy = 1'b1;
    u_sys.rise_latency = 40;
    u_sys.fall_latency = 40;
    start_run();

    // Request
    reg_read(RegStatus, status);
    check(status[0] && status[10:8] == 3'(StepRequest), $sformatf(
          "STATUS 0x%08h while waiting for the acknowledge", status));

    // Raw tests of each memory
    t0 = run_start_edge + 1 + 40 + 2;
    for (int m = 0; m < RefNumMems; m++) begin
      wait_cycle(t0 + 50);
      reg_read(RegStatus, status);
      check(status[0] && status[6:4] == 3'(m) && status[10:8] == 3'(StepRaw), $sformatf(
            "STATUS 0x%08h in the raw test of memory %0d", status, m));
      t0 += pass_slots(march_of(cfg), words_of(m), cfg.bg_mask, cfg.pause_cycles) + 6;
    end

    // Release
    while (mem_req_o) @(negedge clk_i);
    reg_read(RegStatus, status);
    check(status[0] && status[10:8] == 3'(StepRelease), $sformatf(
          "STATUS 0x%08h while waiting for the acknowledge to fall", status));
    wait_done(200, ok);
    check(ok, "run did not end");
    check(u_sys.busy_low_edge == req_fall_edge, "busy_o did not fall with mem_req_o");
    check_clean_run(40);
    u_sys.defaults();
  endtask

  // busy_o edges against functional accesses
  static task test_busy_edges();
    run_cfg_t cfg;
    logic [255:0] data;
    logic [255:0] word1;
    logic [255:0] word_e;
    logic [255:0] word_f;
    logic [255:0] word_mid;
    bit taken;
    bit ok;
    longint unsigned r_edge;
    longint unsigned e_edge;
    longint unsigned f_edge;
    longint unsigned slots;
    int unsigned mem0_before;

    cfg = make_cfg(8'h05, ProgMatsPlus, 4'b0010);
    write_config(cfg);
    word1 = random_word(bits_of(1));
    func_write(1, 17, word1);
    u_func0.respect_busy = 1'b0;
    u_func1.respect_busy = 1'b0;
    u_func2.respect_busy = 1'b0;
    u_sys.rise_latency   = 8;
    start_run();
    while (!mem_req_o) @(negedge clk_i);
    r_edge = cycle;
    e_edge = r_edge + 8;
    note($sformatf("R %0d, E expected %0d", r_edge, e_edge));

    // Between R and E every port takes accesses
    func_access(0, 1'b1, 3, 256'h5A5A_A5A5, data, taken);
    check(taken, "write between R and E refused");
    func_access(2, 1'b0, 3, '0, data, taken);
    check(taken, "read between R and E refused");
    mem0_before = log_size(0);

    // In the cycle of E, refused on selected memories and taken on the others
    wait_cycle(e_edge - 1);
    word_e = random_word(bits_of(0));
    fork
      begin
        func_access(0, 1'b1, 7, word_e, data, taken);
        check(!taken, "write in the cycle busy_o rises was taken");
        check(u_func0.access_edge == e_edge, "write not in the cycle of E");
      end
      begin
        func_access(2, 1'b0, 9, '0, data, taken);
        check(!taken && data == 0, "read in the cycle busy_o rises was taken");
      end
      begin
        func_access(1, 1'b0, 17, '0, data, taken);
        check(taken && data == word1, "read of an unselected memory at E refused or wrong");
      end
    join
    check(busy_rise_edge[0] == e_edge && busy_rise_edge[2] == e_edge, "busy_o did not rise at E");

    // In the raw test, refused
    wait_cycle(e_edge + 100);
    word_mid = random_word(bits_of(0));
    func_access(0, 1'b1, 12, word_mid, data, taken);
    check(!taken, "write during the raw test was taken");
    func_access(0, 1'b0, 12, '0, data, taken);
    check(!taken && data == 0, "read during the raw test was taken");

    // In the cycle of F, taken
    slots = pass_slots(march_of(cfg), words_of(0), cfg.bg_mask, cfg.pause_cycles);
    f_edge = e_edge + 2 + slots + 6 +
        pass_slots(march_of(cfg), words_of(2), cfg.bg_mask, cfg.pause_cycles) + 4;
    note($sformatf("F expected %0d", f_edge));
    wait_cycle(f_edge - 1);
    word_f = random_word(bits_of(0));
    fork
      begin
        func_access(0, 1'b1, 9, word_f, data, taken);
        check(taken, "write in the cycle busy_o falls refused");
        check(u_func0.access_edge == f_edge, "write not in the cycle of F");
      end
      begin
        func_access(2, 1'b0, 5, '0, data, taken);
        check(taken, "read in the cycle busy_o falls refused");
        check(data == steer_read(
              slot_word(1, 5, cols_of(2), 1'b0), ref_geom(2), reset_repair(ref_geom(2))), $sformatf(
              "read at F returned 0x%0h", data));
      end
    join
    wait_done(100, ok);
    check(ok, "run did not end");

    // The refused write never reached the macro; the log holds the BIST
    // accesses and the taken functional ones
    for (int unsigned i = 0; i < log_size(0); i++) begin
      access_t entry = log_entry(0, i);
      if (entry.cycle == e_edge + 1) check(1'b0, "refused write reached the macro");
      if (entry.write && entry.data[31:0] == word_mid[31:0]) begin
        check(1'b0, $sformatf(
              "write refused in the raw test reached the macro at edge %0d", entry.cycle));
      end
      if (entry.cycle == f_edge + 1) begin
        check(
            entry.write && entry.addr == 9 && entry.data[Mem0DataBits-1:0] == word_f[31:0] &&
              entry.data[33:32] == 2'b00,
            "write at F reached the macro wrong");
      end
    end
    check(mem0_before == 1, $sformatf(
          "%0d macro accesses of memory 0 before E, expected 1", mem0_before));
    func_read(0, 9, data);
    check(data == word_f, "word written at F lost");
    u_func0.respect_busy = 1'b1;
    u_func1.respect_busy = 1'b1;
    u_func2.respect_busy = 1'b1;
    u_sys.defaults();
  endtask

  // Aborts

  static task test_abort_points();
    run_cfg_t cfg;
    bit ok;
    longint unsigned a_edge;
    longint unsigned e_edge;
    longint unsigned slots;
    int offsets[5] = '{0, 1, 37, 600, 1279};

    // Before R
    note("abort before R");
    cfg = make_cfg(8'h07, ProgMatsPlus, 4'b0001);
    write_config(cfg);
    u_sys.stick_high();
    prepare_run();
    run_start_edge = cycle + 10;
    fork
      reg_write_at(run_start_edge, RegCtrl, CtrlStart);
      reg_write_at(run_start_edge + 4, RegCtrl, CtrlAbort);
    join
    wait_done(100, ok);
    check(done_rise_edge == run_start_edge + 5, $sformatf(
          "abort before R: done_o rose at edge %0d, expected A + 1 = %0d",
          done_rise_edge,
          run_start_edge + 5
          ));
    check(req_rise_count == run_req_rises, "abort before R: mem_req_o rose");
    expect_untested();
    check(done_o && !pass_o, "abort before R: pass_o high");
    reg_expect(RegError, 0);
    clear_flags();
    u_sys.release_hang();
    wait_cycles(3);

    // Between R and E
    note("abort between R and E");
    u_sys.defaults();
    u_sys.rise_latency = 40;
    start_run();
    a_edge = run_start_edge + 12;
    reg_write_at(a_edge, RegCtrl, CtrlAbort);
    wait_done(100, ok);
    check(req_fall_edge == a_edge + 5, $sformatf(
          "abort between R and E: mem_req_o fell at edge %0d, expected A + 5", req_fall_edge));
    check(done_rise_edge == a_edge + 6, "abort between R and E: done_o did not rise at F + 1");
    expect_untested();
    check(done_o && !pass_o, "abort between R and E: pass_o high");
    for (int m = 0; m < RefNumMems; m++) begin
      check(busy_rise_count[m] == run_busy_rises[m], "abort between R and E: busy_o rose");
    end
    clear_flags();
    u_sys.defaults();

    // In the raw tests, at several slots
    slots = 5 * 256;
    foreach (offsets[i]) begin
      note($sformatf("abort at slot %0d of memory 0", offsets[i]));
      start_run();
      wait_for_e(e_edge);
      a_edge = e_edge + 2 + longint'(offsets[i]);
      reg_write_at(a_edge, RegCtrl, CtrlAbort);
      wait_done(100, ok);
      check_abort(a_edge, 0);
    end

    // At the end of the analysis of memory 0: the abort wins
    note("abort at the end of the analysis of memory 0");
    start_run();
    wait_for_e(e_edge);
    a_edge = e_edge + 2 + slots + 4;
    reg_write_at(a_edge, RegCtrl, CtrlAbort);
    wait_done(100, ok);
    check_abort(a_edge, 0);

    // In the raw test of memory 1
    note("abort in the raw test of memory 1");
    start_run();
    wait_for_e(e_edge);
    a_edge = e_edge + 2 + slots + 6 + 3000;
    reg_write_at(a_edge, RegCtrl, CtrlAbort);
    wait_done(100, ok);
    check_abort(a_edge, 1);

    // In a pause
    note("abort in a pause");
    cfg = make_cfg(8'h04, ProgRetention, 4'b0001, 300);
    write_config(cfg);
    start_run();
    wait_for_e(e_edge);
    a_edge = e_edge + 2 + 64 + 100;
    reg_write_at(a_edge, RegCtrl, CtrlAbort);
    wait_done(100, ok);
    check_abort(a_edge, 2);

    // In the release, no effect
    note("abort in the release");
    cfg = make_cfg(8'h04, ProgMatsPlus, 4'b0001);
    write_config(cfg);
    u_sys.fall_latency = 12;
    start_run();
    while (!mem_req_o) @(negedge clk_i);
    while (mem_req_o) @(negedge clk_i);
    reg_write_at(cycle + 4, RegCtrl, CtrlAbort);
    wait_done(100, ok);
    check_clean_run(12);
    u_sys.defaults();

    // While idle, no effect
    note("abort while idle");
    reg_write(RegCtrl, CtrlAbort);
    wait_cycles(4);
    check(done_o && pass_o, "ABORT while idle changed done_o or pass_o");
    reg_expect(RegStatus, StDone | StPass | 32'h20);
    reg_expect(mem_reg(2, MemResult), 32'h11);
    reg_expect(RegError, 0);
  endtask

  // Requests that meet in one cycle

  static task test_meet_start_pair();
    run_cfg_t cfg;
    bit ok;
    longint unsigned s_edge;
    cfg = make_cfg(8'h04, ProgMatsPlus, 4'b0001);
    clean_run(cfg, "run before");
    cfg = make_cfg(8'h04, ProgMarchCm, 4'b0100);
    write_config(cfg);
    prepare_run();
    s_edge = cycle + 10;
    note($sformatf("START and start_i both at edge %0d", s_edge));
    fork
      reg_write_at(s_edge, RegCtrl, CtrlStart);
      begin
        wait_cycle(s_edge - 2);
        @(posedge clk_i);
        #200ps;
        start_i = 1'b1;
      end
    join
    run_start_edge = s_edge;
    wait_done(run_bound(cfg), ok);
    check(ok, "run did not end");
    check(done_fall_edge == s_edge, $sformatf(
          "done_o fell at edge %0d, expected %0d", done_fall_edge, s_edge));
    check_clean_run(1, ErrStartBusy);
    start_i = 1'b0;
  endtask

  static task test_meet_start_abort();
    run_cfg_t cfg;
    bit ok;
    cfg = make_cfg(8'h05, ProgMatsPlus, 4'b0001);
    write_config(cfg);
    prepare_run();
    note("START and ABORT in one write while idle");
    reg_write(RegCtrl, CtrlStart | CtrlAbort);
    run_start_edge = apb_setup_edge;
    wait_done(run_bound(cfg), ok);
    check(ok, "run did not end");
    check_clean_run();
  endtask

  static task test_meet_abort_ack();
    run_cfg_t cfg;
    bit ok;
    longint unsigned e_edge;
    longint unsigned a_edge;
    cfg = make_cfg(8'h07, ProgMatsPlus, 4'b0001);
    write_config(cfg);
    start_run();
    wait_for_e(e_edge);
    a_edge = e_edge + 200;
    note($sformatf("APB ABORT and mem_ack_i low both at edge %0d", a_edge));
    u_sys.withdraw_edge = a_edge;
    reg_write_at(a_edge, RegCtrl, CtrlAbort);
    wait_done(100, ok);
    check(u_sys.ack_low_edge == a_edge, "acknowledge not withdrawn at the abort edge");
    check_abort(a_edge, 0, ErrAckDrop);
    u_sys.defaults();
  endtask

  static task test_meet_start_done();
    run_cfg_t cfg;
    bit ok;
    longint unsigned f_edge;
    int unsigned rises;
    cfg = make_cfg(8'h04, ProgMatsPlus, 4'b0001);
    write_config(cfg);
    u_sys.fall_latency = 3;
    start_run();
    while (!mem_req_o) @(negedge clk_i);
    while (mem_req_o) @(negedge clk_i);
    f_edge = cycle;
    note($sformatf("start_i seen at G = %0d", f_edge + 3));
    @(posedge clk_i);
    @(posedge clk_i);
    #200ps;
    start_i = 1'b1;
    wait_cycles(2);
    rises = req_rise_count;
    check(done_rise_edge == f_edge + 3, "done_o did not rise at F + 3");
    check_clean_run(3, ErrStartBusy);
    wait_cycles(20);
    check(req_rise_count == rises && done_o, "start_i seen at the done edge started a run");
    start_i = 1'b0;
    clear_flags();
    u_sys.defaults();
  endtask

  static task test_meet_keyon_write();
    bit ok;
    longint unsigned s_edge;
    kl_mbist_repair_t rep;

    // Configuration write
    prepare_run();
    s_edge = cycle + 6;
    note($sformatf("MEM_SELECT written at the start edge %0d of a key-on run", s_edge));
    fork
      begin
        wait_cycle(s_edge - 3);
        start_keyon(1'b0);
      end
      reg_write_at(s_edge, RegMemSelect, 32'h01);
    join
    check(run_start_edge == s_edge, "key-on run start not where planned");
    wait_done(run_bound(key_on_cfg()), ok);
    check(ok, "key-on run did not end");
    check_clean_run();
    reg_expect(RegMemSelect, 32'h01);

    // Repair write
    prepare_run();
    s_edge = cycle + 6;
    note($sformatf("REP_ROW0 of memory 0 written at the start edge %0d of a key-on run", s_edge));
    fork
      begin
        wait_cycle(s_edge - 3);
        start_keyon(1'b0);
      end
      reg_write_at(s_edge, mem_reg(0, MemRepRow0), 32'h8000_0021);
    join
    wait_done(run_bound(key_on_cfg()), ok);
    check(ok, "key-on run did not end");
    check_clean_run();
    get_repair(0, rep);
    check(rep.rows[0].valid && rep.rows[0].addr == 16'h21, "repair write at the start edge lost");
    por_pulse(2);
  endtask

  // Resets in mid-run

  static task test_reset_rst_run();
    run_cfg_t cfg;
    int unsigned kept;
    logic [255:0] data;
    logic [255:0] word;
    bit taken;
    longint unsigned e_edge;
    longint unsigned k;
    int mismatches;

    reg_write(mem_reg(0, MemRepRow0), 32'h8000_0012);
    cfg = make_cfg(8'h03, ProgMarchCm, 4'b0011);
    write_config(cfg);
    reg_write(RegIrqEnable, 32'h3);
    start_run();
    wait_for_e(e_edge);

    // Memory 2 is not selected and takes random traffic during the run
    u_func2.random_traffic(600);
    note($sformatf(
         "memory 2 took %0d writes and %0d reads during the run",
         u_func2.write_count,
         u_func2.read_count
         ));
    wait_cycle(e_edge + 2 + 2 * 10 * 256 + 6 + 3000);

    note("rst_ni in the raw test of memory 1");
    k = cycle;
    rst_ni = 1'b0;
    #100ps;
    check(!mem_req_o && !done_o && !pass_o && !irq_o, "outputs not low at once in rst_ni");
    check(busy_now == '0, "busy_o not low at once in rst_ni");
    check(!pready, "pready_o high in rst_ni");

    // No macro access of the run after the reset
    wait_cycles(2);
    for (int unsigned i = 0; i < log_size(1); i++) begin
      access_t entry = log_entry(1, i);
      check(entry.cycle <= k, $sformatf(
            "memory 1 accessed at edge %0d, after rst_ni at cycle %0d", entry.cycle, k));
      if (entry.cycle > k) break;
    end

    // The functional port of the memory under test works through the reset
    word = random_word(bits_of(1));
    func_access(1, 1'b1, 11, word, data, taken);
    check(taken, "functional write refused in rst_ni");
    func_access(1, 1'b0, 11, '0, data, taken);
    check(taken && data == word, "functional read in rst_ni refused or wrong");
    rst_ni = 1'b1;
    wait_cycles(3);

    // Registers back at reset, repairs kept
    note("registers after rst_ni");
    expect_untested();
    reg_expect(RegStatus, 0);
    reg_expect(RegFailCount, 0);
    reg_expect(RegMemSelect, 32'hFF);
    reg_expect(RegMode, 32'h331);
    reg_expect(RegIrqEnable, 0);
    reg_expect(RegIrqStatus, 0);
    reg_expect(mem_reg(0, MemRepRow0), 32'h8000_0012);
    reg_expect(mem_reg(0, MemRepCols), reset_cols_value(0));
    check(!done_o && !pass_o, "done_o or pass_o high after rst_ni");
    u_func2.check_shadow(kept);
    check(kept == 0 && u_func2.error_count == 0, "memory 2 lost words in the run or the reset");
    func_sweep_check(1, mismatches);
    func_sweep_check(0, mismatches);

    // A new run
    cfg = make_cfg(8'h02, ProgMatsPlus, 4'b0001);
    clean_run(cfg, "run after rst_ni");
    por_pulse(2);
  endtask

  static task test_reset_por_run();
    run_cfg_t cfg;
    logic [255:0] data;
    logic [255:0] word;
    logic [255:0] other;
    bit taken;
    longint unsigned e_edge;
    longint unsigned k;
    int mismatches;

    word = random_word(bits_of(2));
    func_write(2, 5, word);
    reg_write(mem_reg(0, MemRepRow0), 32'h8000_0012);
    reg_write(mem_reg(2, MemRepCols), 32'h0009_0004);
    cfg = make_cfg(8'h03, ProgMarchCm, 4'b0011);
    write_config(cfg);
    start_run();
    wait_for_e(e_edge);
    wait_cycle(e_edge + 2 + 1000);

    note("por_ni in the raw test of memory 0");
    k = cycle;
    por_ni = 1'b0;
    #100ps;
    check(!mem_req_o && !done_o && !pass_o, "outputs not low at once in por_ni");
    check(busy_now == '1, "busy_o not high at once in por_ni");
    u_func2.respect_busy = 1'b0;
    other = random_word(bits_of(2));
    func_access(2, 1'b1, 5, other, data, taken);
    check(!taken, "functional write taken in por_ni");
    func_access(2, 1'b0, 5, '0, data, taken);
    check(!taken && data == 0, "functional read taken in por_ni");
    wait_cycles(2);

    // Release between edges; busy_o stays high for two edges
    por_ni = 1'b1;
    @(posedge clk_i);
    #1ns;
    check(busy_now == '1, "busy_o low one edge after the por_ni release");
    @(posedge clk_i);
    #1ns;
    check(busy_now == '0, "busy_o high two edges after the por_ni release");
    u_func2.respect_busy = 1'b1;
    wait_cycles(2);
    for (int unsigned i = 0; i < log_size(0); i++) begin
      access_t entry = log_entry(0, i);
      check(entry.cycle <= k, $sformatf(
            "memory 0 accessed at edge %0d, after por_ni at cycle %0d", entry.cycle, k));
      if (entry.cycle > k) break;
    end

    note("registers after por_ni");
    expect_untested();
    reg_expect(RegStatus, 0);
    for (int m = 0; m < RefNumMems; m++) begin
      reg_expect(mem_reg(m, MemRepRow0), 0);
      reg_expect(mem_reg(m, MemRepRow1), 0);
      reg_expect(mem_reg(m, MemRepCols), reset_cols_value(m));
    end

    // The refused write left the word, read through the reset repair again
    func_read(2, 5, data);
    check(data == word, "word of memory 2 changed by a write refused in por_ni");
    func_sweep_check(0, mismatches);
    cfg = make_cfg(8'h01, ProgMatsPlus, 4'b0001);
    clean_run(cfg, "run after por_ni");
  endtask

  // The first APB and functional accesses after each reset
  static task test_reset_first_access();
    logic [255:0] data;
    logic [255:0] word;
    logic [255:0] early;
    bit taken;
    longint unsigned k;

    // rst_ni alone: functional access in the first cycle, APB in the third
    note("first accesses after rst_ni");
    @(negedge clk_i);
    rst_ni = 1'b0;
    wait_cycles(4);
    rst_ni = 1'b1;
    k = cycle;
    word = random_word(bits_of(0));
    fork
      begin
        func_access(0, 1'b1, 40, word, data, taken);
        check(taken && u_func0.access_edge == k + 1, "functional write after rst_ni refused");
      end
      begin
        wait_cycle(k + 1);
        reg_write_at(k + 4, RegPauseCycles, 32'd77);
      end
    join
    reg_expect(RegPauseCycles, 32'd77);
    func_read(0, 40, data);
    check(data == word, "functional write after rst_ni lost");

    // por_ni: busy_o low from the second edge, APB from the third
    note("first accesses after por_ni");
    u_func0.respect_busy = 1'b0;
    @(negedge clk_i);
    por_ni = 1'b0;
    wait_cycles(4);
    por_ni = 1'b1;
    k = cycle;
    early = random_word(bits_of(0));
    word = random_word(bits_of(0));
    fork
      begin
        func_access(0, 1'b1, 41, early, data, taken);
        check(!taken && u_func0.access_edge == k + 1,
              "functional write one edge after por_ni taken");
        func_access(0, 1'b1, 41, word, data, taken);
        check(taken && u_func0.access_edge == k + 2,
              "functional write in the first cycle with busy_o low refused");
      end
      begin
        wait_cycle(k + 1);
        reg_write_at(k + 4, RegPauseCycles, 32'd99);
      end
    join
    u_func0.respect_busy = 1'b1;
    reg_expect(RegPauseCycles, 32'd99);
    func_read(0, 41, data);
    check(data == word, "functional write after por_ni lost");
  endtask

  // test_en_i passes the reset pins straight to the flops
  static task test_test_enable();
    run_cfg_t cfg;
    @(negedge clk_i);
    test_en_i = 1'b1;
    wait_cycles(2);
    note("por_ni with test_en_i high");
    por_ni = 1'b0;
    #100ps;
    check(busy_now == '1, "busy_o not high at once in por_ni");
    wait_cycles(3);
    #300ps;
    por_ni = 1'b1;
    #100ps;
    check(busy_now == '0, "busy_o did not fall with the por_ni release under test_en_i");
    wait_cycles(2);
    check(busy_now == '0, "busy_o high after the por_ni release under test_en_i");

    // Back to functional use
    test_en_i = 1'b0;
    power_on();
    cfg = make_cfg(8'h04, ProgMatsPlus, 4'b0001);
    clean_run(cfg, "run after test_en_i");
  endtask

  // Dispatch

  static task run_ctrl_test(input string name, output bit found);
    found   = 1'b1;
    run_cfg = key_on_cfg();
    case (name)
      "builtin_mats_plus": test_builtin(ProgMatsPlus);
      "builtin_march_cm": test_builtin(ProgMarchCm);
      "builtin_march_ss": test_builtin(ProgMarchSs);
      "builtin_retention": test_builtin(ProgRetention);
      "backgrounds": test_backgrounds();
      "keyon_start": test_keyon_start();
      "user_programs": test_user_programs();
      "user_fails": test_user_fails();
      "registers": test_registers();
      "register_errors": test_register_errors();
      "busy_writes": test_busy_writes();
      "interrupts": test_interrupts();
      "illegal_config": test_illegal_config();
      "start_busy": test_start_busy();
      "ack_rise_timeout": test_ack_rise_timeout();
      "ack_drop": test_ack_drop();
      "ack_fall_timeout": test_ack_fall_timeout();
      "ack_wait_busy": test_ack_wait_busy();
      "busy_edges": test_busy_edges();
      "abort_points": test_abort_points();
      "meet_start_pair": test_meet_start_pair();
      "meet_start_abort": test_meet_start_abort();
      "meet_abort_ack": test_meet_abort_ack();
      "meet_start_done": test_meet_start_done();
      "meet_keyon_write": test_meet_keyon_write();
      "reset_rst_run": test_reset_rst_run();
      "reset_por_run": test_reset_por_run();
      "reset_first_access": test_reset_first_access();
      "test_enable": test_test_enable();
      default: found = 1'b0;
    endcase
  endtask

endclass

task automatic run_ctrl_test(input string name, output bit found);
  ctrl_tests::run_ctrl_test(name, found);
endtask
