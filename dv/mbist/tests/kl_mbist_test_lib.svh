// Memory BIST test steps

// STATUS fields
localparam logic [31:0] StBusy = 32'h1;
localparam logic [31:0] StDone = 32'h2;
localparam logic [31:0] StPass = 32'h4;
localparam int unsigned StepIdle = 0;
localparam int unsigned StepRequest = 1;
localparam int unsigned StepRaw = 2;
localparam int unsigned StepAnalysis = 3;
localparam int unsigned StepLoad = 4;
localparam int unsigned StepVerify = 5;
localparam int unsigned StepRelease = 6;

// CTRL, IRQ and ERROR bits
localparam logic [31:0] CtrlStart = 32'h1;
localparam logic [31:0] CtrlAbort = 32'h2;
localparam logic [31:0] IrqDone = 32'h1;
localparam logic [31:0] IrqError = 32'h2;
localparam logic [31:0] ErrConfig = 32'h1;
localparam logic [31:0] ErrStartBusy = 32'h2;
localparam logic [31:0] ErrAckRise = 32'h4;
localparam logic [31:0] ErrAckDrop = 32'h8;
localparam logic [31:0] ErrAckFall = 32'h10;

// Register fields that hold state
localparam logic [31:0] ModeMask = 32'h0000_07F7;
localparam logic [31:0] ProgMask = 32'h003F_FFFF;

// Settings of the run under way, for the checks after it
run_cfg_t run_cfg;
int unsigned run_timeout = 1024;
longint unsigned run_start_edge = 0;
int unsigned run_busy_rises[RefNumMems];
int unsigned run_req_rises = 0;
bit run_done_before = 1'b0;
bit run_ack_low_before = 1'b0;
run_state_t run_before;

// Geometry of the reference configuration

function automatic int unsigned words_of(input int m);
  return geom_words(m);
endfunction

function automatic int unsigned cols_of(input int m);
  return geom_cols(m);
endfunction

function automatic int unsigned bits_of(input int m);
  return geom_data_bits(m);
endfunction

function automatic logic [11:0] mem_reg(input int m, input logic [4:0] offset);
  return RegMemBase + 12'(MemStride * m) + 12'(offset);
endfunction

function automatic logic [31:0] geometry_value(input int m);
  logic [31:0] value = '0;
  value[15:0]  = 16'(words_of(m) - 1);
  value[24:16] = 9'(cols_of(m) - 1);
  value[27:26] = 2'(geom_rows(m));
  value[29:28] = 2'(geom_ios(m));
  return value;
endfunction

// REP_COLS after por_ni: the spare IOs removed
function automatic logic [31:0] reset_cols_value(input int m);
  return cols_value(reset_repair(ref_geom(m)));
endfunction

function automatic logic [31:0] mode_word(input int unsigned prog, input logic [3:0] bg_mask,
                                          input bit repair, input bit verify, input bit early_stop);
  logic [31:0] word = '0;
  word[2:0] = 3'(prog);
  word[7:4] = bg_mask;
  word[8]   = repair;
  word[9]   = verify;
  word[10]  = early_stop;
  return word;
endfunction

// Waiting

// Return at the falling edge in cycle k, or at once when it has passed
task automatic wait_cycle(input longint unsigned k);
  while (cycle < k) @(negedge clk_i);
endtask

task automatic wait_cycles(input int unsigned count);
  repeat (count) @(negedge clk_i);
endtask

// Resets

// Registers

// Configuration and runs

function automatic kl_mbist_repair_t repair_of(input logic [31:0] row0, input logic [31:0] row1,
                                               input logic [31:0] cols);
  kl_mbist_repair_t value = '0;
  value.rows[0].valid = row0[31];
  value.rows[0].addr = row0[15:0];
  value.rows[1].valid = row1[31];
  value.rows[1].addr = row1[15:0];
  value.cols[0] = cols[8:0];
  value.cols[1] = cols[24:16];
  return value;
endfunction

// Legality of a repair register write, one register at a time
function automatic bit row_legal(input int m, input kl_mbist_row_t row);
  return int'(row.addr) < words_of(m);
