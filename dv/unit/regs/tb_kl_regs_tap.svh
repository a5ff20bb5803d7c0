// kl_regs TAP tests

// Access TDR fields, written out from the TDR tables
localparam int AccValid = 45;
localparam int AccWrite = 44;
localparam int CapPending = 32;
localparam int CapOverrun = 35;
localparam logic [1:0] ResNone = 2'd0;
localparam logic [1:0] ResDone = 2'd1;
localparam logic [1:0] ResError = 2'd2;
localparam logic [1:0] ResDropped = 2'd3;

typedef struct {
  logic [31:0] rdata;
  bit          pending;
  logic [1:0]  result;
  bit          overrun;
  logic [15:0] count;
  logic [11:0] upper;
} access_status_t;

typedef struct {
  bit          pending;
  bit          dropped;
  bit          overrun;
  logic [6:0]  level;
  logic [20:0] count;
} seed_status_t;

int update_edge;
int capture_edge;
int tck_edge;

always @(posedge tck) tck_edge <= tck_edge + 1;

// Drive one TAP state for one rising edge of tck
task automatic tap_step(input bit capture, input bit shift, input bit update, input bit data_in);
  @(negedge tck);
  tap_capture_dr = capture;
  tap_shift_dr   = shift;
  tap_update_dr  = update;
  tdi            = data_in;
endtask

task automatic tap_idle(input int count);
  repeat (count) tap_step(1'b0, 1'b0, 1'b0, 1'b0);
endtask

