// kl_prpg unit testbench

`timescale 1ns / 1ps

module tb_kl_prpg;
  import kl_pkg::*;

  localparam int unsigned ReadyLimit = 8;
  localparam int unsigned AckLimit = 8;
  localparam int unsigned TableSeedsUsed = 6;
  localparam int unsigned ShiftsPerPattern = 5;

  logic                             clk;
  logic                             rst_n;
  kl_cfg_t                          cfg;
  logic                             start;
  logic                             abort;
  logic                             run_end;
  logic                             shift;
  kl_event_t                        evt;
  logic                             seed_ready;
  logic        [     NumChains-1:0] scan_in;
  kl_tbl_req_t                      tbl_req;
  kl_tbl_rsp_t                      tbl_rsp;
  logic                             push;
  logic        [     PrpgWidth-1:0] push_data;
  logic                             push_ack;
  logic                             push_drop;
  logic        [FifoLevelWidth-1:0] fifo_level;

  logic        [     PrpgWidth-1:0] table_seeds   [TableSeeds];
  logic        [     PrpgWidth-1:0] expected_seeds[         $];
  logic        [     PrpgWidth-1:0] model_state;
  int                               errors;
  int                               passed;
  int                               failed;
  int                               case_errors;

  kl_prpg dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .prpg_rst_ni     (rst_n),
      .test_en_i       (1'b0),
      .cfg_i           (cfg),
      .start_i         (start),
      .abort_i         (abort),
      .run_end_i       (run_end),
      .shift_i         (shift),
      .event_i         (evt),
      .seed_ready_o    (seed_ready),
      .scan_in_o       (scan_in),
      .tbl_req_i       (tbl_req),
      .tbl_rsp_o       (tbl_rsp),
      .seed_push_i     (push),
      .seed_push_data_i(push_data),
      .seed_push_ack_o (push_ack),
      .seed_push_drop_o(push_drop),
      .fifo_level_o    (fifo_level)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Reference PRPG step and phase shifter
  function automatic logic [PrpgWidth-1:0] step(input logic [PrpgWidth-1:0] state);
    return {^(state & kl_tables_pkg::PrpgFeedback), state[PrpgWidth-1:1]};
  endfunction

  function automatic logic [NumChains-1:0] phase(input logic [PrpgWidth-1:0] state);
    logic [NumChains-1:0] value;
    for (int c = 0; c < NumChains; c++) begin
      value[c] = state[kl_tables_pkg::phase_tap(c, 0)] ^ state[kl_tables_pkg::phase_tap(c, 1)] ^
          state[kl_tables_pkg::phase_tap(c, 2)];
    end
    return value;
  endfunction

  function automatic logic [PrpgWidth-1:0] random_seed();
    return {$urandom(), $urandom()};
  endfunction

  // Follow the PRPG and check scan_in_o after every edge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_state <= '0;
    end else if (evt.valid && evt.reseed) begin
      if (expected_seeds.size() == 0) begin
        $display("tb_kl_prpg: ERROR reseed with no seed expected");
        errors++;
      end else begin
        model_state <= expected_seeds.pop_front();
      end
    end else if (shift) begin
      model_state <= step(model_state);
    end
  end

  always @(negedge clk) begin
    if (rst_n && (scan_in !== phase(model_state) || dut.prpg_q !== model_state)) begin
      $display("tb_kl_prpg: ERROR at %0t state %h, expected %h", $time, dut.prpg_q, model_state);
      errors++;
    end
  end

  task automatic tick(input int cycles = 1);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  // Access the seed table window like kl_regs
  task automatic tbl_access(input logic write, input int addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata);
    int waited;
    tbl_req       = '0;
    tbl_req.req   = 1'b1;
    tbl_req.write = write;
    tbl_req.addr  = TableAddrWidth'(addr);
    tbl_req.wdata = wdata;
    tbl_req.strb  = strb;
    waited        = 0;
    do begin
      tick();
      waited++;
    end while (!tbl_rsp.ack && waited < AckLimit);
    if (!tbl_rsp.ack) begin
      $display("tb_kl_prpg: ERROR no table acknowledge for address %0d", addr);
      errors++;
    end
    rdata = tbl_rsp.rdata;
    tick();
    tbl_req = '0;
  endtask

  task automatic write_seed(input int index, input logic [PrpgWidth-1:0] seed);
    logic [31:0] unused;
    tbl_access(1'b1, 2 * index, seed[31:0], 4'hF, unused);
    tbl_access(1'b1, 2 * index + 1, seed[63:32], 4'hF, unused);
    table_seeds[index] = seed;
  endtask

  // Push one TAP seed like kl_regs and report whether it was dropped
  task automatic push_seed(input logic [PrpgWidth-1:0] seed, output logic dropped);
    int waited;
    push      = 1'b1;
    push_data = seed;
    waited    = 0;
    do begin
      tick();
      waited++;
    end while (!push_ack && waited < AckLimit);
    if (!push_ack) begin
      $display("tb_kl_prpg: ERROR no push acknowledge");
      errors++;
    end
    dropped = push_drop;
    tick();
    push = 1'b0;
  endtask

  task automatic pulse_start();
    start = 1'b1;
    tick();
    start = 1'b0;
  endtask

  task automatic pulse_end(input logic is_abort);
    abort   = is_abort;
    run_end = !is_abort;
    tick();
    abort   = 1'b0;
    run_end = 1'b0;
  endtask

  task automatic wait_ready(input int limit);
    int waited;
    waited = 0;
    while (!seed_ready && waited < limit) begin
      tick();
      waited++;
    end
    if (!seed_ready) begin
      $display("tb_kl_prpg: ERROR seed not ready after %0d cycles", limit);
      errors++;
    end
  endtask

  // One pattern: a boundary event, then its shifts
  task automatic pattern(input logic reseed);
    evt        = '0;
    evt.valid  = 1'b1;
    evt.reseed = reseed;
    tick();
    evt = '0;
    tick();
    for (int s = 0; s < ShiftsPerPattern; s++) begin
      shift = 1'b1;
      tick();
      shift = 1'b0;
    end
  endtask

  task automatic finish_case(input string name);
    if (errors == case_errors) begin
      passed++;
      $display("tb_kl_prpg: %s passed", name);
    end else begin
      failed++;
      $display("tb_kl_prpg: %s FAILED", name);
    end
    case_errors = errors;
  endtask

  initial begin
    logic [         31:0] rdata;
    logic                 dropped;
    logic [PrpgWidth-1:0] seed;
    int                   drops;
    errors      = 0;
    passed      = 0;
    failed      = 0;
    case_errors = 0;
    void'($urandom(32'd5));
    rst_n     = 1'b1;
    cfg       = '0;
    start     = 1'b0;
    abort     = 1'b0;
    run_end   = 1'b0;
    shift     = 1'b0;
    evt       = '0;
    tbl_req   = '0;
    push      = 1'b0;
    push_data = '0;

    // Start out of reset so the reset falls on an edge
    #1;
    rst_n = 1'b0;
    tick(3);
    rst_n = 1'b1;
    tick();

    $display("tb_kl_prpg: reset values");
    if (scan_in !== '0 || fifo_level !== '0) begin
      $display("tb_kl_prpg: ERROR outputs not cleared by reset");
      errors++;
    end
    finish_case("reset values");

    $display("tb_kl_prpg: seed table window with byte strobes");
    for (int k = 0; k < TableSeeds; k++) begin
      write_seed(k, random_seed());
    end
    tbl_access(1'b1, 3, 32'hA5A5_0000, 4'b1100, rdata);
    table_seeds[1][63:48] = 16'hA5A5;
    tbl_access(1'b1, 4, 32'h0000_00C3, 4'b0001, rdata);
    table_seeds[2][7:0] = 8'hC3;
    for (int k = 0; k < TableSeeds; k++) begin
      logic [31:0] low;
      logic [31:0] high;
      tbl_access(1'b0, 2 * k, '0, '0, low);
      tbl_access(1'b0, 2 * k + 1, '0, '0, high);
      if ({high, low} !== table_seeds[k]) begin
        $display("tb_kl_prpg: ERROR seed %0d reads %h, expected %h", k, {high, low},
                 table_seeds[k]);
        errors++;
      end
    end
    finish_case("table window");

    $display("tb_kl_prpg: table run with %0d seeds", TableSeedsUsed);
    cfg.seed_source = SeedTable;
    cfg.seed_count  = PatWidth'(TableSeedsUsed);
    for (int k = 0; k < int'(TableSeedsUsed); k++) begin
      expected_seeds.push_back(table_seeds[k]);
    end
    pulse_start();
    if (seed_ready) begin
      $display("tb_kl_prpg: ERROR seed ready right after start");
      errors++;
    end
    wait_ready(ReadyLimit);
    pattern(1'b1);
    for (int p = 1; p < 12; p++) begin
      // Reseed every other pattern until the seeds run out
      if ((p % 2) == 0 && p / 2 < int'(TableSeedsUsed)) begin
        if (!seed_ready) begin
          $display("tb_kl_prpg: ERROR seed %0d not ready in time", p / 2);
          errors++;
        end
        pattern(1'b1);
      end else begin
        pattern(1'b0);
      end
    end
    if (!seed_ready || expected_seeds.size() != 0) begin
      $display("tb_kl_prpg: ERROR seeds left over or ready low at the end");
      errors++;
    end
    pulse_end(1'b0);
    finish_case("table run");

    $display("tb_kl_prpg: back-to-back reseeds at the shortest pattern");
    cfg.seed_count = PatWidth'(4);
    for (int k = 0; k < 4; k++) begin
      expected_seeds.push_back(table_seeds[k]);
    end
    pulse_start();
    wait_ready(ReadyLimit);
    for (int p = 0; p < 4; p++) begin
      // Event, one idle cycle, one shift, then the next event at once
      if (!seed_ready) begin
        $display("tb_kl_prpg: ERROR seed %0d not ready", p);
        errors++;
      end
      evt        = '0;
      evt.valid  = 1'b1;
      evt.reseed = 1'b1;
      tick();
      evt = '0;
      tick();
      shift = 1'b1;
      tick();
      shift = 1'b0;
    end
    pulse_end(1'b0);
    finish_case("short patterns");

    $display("tb_kl_prpg: TAP FIFO preload, full and drop");
    for (int k = 0; k < FifoSeeds; k++) begin
      seed = random_seed();
      push_seed(seed, dropped);
      if (dropped) begin
        $display("tb_kl_prpg: ERROR seed %0d dropped", k);
        errors++;
      end
      expected_seeds.push_back(seed);
    end
    push_seed(random_seed(), dropped);
    if (!dropped || fifo_level != FifoLevelWidth'(FifoSeeds)) begin
      $display("tb_kl_prpg: ERROR full FIFO took a seed, level %0d", fifo_level);
      errors++;
    end
    finish_case("fifo full");

    $display("tb_kl_prpg: deterministic run draining the FIFO and waiting for pushes");
    cfg.seed_source = SeedTap;
    cfg.seed_count  = PatWidth'(FifoSeeds + 3);
    pulse_start();
    wait_ready(ReadyLimit);
    for (int p = 0; p < int'(FifoSeeds); p++) begin
      if (!seed_ready) begin
        $display("tb_kl_prpg: ERROR TAP seed %0d not ready", p);
        errors++;
      end
      pattern(1'b1);
    end
    tick(ReadyLimit);
    if (seed_ready || fifo_level != '0) begin
      $display("tb_kl_prpg: ERROR ready with an empty FIFO");
      errors++;
    end
    for (int p = 0; p < 3; p++) begin
      seed = random_seed();
      expected_seeds.push_back(seed);
      push_seed(seed, dropped);
      wait_ready(ReadyLimit);
      pattern(1'b1);
    end
    pattern(1'b0);
    if (!seed_ready || expected_seeds.size() != 0) begin
      $display("tb_kl_prpg: ERROR deterministic seeds left over");
      errors++;
    end
    pulse_end(1'b0);
    finish_case("deterministic run");

    $display("tb_kl_prpg: pushes racing the prefetch");
    cfg.seed_count = PatWidth'(20);
    drops = 0;
    seed = random_seed();
    expected_seeds.push_back(seed);
    push_seed(seed, dropped);
    pulse_start();
    fork
      begin
        for (int k = 1; k < 20; k++) begin
          seed = random_seed();
          expected_seeds.push_back(seed);
          push_seed(seed, dropped);
          drops += int'(dropped);
        end
      end
      begin
        for (int p = 0; p < 20; p++) begin
          wait_ready(4 * ReadyLimit);
          pattern(1'b1);
        end
      end
    join
    if (drops != 0 || expected_seeds.size() != 0) begin
      $display("tb_kl_prpg: ERROR %0d drops, %0d seeds unused", drops, expected_seeds.size());
      errors++;
    end
    pulse_end(1'b0);
    finish_case("push and prefetch");

    $display("tb_kl_prpg: abort empties the FIFO, idle seeds survive");
    for (int k = 0; k < 5; k++) begin
      push_seed(random_seed(), dropped);
    end
    cfg.seed_count = PatWidth'(3);
    seed = random_seed();
    pulse_start();
    wait_ready(ReadyLimit);
    pulse_end(1'b1);
    if (fifo_level != '0) begin
      $display("tb_kl_prpg: ERROR FIFO holds %0d seeds after abort", fifo_level);
      errors++;
    end
    push_seed(seed, dropped);
    expected_seeds.push_back(seed);
    tick(ReadyLimit);
    if (fifo_level != FifoLevelWidth'(1)) begin
      $display("tb_kl_prpg: ERROR idle seed not kept");
      errors++;
    end
    cfg.seed_count = PatWidth'(1);
    pulse_start();
    wait_ready(ReadyLimit);
    pattern(1'b1);
    pattern(1'b0);
    pulse_end(1'b0);
    finish_case("abort and restart");

    tick(2);
    if (errors == 0) begin
      $display("tb_kl_prpg: PASS");
    end else begin
      $display("tb_kl_prpg: FAIL with %0d errors", errors);
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Cycle watchdog
  localparam longint unsigned WatchdogCycles = 100_000;
  `include "kl_watchdog.svh"

endmodule