endfunction

function automatic bit cols_legal(input int m, input kl_mbist_repair_t rep);
  int unsigned last = cols_of(m) - 1;
  case (geom_ios(
      m
  ))
    2: return rep.cols[0] < rep.cols[1] && int'(rep.cols[1]) <= last;
    1: return int'(rep.cols[0]) <= last;
    default: return 1'b1;
  endcase
endfunction

// Functional ports

// Expected accesses of a pass

// Word that an operation with data d writes or expects in the first width columns
function automatic logic [255:0] slot_word(input int unsigned bg, input int unsigned addr,
                                           input int unsigned width, input bit data);
  logic [255:0] odd = {128{2'b10}};
  logic [255:0] word;
  case (bg)
    0: word = '0;
    1: word = addr[0] ? ~odd : odd;
    2: word = addr[0] ? '1 : '0;
    default: word = odd;
  endcase
  if (data) word = ~word;
  return word & width_mask(width);
endfunction

// Program of the configuration, as the model reads it
function automatic program_t march_of(input run_cfg_t cfg);
  return program_of(cfg.prog, cfg.user_program, cfg.prog_length);
endfunction

// Default run configuration with other settings, and the register values
function automatic run_cfg_t make_cfg(input logic [7:0] mem_select, input int unsigned prog,
                                      input logic [3:0] bg_mask,
                                      input longint unsigned pause_cycles = 4096);
  run_cfg_t cfg = key_on_cfg();
  cfg.mem_select = mem_select;
  cfg.prog = prog;
  cfg.bg_mask = bg_mask;
  cfg.pause_cycles = pause_cycles;
  return cfg;
endfunction

// Cycles a clean run takes from its start, with margin
function automatic longint unsigned run_bound(input run_cfg_t cfg);
  longint unsigned total = 200;
  program_t march = march_of(cfg);
  for (int m = 0; m < RefNumMems; m++) begin
    if (cfg.mem_select[m]) begin
      total += 2 * pass_slots(march, words_of(m), cfg.bg_mask, cfg.pause_cycles) + 32;
    end
  end
  return total + 2 * longint'(run_timeout);
endfunction

// Steps shared by every test
// Keep the steps in a class, because the simulator inlines a module task at
// every call, which made one test process tens of megabytes of C++. Class
// methods are built once. The tasks after the class keep the plain names.
class mbist_steps;

  // Put every model back to its default behaviour
  static task tb_defaults();
    u_sys.defaults();
    u_apb.idle_max = 2;
    u_apb.register_wait_limit = 0;
    u_apb.table_wait_limit = RepairWriteWaits;
    u_apb.slow_windows = 3;
    u_apb.slow_low[0] = mem_reg(0, MemRepRow0);
    u_apb.slow_high[0] = mem_reg(0, MemRepCols) + 12'd3;
    u_apb.slow_low[1] = mem_reg(1, MemRepRow0);
    u_apb.slow_high[1] = mem_reg(1, MemRepCols) + 12'd3;
    u_apb.slow_low[2] = mem_reg(2, MemRepRow0);
    u_apb.slow_high[2] = mem_reg(2, MemRepCols) + 12'd3;
    u_func0.name = "func0";
    u_func1.name = "func1";
    u_func2.name = "func2";
    u_func0.respect_busy = 1'b1;
    u_func1.respect_busy = 1'b1;
    u_func2.respect_busy = 1'b1;
    run_timeout = 1024;
  endtask

  static task power_on();
    tb_defaults();
    for (int m = 0; m < RefNumMems; m++) begin
      log_on(m, 1'b1);
    end

    // Start out of reset for three edges
    // The reset synchronizers must pass a high level first, otherwise their
    // outputs start low and the flops behind them never see a falling edge.
    rst_ni = 1'b1;
    por_ni = 1'b1;
    repeat (3) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b0;
    por_ni = 1'b0;
    repeat (8) @(negedge clk_i);
    rst_ni = 1'b1;
    por_ni = 1'b1;
    repeat (4) @(negedge clk_i);
    check(cycle_now() == cycle, $sformatf(
          "macro edge count %0d differs from the testbench cycle %0d", cycle_now(), cycle));
    note("power-on reset done");
  endtask

  // Pulse a reset pin from a falling edge, and return in the third cycle after
  // the release, when the first APB access may start
  static task por_pulse(input int cycles);
    @(negedge clk_i);
    por_ni = 1'b0;
    repeat (cycles) @(negedge clk_i);
    por_ni = 1'b1;
    repeat (3) @(posedge clk_i);
    #1ns;
  endtask

  static task rst_pulse(input int cycles);
    @(negedge clk_i);
    rst_ni = 1'b0;
    repeat (cycles) @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (3) @(posedge clk_i);
    #1ns;
  endtask

  static task reg_write(input logic [11:0] addr, input logic [31:0] data,
                        input bit expect_error = 0);
    logic slverr;
    u_apb.write(addr, data, slverr);
    check(slverr === expect_error, $sformatf(
          "write 0x%03h = 0x%08h: pslverr %0d, expected %0d", addr, data, slverr, expect_error));
  endtask

  static task reg_read(input logic [11:0] addr, output logic [31:0] data);
    logic slverr;
    u_apb.read(addr, data, slverr);
    check(slverr === 1'b0, $sformatf("read 0x%03h: pslverr", addr));
  endtask

  static task reg_expect(input logic [11:0] addr, input logic [31:0] expected,
                         input logic [31:0] mask = '1);
    logic [31:0] data;
    reg_read(addr, data);
    check((data & mask) === (expected & mask), $sformatf(
          "read 0x%03h: 0x%08h, expected 0x%08h mask 0x%08h", addr, data, expected, mask));
  endtask

  // Write with the setup phase ending exactly at edge k, called before cycle k - 1
  static task reg_write_at(input longint unsigned k, input logic [11:0] addr,
                           input logic [31:0] data, input bit expect_error = 0);
    int unsigned idle;
    check(cycle + 2 <= k, $sformatf("write at edge %0d asked for too late", k));
    wait_cycle(k - 2);
    idle = u_apb.idle_max;
    u_apb.idle_max = 0;
    reg_write(addr, data, expect_error);
    u_apb.idle_max = idle;
    check(apb_setup_edge == k, $sformatf(
          "write 0x%03h ended its setup phase at edge %0d, wanted %0d", addr, apb_setup_edge, k));
  endtask

  static task configure(input logic [7:0] mem_select, input kl_mbist_prog_e prog,
                        input logic [3:0] bg_mask, input bit repair, input bit verify,
                        input bit early_stop = 0);
    reg_write(RegMemSelect, 32'(mem_select));
    reg_write(RegMode, mode_word(prog, bg_mask, repair, verify, early_stop));
    run_cfg.mem_select = mem_select;
    run_cfg.prog = prog;
    run_cfg.bg_mask = bg_mask;
    run_cfg.repair_en = repair;
    run_cfg.verify_en = verify;
    run_cfg.early_stop = early_stop;
  endtask

  // Write every register of a configuration
  static task write_config(input run_cfg_t cfg, input int unsigned timeout = 1024);
    reg_write(RegMemSelect, 32'(cfg.mem_select));
    reg_write(RegMode, mode_word(cfg.prog, cfg.bg_mask, cfg.repair_en, cfg.verify_en, cfg.early_stop
              ));
    reg_write(RegPauseCycles, 32'(cfg.pause_cycles));
    reg_write(RegTimeout, 32'(timeout));
    reg_write(RegProgLength, 32'(cfg.prog_length));
    reg_write(RegFailIndex, 32'(cfg.fail_index));
    if (cfg.prog == ProgUser) begin
      for (int k = 0; k < MaxElements; k++) begin
        reg_write(RegProgBase + 12'(4 * k), cfg.user_program[k]);
      end
    end
    run_cfg = cfg;
    run_timeout = timeout;
  endtask

  // Remember the macros and repairs before a run, and clear the logs
  static task prepare_run();
    repair_t repairs[RefNumMems];
    kl_mbist_repair_t rep;
    for (int m = 0; m < RefNumMems; m++) begin
      get_repair(m, rep);
      repairs[m] = repair_from_reg(rep);
    end
    @(negedge clk_i);
    state_from_live(run_before, repairs);
    for (int m = 0; m < RefNumMems; m++) begin
      clear_log(m);
      run_busy_rises[m] = busy_rise_count[m];
    end
    run_req_rises = req_rise_count;
    run_done_before = done_o;
    run_ack_low_before = !mem_ack_i;
    u_sys.clear_stats();
  endtask

  static task start_run();
    prepare_run();
    reg_write(RegCtrl, CtrlStart);
    run_start_edge = apb_setup_edge;
    note($sformatf("START at edge %0d", run_start_edge));
  endtask

  // Pulse start_i for a key-on run; it starts at the second edge after the rise
  static task start_keyon(input bit prepare = 1'b1);
    if (prepare) prepare_run();
    @(posedge clk_i);
    #200ps;
    start_i = 1'b1;
    run_start_edge = cycle + 2;
    run_cfg = key_on_cfg();
    run_timeout = 1024;
    repeat (3) @(posedge clk_i);
    #200ps;
    start_i = 1'b0;
    note($sformatf("start_i run from edge %0d", run_start_edge));
  endtask

  static task wait_done(input longint unsigned max_cycles, output bit ok);
    longint unsigned limit = cycle + max_cycles;
    @(negedge clk_i);
    while (!done_o && cycle < limit) @(negedge clk_i);
    ok = done_o;
    if (ok) note($sformatf("done at edge %0d, pass %0d", done_rise_edge, pass_o));
    else note($sformatf("no done within %0d cycles", max_cycles));
  endtask

  // Run and wait, failing the test when the run does not end
  static task run_and_wait(input longint unsigned max_cycles);
    bit ok;
    start_run();
    wait_done(max_cycles, ok);
    check(ok, "run did not end");
  endtask

  static task get_result(input int m, output kl_mbist_status_e status,
                         output kl_mbist_verdict_e verdict, output int rows_used,
                         output int ios_used);
    logic [31:0] data;
    reg_read(mem_reg(m, MemResult), data);
    status = kl_mbist_status_e'(data[2:0]);
    verdict = kl_mbist_verdict_e'(data[5:4]);
    rows_used = int'(data[9:8]);
    ios_used = int'(data[13:12]);
  endtask

  static task get_solution(input int m, output kl_mbist_repair_t sol);
    logic [31:0] row0, row1, cols;
    reg_read(mem_reg(m, MemSolRow0), row0);
    reg_read(mem_reg(m, MemSolRow1), row1);
    reg_read(mem_reg(m, MemSolCols), cols);
    sol = repair_of(row0, row1, cols);
  endtask

  static task get_repair(input int m, output kl_mbist_repair_t rep);
    logic [31:0] row0, row1, cols;
    reg_read(mem_reg(m, MemRepRow0), row0);
    reg_read(mem_reg(m, MemRepRow1), row1);
    reg_read(mem_reg(m, MemRepCols), cols);
    rep = repair_of(row0, row1, cols);
  endtask

  // Write the fields that memory m has; with expect_error, each write expects
  // the error that its own value calls for, and one of them must be illegal
  static task set_repair(input int m, input kl_mbist_repair_t rep, input bit expect_error = 0);
    logic [31:0] row[MaxSpareRows];
    logic [31:0] cols;
    bit illegal = 1'b0;
    for (int r = 0; r < MaxSpareRows; r++) begin
      row[r] = {rep.rows[r].valid, 15'd0, rep.rows[r].addr};
    end
    cols = {7'd0, rep.cols[1], 7'd0, rep.cols[0]};
    for (int r = 0; r < int'(geom_rows(m)); r++) begin
      bit legal = row_legal(m, rep.rows[r]);
      illegal |= !legal;
      reg_write(mem_reg(m, r == 0 ? MemRepRow0 : MemRepRow1), row[r], expect_error && !legal);
    end
    if (geom_ios(m) > 0) begin
      bit legal = cols_legal(m, rep);
      illegal |= !legal;
      reg_write(mem_reg(m, MemRepCols), cols, expect_error && !legal);
    end
    if (expect_error) begin
      check(illegal, $sformatf(
            "set_repair of memory %0d expected an error, but the value is legal", m));
    end
  endtask

  static task func_access(input int m, input bit write, input int addr, input logic [255:0] wdata,
                          output logic [255:0] rdata, output bit taken);
    rdata = '0;
    case (m)
      0: begin
        logic [Mem0DataBits-1:0] data;
        u_func0.access(write, 8'(addr), Mem0DataBits'(wdata), data, taken);
        rdata = 256'(data);
      end
      1: begin
        logic [Mem1DataBits-1:0] data;
        u_func1.access(write, 11'(addr), Mem1DataBits'(wdata), data, taken);
        rdata = 256'(data);
      end
      default: begin
        logic [Mem2DataBits-1:0] data;
        u_func2.access(write, 6'(addr), Mem2DataBits'(wdata), data, taken);
        rdata = 256'(data);
      end
    endcase
  endtask

  static task func_write(input int m, input int addr, input logic [255:0] data);
    logic [255:0] unused;
    bit taken;
    func_access(m, 1'b1, addr, data, unused, taken);
    check(taken, $sformatf("functional write of memory %0d word %0d refused", m, addr));
  endtask

  static task func_read(input int m, input int addr, output logic [255:0] data);
    bit taken;
    func_access(m, 1'b0, addr, '0, data, taken);
    check(taken, $sformatf("functional read of memory %0d word %0d refused", m, addr));
  endtask

  // Write every word with random data through the functional port, then read
  // every word back
  static task func_sweep_check(input int m, output int mismatches);
    logic [255:0] written[];
    logic [255:0] data;
    int unsigned words = words_of(m);
    mismatches = 0;
    written = new[words];
    for (int a = 0; a < int'(words); a++) begin
      written[a] = random_word(bits_of(m));
      func_write(m, a, written[a]);
    end
    for (int a = 0; a < int'(words); a++) begin
      func_read(m, a, data);
      if (data !== written[a]) begin
        if (mismatches < 4) begin
          check(1'b0, $sformatf(
                "memory %0d word %0d reads 0x%0h, written 0x%0h", m, a, data, written[a]));
        end
        mismatches++;
      end
    end
    check(mismatches == 0, $sformatf("memory %0d: %0d functional mismatches", m, mismatches));
    note($sformatf("functional sweep of memory %0d: %0d words, %0d mismatches", m, words, mismatches
         ));
  endtask

  // Walk the access log of memory m through one raw pass with slot 0 in cycle
  // t0. Each access of slot k must be taken at edge t0 + k + 1 with the
  // address, direction and data of the background definition. Read data is
  // compared only on a clean macro.
  static function void check_pass_log(input int m, input program_t march, input logic [3:0] bg_mask,
                                      input longint unsigned pause, input longint unsigned t0,
                                      input bit check_reads, ref int unsigned index,
                                      output longint unsigned slots);
    int unsigned words = words_of(m);
    int unsigned width = cols_of(m);
    int unsigned errors = 0;
    longint unsigned slot = 0;
    access_t entry;
    for (int unsigned bg = 0; bg < NumBackgrounds; bg++) begin
      if (!bg_mask[bg]) continue;
      foreach (march.elems[e]) begin
        if (march.elems[e].pause) begin
          slot += pause;
          continue;
        end
        for (int unsigned step = 0; step < words; step++) begin
          int unsigned addr = march.elems[e].down ? words - 1 - step : step;
          for (int unsigned op = 0; op < march.elems[e].count; op++) begin
            bit write = march.elems[e].write[op];
            logic [255:0] expected = slot_word(bg, addr, width, march.elems[e].data[op]);
            if (errors < 5) begin
              if (index >= log_size(m)) begin
                check(1'b0, $sformatf(
                      "memory %0d: no access for slot %0d (bg %0d element %0d addr %0d op %0d)",
                      m,
                      slot,
                      bg,
                      e,
                      addr,
                      op
                      ));
                errors = 5;
              end else begin
                entry = log_entry(m, index);
                if (entry.cycle != t0 + slot + 1 || entry.write != write || entry.addr != addr ||
                    ((write || check_reads) && entry.data != expected)) begin
                  check(1'b0, $sformatf(
                        {
                          "memory %0d slot %0d: access at edge %0d %s addr %0d data 0x%0h, ",
                          "expected edge %0d %s addr %0d data 0x%0h"
                        },
                        m,
                        slot,
                        entry.cycle,
                        entry.write ? "write" : "read",
                        entry.addr,
                        entry.data,
                        t0 + slot + 1,
                        write ? "write" : "read",
                        addr,
                        expected
                        ));
                  errors++;
                end
              end
            end
            index++;
            slot++;
          end
        end
      end
    end
    slots = slot;
  endfunction

  // Check the accesses and edges of a run that saw no fail, and return F
  static function longint unsigned check_clean_timing(input run_cfg_t cfg,
                                                      input int unsigned fall_latency);
    program_t march = march_of(cfg);
    longint unsigned e_edge = u_sys.ack_high_edge;
    longint unsigned t0 = e_edge + 2;
    longint unsigned last_t0 = 0;
    longint unsigned slots = 0;
    longint unsigned f_edge;
    longint unsigned total_slots = 0;
    int unsigned passes = 0;
    bit any = 1'b0;
    if (run_done_before) begin
      check(done_fall_edge == run_start_edge, $sformatf(
            "done_o fell at edge %0d, expected S = %0d", done_fall_edge, run_start_edge));
    end
    if (run_ack_low_before) begin
      check(req_rise_edge == run_start_edge + 1, $sformatf(
            "mem_req_o rose at edge %0d, expected S + 1 = %0d", req_rise_edge, run_start_edge + 1));
    end
    for (int m = 0; m < RefNumMems; m++) begin
      int unsigned index = 0;
      if (!cfg.mem_select[m]) begin
        check(log_size(m) == 0, $sformatf(
              "memory %0d not selected, but accessed %0d times", m, log_size(m)));
        check(busy_rise_count[m] == run_busy_rises[m], $sformatf(
              "memory %0d not selected, but busy_o rose", m));
        continue;
      end
      if (any) t0 = last_t0 + slots + 6;
      check_pass_log(m, march, cfg.bg_mask, cfg.pause_cycles, t0, 1'b1, index, slots);
      check(index == log_size(m), $sformatf(
            "memory %0d: %0d accesses, expected %0d", m, log_size(m), index));
      check(busy_rise_edge[m] == e_edge, $sformatf(
            "memory %0d: busy_o rose at edge %0d, expected E = %0d", m, busy_rise_edge[m], e_edge));
      note($sformatf("memory %0d: slot 0 at E + %0d, %0d slots", m, t0 - e_edge, slots));
      total_slots += slots;
      passes++;
      last_t0 = t0;
      any = 1'b1;
    end
    f_edge = last_t0 + slots + 4;
    check(req_fall_edge == f_edge, $sformatf(
          "mem_req_o fell at edge %0d, expected F = %0d (last t0 %0d, %0d slots)",
          req_fall_edge,
          f_edge,
          last_t0,
          slots
          ));
    for (int m = 0; m < RefNumMems; m++) begin
      if (cfg.mem_select[m]) begin
        check(busy_fall_edge[m] == f_edge, $sformatf(
              "memory %0d: busy_o fell at edge %0d, expected F = %0d", m, busy_fall_edge[m], f_edge
              ));
      end
    end
    check(done_rise_edge == f_edge + fall_latency, $sformatf(
          "done_o rose at edge %0d, expected G = %0d", done_rise_edge, f_edge + fall_latency));
    note($sformatf("run E %0d, F %0d, G %0d", e_edge, f_edge, done_rise_edge));
    $display("MEASURE clean run of %0d passes: F - E = %0d cycles, %0d slots, %0d cycles of overhead",
             passes, f_edge - e_edge, total_slots, f_edge - e_edge - total_slots);
    return f_edge;
  endfunction

  // Compare the result registers with a prediction
  static task check_results(input run_result_t result, input bit pass_low = 1'b0);
    logic [31:0] status;
    int last = -1;
    for (int m = 0; m < RefNumMems; m++) begin
      mem_result_t mem = result.mems[m];
      reg_expect(mem_reg(m, MemResult), result_value(mem));
      if (mem.repair_analysis.verdict == VerdictRepairable) begin
        reg_expect(mem_reg(m, MemSolRow0), row_value(mem.repair_analysis.solution, 0));
        reg_expect(mem_reg(m, MemSolRow1), row_value(mem.repair_analysis.solution, 1));
        reg_expect(mem_reg(m, MemSolCols), cols_value(mem.repair_analysis.solution));
      end else begin
        reg_expect(mem_reg(m, MemSolRow0), 0);
        reg_expect(mem_reg(m, MemSolRow1), 0);
        reg_expect(mem_reg(m, MemSolCols), 0);
      end
      if (mem.status != StatusNotTested) last = m;
    end
    reg_expect(RegFailCount, result.fail_count);
    reg_expect(RegCaptureAddr, capture_addr_value(result.capture_valid, result.capture));
    reg_expect(RegCaptureCols, capture_cols_value(result.capture_valid, result.capture));
    reg_expect(RegCaptureTag, capture_tag_value(result.capture_valid, result.capture));

    // Run state
    reg_read(RegStatus, status);
    check(status[0] == 1'b0 && status[1] == 1'b1 && status[10:8] == 3'(StepIdle), $sformatf(
          "STATUS 0x%08h after the run, expected done, not busy, step idle", status));
    check(status[2] == (result.pass && !pass_low), $sformatf(
          "STATUS.PASS %0d, expected %0d", status[2], result.pass && !pass_low));
    if (last >= 0) begin
      check(status[6:4] == 3'(last), $sformatf("STATUS.MEM %0d, expected %0d", status[6:4], last));
    end
    check(done_o && pass_o == (result.pass && !pass_low), $sformatf(
          "done_o %0d pass_o %0d, expected 1 and %0d", done_o, pass_o, result.pass && !pass_low));
  endtask

  // Predict the run just ended from the macros before it
  static function void predict(output run_result_t result);
    run_state_t state = run_before;
    predict_run(run_cfg, state, longint'(u_sys.ack_high_edge), result);
  endfunction

  // Check a run that saw no fail: timing, accesses and registers
  static task check_clean_run(input int unsigned fall_latency = 1, input logic [31:0] errors = 0);
    run_result_t result;
    longint unsigned f_edge;
    f_edge = check_clean_timing(run_cfg, fall_latency);
    predict(result);
    check(result.pass, "the model predicts fails on a clean run");
    check(longint'(u_sys.ack_high_edge) + result.release_edge == longint'(f_edge), $sformatf(
          "model release edge E + %0d differs from F = %0d", result.release_edge, f_edge));
    check_results(result);
    reg_expect(RegError, errors);
    reg_expect(RegIrqStatus, IrqDone | (errors != 0 ? IrqError : 0));
    if (errors != 0) clear_flags();
    else reg_write(RegIrqStatus, IrqDone);
  endtask

  // Clear the sticky flags after a test step that set them
  static task clear_flags();
    reg_write(RegError, 32'h1F);
    reg_write(RegIrqStatus, 32'h3);
    reg_expect(RegError, 0);
    reg_expect(RegIrqStatus, 0);
  endtask

endclass

// Plain names of the steps

task automatic tb_defaults();
  mbist_steps::tb_defaults();
endtask

task automatic power_on();
  mbist_steps::power_on();
endtask

task automatic por_pulse(input int cycles);
  mbist_steps::por_pulse(cycles);
endtask

task automatic rst_pulse(input int cycles);
  mbist_steps::rst_pulse(cycles);
endtask

task automatic reg_write(input logic [11:0] addr, input logic [31:0] data,
                         input bit expect_error = 0);
  mbist_steps::reg_write(addr, data, expect_error);
endtask

task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
  mbist_steps::reg_read(addr, data);
endtask

task automatic reg_expect(input logic [11:0] addr, input logic [31:0] expected,
                          input logic [31:0] mask = '1);
  mbist_steps::reg_expect(addr, expected, mask);
endtask

task automatic reg_write_at(input longint unsigned k, input logic [11:0] addr,
                            input logic [31:0] data, input bit expect_error = 0);
  mbist_steps::reg_write_at(k, addr, data, expect_error);
endtask

task automatic configure(input logic [7:0] mem_select, input kl_mbist_prog_e prog,
                         input logic [3:0] bg_mask, input bit repair, input bit verify,
                         input bit early_stop = 0);
  mbist_steps::configure(mem_select, prog, bg_mask, repair, verify, early_stop);
endtask

task automatic write_config(input run_cfg_t cfg, input int unsigned timeout = 1024);
  mbist_steps::write_config(cfg, timeout);
endtask

task automatic prepare_run();
  mbist_steps::prepare_run();
endtask

task automatic start_run();
  mbist_steps::start_run();
endtask

task automatic start_keyon(input bit prepare = 1'b1);
  mbist_steps::start_keyon(prepare);
endtask

task automatic wait_done(input longint unsigned max_cycles, output bit ok);
  mbist_steps::wait_done(max_cycles, ok);
endtask

task automatic run_and_wait(input longint unsigned max_cycles);
  mbist_steps::run_and_wait(max_cycles);
endtask

task automatic get_result(input int m, output kl_mbist_status_e status,
                          output kl_mbist_verdict_e verdict, output int rows_used,
                          output int ios_used);
  mbist_steps::get_result(m, status, verdict, rows_used, ios_used);
endtask

task automatic get_solution(input int m, output kl_mbist_repair_t sol);
  mbist_steps::get_solution(m, sol);
endtask

task automatic get_repair(input int m, output kl_mbist_repair_t rep);
  mbist_steps::get_repair(m, rep);
endtask

task automatic set_repair(input int m, input kl_mbist_repair_t rep, input bit expect_error = 0);
  mbist_steps::set_repair(m, rep, expect_error);
endtask

task automatic func_access(input int m, input bit write, input int addr, input logic [255:0] wdata,
                           output logic [255:0] rdata, output bit taken);
  mbist_steps::func_access(m, write, addr, wdata, rdata, taken);
endtask

task automatic func_write(input int m, input int addr, input logic [255:0] data);
  mbist_steps::func_write(m, addr, data);
endtask

task automatic func_read(input int m, input int addr, output logic [255:0] data);
  mbist_steps::func_read(m, addr, data);
endtask

task automatic func_sweep_check(input int m, output int mismatches);
  mbist_steps::func_sweep_check(m, mismatches);
endtask

function automatic void check_pass_log(input int m, input program_t march,
                                       input logic [3:0] bg_mask, input longint unsigned pause,
                                       input longint unsigned t0, input bit check_reads,
                                       ref int unsigned index, output longint unsigned slots);
  mbist_steps::check_pass_log(m, march, bg_mask, pause, t0, check_reads, index, slots);
endfunction

function automatic longint unsigned check_clean_timing(input run_cfg_t cfg,
                                                       input int unsigned fall_latency);
  return mbist_steps::check_clean_timing(cfg, fall_latency);
endfunction

task automatic check_results(input run_result_t result, input bit pass_low = 1'b0);
  mbist_steps::check_results(result, pass_low);
endtask

function automatic void predict(output run_result_t result);
  mbist_steps::predict(result);
endfunction

task automatic check_clean_run(input int unsigned fall_latency = 1, input logic [31:0] errors = 0);
  mbist_steps::check_clean_run(fall_latency, errors);
endtask

task automatic clear_flags();
  mbist_steps::clear_flags();
endtask