// Scan one TDR from Run-Test/Idle back to one Run-Test/Idle cycle
task automatic tap_scan(input bit seed_register, input logic [63:0] data_in,
                        output logic [63:0] data_out, input bit to_idle = 1'b1,
                        input bit update = 1'b1);
  tap_step(1'b0, 1'b0, 1'b0, 1'b0);
  tap_sel_access = !seed_register;
  tap_sel_seed   = seed_register;
  tap_step(1'b1, 1'b0, 1'b0, 1'b0);
  capture_edge = tck_edge + 1;
  for (int i = 0; i < 64; i++) begin
    tap_step(1'b0, 1'b1, 1'b0, data_in[i]);
    data_out[i] = tdo;
  end
  tap_step(1'b0, 1'b0, 1'b0, 1'b0);
  tap_step(1'b0, 1'b0, update, 1'b0);
  update_edge = tck_edge + 1;
  if (to_idle) tap_step(1'b0, 1'b0, 1'b0, 1'b0);
endtask

function automatic access_status_t decode_access(input logic [63:0] word);
  decode_access.rdata   = word[31:0];
  decode_access.pending = word[CapPending];
  decode_access.result  = word[34:33];
  decode_access.overrun = word[CapOverrun];
  decode_access.count   = word[51:36];
  decode_access.upper   = word[63:52];
endfunction

function automatic seed_status_t decode_seed(input logic [63:0] word);
  decode_seed.pending = word[0];
  decode_seed.dropped = word[1];
  decode_seed.overrun = word[2];
  decode_seed.level   = word[9:3];
  decode_seed.count   = word[52:32];
endfunction

// Send an access command; the capture shows the state before it
task automatic tap_command(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                           input bit to_idle = 1'b1);
  logic [63:0] word;
  logic [63:0] unused;
  word = '0;
  word[31:0] = wdata;
  word[43:32] = addr;
  word[AccWrite] = write;
  word[AccValid] = 1'b1;
  tap_scan(1'b0, word, unused, to_idle);
endtask

// Capture the access status without a command
task automatic tap_status(output access_status_t status);
  logic [63:0] word;
  tap_scan(1'b0, 64'h0, word);
  status = decode_access(word);
endtask

task automatic tap_seed(input logic [63:0] seed_value, output seed_status_t status);
  logic [63:0] word;
  tap_scan(1'b1, seed_value, word);
  status = decode_seed(word);
endtask

// Run a command and wait for its result
task automatic tap_run(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                       output access_status_t status);
  tap_command(write, addr, wdata);
  tap_idle(6);
  tap_status(status);
  for (int i = 0; i < 20 && status.pending; i++) begin
    tap_idle(10);
    tap_status(status);
  end
endtask

// Seed FIFO model
int          seed_delay;
int          seed_wait;
int          stub_level;
int          seed_pushes;
logic [63:0] last_seed;

always @(posedge clk) begin
  #1;
  seed_push_ack  = 1'b0;
  seed_push_drop = 1'b0;
  if (!rst_n) begin
    stub_level = 0;
    seed_wait  = 0;
  end else if (seed_push && seed_wait >= 0) begin
    seed_wait++;
    if (seed_wait >= seed_delay) begin
      seed_push_ack = 1'b1;
      if (stub_level >= 64) begin
        seed_push_drop = 1'b1;
      end else begin
        stub_level++;
        last_seed = seed_push_data;
        seed_pushes++;
      end
      seed_wait = -1;
    end
  end else begin
    seed_wait = 0;
  end
  fifo_level = 7'(stub_level);
end

// Read a register through the TAP
task automatic test_tap_access();
  access_status_t status;
  logic [31:0] data;
  $display("[%0d] test: TAP register access", cycle);
  tap_status(status);
  check(status.result == ResNone && !status.pending, "no result before the first command");
  tap_run(1'b0, AddrId, 32'h0, status);
  check(status.result == ResDone, "TAP read of ID is done");
  check_value("TAP read of ID", status.rdata, 32'h4B4C_0102);
  check_value("TAP_CMD_COUNT in the capture", status.count, 1);
  check(status.upper == 0, "capture bits 63:52 are 0");

  tap_run(1'b1, AddrIrqEnable, 32'h0000_0006, status);
  check(status.result == ResDone && status.rdata == 0, "TAP write done with read data 0");
  read_expect(AddrIrqEnable, 32'h6);
  tap_run(1'b1, AddrIrqEnable, 32'h0, status);

  tap_run(1'b0, 12'h068, 32'h0, status);
  check(status.result == ResError && status.rdata == 0, "TAP read of an unmapped address fails");
  tap_run(1'b1, AddrStatus, 32'h1, status);
  check(status.result == ResError, "TAP write to an RO register fails");
  read_expect(AddrTapCmdCount, 32'd5);
  check_value("TAP_CMD_COUNT in the capture", status.count, 5);

  // Tables through the TAP
  tap_run(1'b1, 12'h20C, 32'hCAFE_F00D, status);
  check(status.result == ResDone, "TAP table write done");
  check(tbl_mem[TableGolden].exists(3) && tbl_mem[TableGolden][3] == 32'hCAFE_F00D,
        "TAP table write reaches golden word 3");
  tap_run(1'b0, 12'h20C, 32'h0, status);
  check_value("TAP table read", status.rdata, 32'hCAFE_F00D);
  apb_read(12'h20C, data, status.pending);
  check_value("APB read of the TAP table write", data, 32'hCAFE_F00D);
endtask

// Measure the capture distance after Update-DR
int pending_at[11];
int valid_at  [11];

task automatic test_tap_latency();
  access_status_t status;
  int distance;
  int command_edge;
  int first_valid;
  $display("[%0d] test: TAP result latency", cycle);
  for (int trial = 0; trial < 16; trial++) begin
    for (int target = 2; target <= 10; target++) begin
      tap_command(1'b0, AddrHoldoff, 32'h0, target > 2);
      command_edge = update_edge;
      if (target > 2) tap_idle(target - 3);
      tap_status(status);
      distance = capture_edge - command_edge;
      check(distance == target, $sformatf("capture %0d edges after Update-DR", distance));
      if (status.pending) begin
        pending_at[distance]++;
        tap_idle(20);
      end else begin
        valid_at[distance]++;
        check(status.result == ResDone && status.rdata == 32'd16,
              "captured result matches the command");
      end
    end
  end
  first_valid = 0;
  for (int d = 10; d >= 2; d--) begin
    if (pending_at[d] == 0) first_valid = d;
    $display("[%0d]   capture %0d edges after Update-DR: %0d pending, %0d valid", cycle, d,
             pending_at[d], valid_at[d]);
  end
  $display("[%0d] register result always valid from %0d edges after Update-DR", cycle, first_valid);
  check(first_valid != 0 && first_valid <= 8, "register result valid 8 edges after Update-DR");
  check(pending_at[2] > 0, "PENDING seen in a capture 2 edges after Update-DR");
endtask

// Drop a command while one is in flight
task automatic test_tap_overrun();
  access_status_t status;
  seed_status_t seed_status;
  logic [31:0] data;
  $display("[%0d] test: TAP command overrun", cycle);
  tbl_delay[TableGolden] = 2000;
  tap_command(1'b0, 12'h20C, 32'h0);
  tap_idle(6);
  tap_command(1'b0, AddrId, 32'h0);
  tap_idle(6);
  tap_status(status);
  check(status.pending, "slow table read still pending");
  check(status.overrun, "OVERRUN after a command while one is in flight");

  // The capture that showed OVERRUN clears it
  tbl_delay[TableGolden] = 2;
  tap_idle(50);
  tap_status(status);
  check(!status.overrun, "OVERRUN clear after a capture has shown it");
  for (int i = 0; i < 20 && status.pending; i++) begin
    tap_idle(50);
    tap_status(status);
  end
  check_value("first command result survives the drop", status.rdata, 32'hCAFE_F00D);
  read_reg(AddrStatus, data);
  check(data[StSeedOverrun], "SEED_OVERRUN after a dropped TAP command");

  // START clears SEED_OVERRUN but leaves OVERRUN for the next capture
  stub_level = 64;
  tap_seed(64'h5EED_0FFF, seed_status);
  tap_idle(10);
  stub_level = 0;
  program_legal();
  start_run();
  end_run();
  read_reg(AddrStatus, data);
  check(!data[StSeedOverrun], "legal START clears SEED_OVERRUN");
  tap_idle(30);
  tap_status(status);
  check(status.overrun, "OVERRUN survives START until a capture shows it");
  check_value("TAP_CMD_COUNT cleared by START", status.count, 0);
  tap_seed_status(seed_status);
  check(!seed_status.overrun, "seed capture after the access capture shows OVERRUN clear");
endtask

// Drop a seed at each TCK edge around a START
// The dropped seed is sent while another is in flight. Its Update-DR lands
// from 12 edges before to 16 edges after the START, which brackets the
// arrival of the START on the TCK side with room on both sides.
task automatic test_tap_overrun_start();
  access_status_t status;
  seed_status_t seed_status;
  int missed;
  $display("[%0d] test: TAP seed dropped around a START", cycle);
  program_legal();
  missed = 0;
  for (int offset = -12; offset <= 16; offset++) begin
    seed_delay = 1000;
    tap_seed(64'h5EED_1000 + 64'(offset + 12), seed_status);
    tap_idle(4);

    // The Update-DR of the next scan is the 69th rising edge from here
    fork
      tap_seed(64'h5EED_2000 + 64'(offset + 12), seed_status);
      begin
        repeat (69 - offset) @(posedge tck);
        start_run();
      end
    join
    tap_idle(30);

    // Alternate the TDR that captures the drop
    if (offset % 2 == 0) begin
      tap_status(status);
      check(status.overrun, $sformatf(
            "access capture after a drop %0d edges after START shows OVERRUN", offset));
      if (!status.overrun) missed++;
    end else begin
      tap_seed_status(seed_status);
      check(seed_status.overrun, $sformatf(
            "seed capture after a drop %0d edges after START shows OVERRUN", offset));
      if (!seed_status.overrun) missed++;
    end
    tap_status(status);
    check(!status.overrun, "second capture after one drop shows OVERRUN clear");
    end_run();

    // Wait for the slow seed to land
    seed_delay = 1;
    tap_seed_status(seed_status);
    for (int poll = 0; poll < 40 && seed_status.pending; poll++) begin
      tap_idle(10);
      tap_seed_status(seed_status);
    end
    check(!seed_status.pending, "slow seed done");
  end
  $display("[%0d] drops around START missing from the next capture: %0d of 29", cycle, missed);
  stub_level = 0;
endtask

// Push seeds through the seed TDR
task automatic test_tap_seeds();
  seed_status_t status;
  logic [31:0] data;
  $display("[%0d] test: TAP seeds", cycle);
  seed_delay = 1;
  tap_seed(64'h0123_4567_89AB_CDEF, status);
  tap_idle(6);
  check_value("first seed data", last_seed, 64'h0123_4567_89AB_CDEF);
  tap_seed(64'hFEDC_BA98_7654_3210, status);
  check(!status.pending && !status.dropped, "first seed accepted");
  check_value("level after one seed", status.level, 1);
  check_value("TAP_SEED_COUNT after one seed", status.count, 1);
  tap_idle(6);
  read_expect(AddrTapSeedCount, 32'd2);
  read_expect(AddrSeedFifo, 32'd2);
  check_value("second seed data", last_seed, 64'hFEDC_BA98_7654_3210);

  // Count a seed in flight in the level
  seed_delay = 3000;
  tap_seed(64'h1, status);
  tap_idle(6);
  tap_seed(64'h2, status);
  check(status.pending, "slow seed pending");
  check_value("level with a seed in flight", status.level, 3);
  tap_idle(6);
  tap_seed(64'h0, status);
  check(status.pending && status.overrun, "seed while one is in flight sets OVERRUN");
  seed_delay = 1;
  repeat (30) tap_idle(10);
  tap_seed(64'h0, status);
  tap_idle(6);
  check(!status.pending, "slow seed done");

  // Fill the FIFO and drop one
  stub_level = 64;
  tap_seed(64'h3, status);
  tap_idle(6);
  tap_seed(64'h4, status);
  check(status.dropped, "DROPPED when the FIFO is full");
  check(status.overrun, "OVERRUN when the FIFO is full");
  tap_idle(6);
  read_reg(AddrStatus, data);
  check(data[StSeedOverrun], "SEED_OVERRUN when the FIFO is full");
  stub_level = 0;
  tap_idle(6);
endtask

// Meet APB and TAP in the arbiter
task automatic collide_write(input logic [11:0] addr, input logic [31:0] value,
                             input bit expect_error, output int waits);
  bit error;
  fork
    tap_command(1'b1, addr, value);
    begin
      // Start the APB setup in the cycle the TAP request reaches the arbiter
      do tick(); while (!(dut.u_cmd_cdc.cmd_req_s && dut.u_cmd_cdc.cmd_state_q == 0));
      apb_write(addr, value, 4'hF, error);
      waits = last_waits;
      check(error == expect_error, $sformatf("APB write at the collision, PSLVERR %0b", error));
    end
  join
endtask

task automatic test_tap_collisions();
  access_status_t status;
  logic [31:0] data;
  int waits;
  int count_before;
  $display("[%0d] test: APB and TAP collisions", cycle);
  core_reset();
  tap_idle(20);
  program_legal();

  // First collision goes to APB, both STARTs meet
  count_before = start_count;
  collide_write(AddrCtrl, CtrlStart, 1'b0, waits);
  check(waits == 0, "APB wins the first collision");
  tap_idle(6);
  tap_status(status);
  check(status.result == ResError, "later TAP START ends with RESULT 2");
  check(start_count == count_before + 1, "one start from two STARTs");

  // Second collision goes to the TAP, both ABORTs meet
  count_before = abort_count;
  collide_write(AddrCtrl, CtrlAbort, 1'b0, waits);
  check(waits == 1, $sformatf("TAP wins the second collision, APB waits %0d", waits));
  tap_idle(6);
  tap_status(status);
  check(status.result == ResDone, "TAP ABORT done");
  check(abort_count == count_before + 1, "one abort_o from two ABORTs");
  read_reg(AddrStatus, data);
  check(data[StAbortApb] && data[StAbortTap], "ABORT_APB and ABORT_TAP both set");
  end_run();
endtask

// Resets on one side only
task automatic test_tap_resets();
  access_status_t status;
  int aborts;
  $display("[%0d] test: TAP and core resets", cycle);

  // A core reset drops the command in flight
  tbl_delay[TableGolden] = 2000;
  tap_command(1'b0, 12'h20C, 32'h0);
  tap_idle(4);
  core_reset();
  tap_idle(10);
  tap_status(status);
  check(!status.pending && status.result == ResDropped, "core reset drops the command");
  tbl_delay[TableGolden] = 2;
  tap_run(1'b0, AddrId, 32'h0, status);
  check(status.result == ResDone && status.rdata == 32'h4B4C_0102, "commands work after");

  // A TCK reset keeps the run and the core counters
  program_legal();
  start_run();
  tap_run(1'b1, AddrIrqEnable, 32'h1, status);
  aborts = abort_count;
  @(negedge tck);
  trst_n = 1'b0;
  tap_idle(3);
  trst_n = 1'b1;
  check(part_busy && abort_count == aborts, "run continues through a TCK reset");
  tap_idle(20);
  tap_status(status);
  check(status.result == ResNone, "TCK reset clears the result");
  check_value("TAP_CMD_COUNT after a TCK reset", status.count, 1);
  end_run();
  write_ok(AddrIrqEnable, 32'h0);
endtask

// Capture the seed TDR without sending a seed
task automatic tap_seed_status(output seed_status_t status);
  logic [63:0] word;
  tap_scan(1'b1, 64'h0, word, 1'b1, 1'b0);
  status = decode_seed(word);
endtask

// Pulse trst_n from a falling edge of tck, then capture one TDR a given
// number of rising edges after the release
// Release in the low phase of tck to avoid a race with the TAP steps.
task automatic tck_reset_capture(input bit seed_register, input int low_time, input int distance,
                                 output logic [63:0] word);
  int release_edge;
  @(negedge tck);
  trst_n = 1'b0;
  #(low_time);
  trst_n = 1'b1;
  release_edge = tck_edge;
  tap_idle(distance - 3);
  tap_scan(seed_register, 64'h0, word, 1'b1, 1'b0);
  check(capture_edge - release_edge == distance, $sformatf(
        "capture %0d edges after the TCK reset, expected %0d", capture_edge - release_edge, distance
        ));
  tap_idle(20);
endtask

// Counter copies after a reset of either domain

task automatic test_tap_reset_counts();
  seed_status_t seed_status;
  access_status_t access_status;
  logic [63:0] word;
  logic [31:0] seed_count;
  logic [31:0] cmd_count;
  int pending_count[16];
  int first_valid;
  int core_edge;
  $display("[%0d] test: TAP counters after resets", cycle);

  // Load known counts
  seed_delay = 1;
  for (int k = 0; k < 3; k++) begin
    tap_seed(64'h5EED_0000 + 64'(k), seed_status);
    tap_idle(6);
  end
  tap_run(1'b0, AddrId, 32'h0, access_status);
  read_reg(AddrTapSeedCount, seed_count);
  read_reg(AddrTapCmdCount, cmd_count);
  check(seed_count != 0 && cmd_count != 0, "counts loaded before the resets");

  // Sweep the capture after TCK resets of 5, 25 and 45 ns
  for (int distance = 3; distance <= 12; distance++) pending_count[distance] = 0;
  for (int low = 0; low <= 2; low++) begin
    for (int distance = 3; distance <= 12; distance++) begin
      tck_reset_capture(1'b1, (4 * low + 1) * TckHalf / 2, distance, word);
      seed_status = decode_seed(word);
      if (seed_status.pending) begin
        if (low > 0) pending_count[distance]++;
      end else begin
        check(seed_status.count == seed_count[20:0] && seed_status.level == 7'(stub_level),
              $sformatf(
              "seed capture %0d edges after a TCK reset shows count %0d level %0d, expected %0d %0d",
              distance,
              seed_status.count,
              seed_status.level,
              seed_count,
              stub_level
              ));
      end
      tck_reset_capture(1'b0, (4 * low + 1) * TckHalf / 2, distance, word);
      access_status = decode_access(word);
      if (access_status.pending) begin
        if (low > 0) pending_count[distance]++;
      end else begin
        check(access_status.count == cmd_count[15:0], $sformatf(
              "access capture %0d edges after a TCK reset shows count %0d, expected %0d",
              distance,
              access_status.count,
              cmd_count
              ));
      end
    end
  end
  first_valid = 0;
  for (int distance = 12; distance >= 3; distance--) begin
    if (pending_count[distance] == 0) first_valid = distance;
  end
  $display(
      "[%0d] counters valid in every capture from %0d edges after a TCK reset of 25 ns or more",
      cycle, first_valid);
  check(first_valid != 0 && first_valid <= 3, "counters valid 3 edges after the TCK reset");

  // Reset the TCK side with a seed in flight
  seed_delay = 200;
  tap_seed(64'h5EED_00FF, seed_status);
  tck_reset_capture(1'b1, 5 * TckHalf / 2, 3, word);
  seed_status = decode_seed(word);
  check(seed_status.pending || seed_status.count == seed_count[20:0] + 1, $sformatf(
        "seed in flight at a TCK reset, capture shows count %0d without PENDING", seed_status.count
        ));
  for (int poll = 0; poll < 8 && seed_status.pending; poll++) tap_seed_status(seed_status);
  check(!seed_status.pending && seed_status.count == seed_count[20:0] + 1, $sformatf(
        "seed in flight at a TCK reset counted %0d, expected %0d", seed_status.count, seed_count + 1
        ));
  read_expect(AddrTapSeedCount, seed_count + 1);
  seed_delay = 1;

  // Sweep the capture after a core reset, which clears the counts
  // The synchronizer gives the TCK side the reset two edges late, so the
  // sweep starts at the third edge.
  for (int distance = 3; distance <= 16; distance++) begin
    @(negedge tck);
    fork
      core_reset();
    join_none
    core_edge = tck_edge;
    tap_idle(distance - 3);
    tap_seed_status(seed_status);
    check(capture_edge - core_edge == distance, "capture distance after a core reset");
    check(seed_status.pending || (seed_status.count == 0 && seed_status.level == 0), $sformatf(
          "seed capture %0d edges after a core reset shows count %0d without PENDING",
          distance,
          seed_status.count
          ));
    tap_idle(20);
    tap_seed_status(seed_status);
    check(!seed_status.pending && seed_status.count == 0, "seed count 0 after a core reset");
    tap_seed(64'h5EED_0100, seed_status);
    tap_idle(6);
  end
  tap_status(access_status);
  check(!access_status.pending && access_status.count == 0, "command count 0 after a core reset");
endtask

// Two core resets close together around a seed
// The first reset is applied a given number of TCK edges before the seed's
// Update-DR, the second a given number of core cycles after it. Every seed
// must end either pushed once or reported DROPPED.
int          seed_pushed  [logic [63:0]];
logic [63:0] trial_seeds  [$];
bit          trial_dropped[$];

always @(posedge clk) begin
  if (rst_n && seed_push && seed_push_ack && !seed_push_drop) begin
    if (seed_pushed.exists(seed_push_data)) seed_pushed[seed_push_data]++;
    else seed_pushed[seed_push_data] = 1;
  end
end

task automatic test_tap_double_core_reset();
  seed_status_t status;
  logic [63:0] value;
  int update_target;
  int pushed_count;
  int dropped_count;
  int wrong;
  $display("[%0d] test: TAP seeds around two close core resets", cycle);
  seed_delay = 1;
  pushed_count = 0;
  dropped_count = 0;
  for (int lead = 3; lead <= 16; lead++) begin
    for (int gap = 0; gap <= 20; gap++) begin
      value = 64'hD0B1_0000_0000_0000 | 64'(lead * 256 + gap);

      // Send the seed and place both resets around its Update-DR
      @(negedge tck);
      update_target = tck_edge + 69;
      fork
        tap_seed(value, status);
        begin
          while (tck_edge < update_target - lead) @(posedge tck);
          core_reset();
          while (tck_edge < update_target) @(posedge tck);
          repeat (gap) @(posedge clk);
          core_reset();
        end
      join

      // Wait for the seed to settle and record its outcome
      tap_idle(40);
      tap_seed_status(status);
      for (int poll = 0; poll < 20 && status.pending; poll++) begin
        tap_idle(10);
        tap_seed_status(status);
      end
      check(!status.pending, $sformatf("seed settles, lead %0d gap %0d", lead, gap));
      trial_seeds.push_back(value);
      trial_dropped.push_back(status.dropped);
      if (status.dropped) dropped_count++;
      else pushed_count++;
    end
  end

  // Check every seed once all have settled
  tap_idle(40);
  wrong = 0;
  foreach (trial_seeds[i]) begin
    int count;
    count = seed_pushed.exists(trial_seeds[i]) ? seed_pushed[trial_seeds[i]] : 0;
    if (trial_dropped[i] ? count != 0 : count != 1) begin
      wrong++;
      check(1'b0, $sformatf(
            "seed 0x%0h pushed %0d times, DROPPED %0b", trial_seeds[i], count, trial_dropped[i]));
    end
  end
  check(wrong == 0, "every seed pushed once or reported DROPPED");
  $display("[%0d] two core resets: %0d seeds pushed, %0d reported DROPPED, %0d wrong", cycle,
           pushed_count, dropped_count, wrong);
  check(pushed_count > 0 && dropped_count > 0, "both outcomes occur in the sweep");
endtask

task automatic run_tap_tests();
  @(negedge tck);
  trst_n = 1'b1;
  seed_delay = 1;
  tap_idle(10);
  test_tap_access();
  test_tap_latency();
  test_tap_overrun();
  test_tap_seeds();
  test_tap_overrun_start();
  test_tap_collisions();
  test_tap_resets();
  test_tap_reset_counts();
  test_tap_double_core_reset();
endtask
