// kl_ssn_tdr unit testbench

`timescale 1ns / 1ps

// The node model and the monitors update their own state in order inside
// one process, so blocking assignments are intended there.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */

module tb_kl_ssn_tdr;
  import kl_ssn_pkg::*;
  import kl_ssn_tdr_model_pkg::*;

  localparam int unsigned HalfPeriod = 10;
  localparam int unsigned Seed = 32'h5EED_7D12;
  localparam int unsigned Transfer = TdrWidth + 1;

  // Declare the clock and resets
  logic                                  tck;
  wire                                   clk = tck;
  logic                                  rst_pin;
  logic             [               1:0] rst_sync_q;
  logic             [               1:0] tdr_sync_q;
  logic                                  rst_n;
  logic                                  tdr_rst_n;

  // Declare the engine ports
  logic                                  ssn_en;
  logic                                  job_valid;
  kl_ssn_job_t                           job;
  logic                                  seed_update;
  logic                                  seed_free;
  logic                                  cmd_start;
  logic                                  cmd_done;
  logic                                  rsp_valid;
  kl_ssn_rsp_t                           rsp;
  logic                                  rsp_ready;
  logic                                  hold;
  logic                                  idle;
  logic             [WaitLimitWidth-1:0] wait_limit;
  logic             [      GapWidth-1:0] gap;
  kl_ssn_tdr_port_t                      chip;
  kl_ssn_tdr_port_t                      inst;
  logic                                  inst_tdo;

  kl_ssn_tdr dut (
      .tck_i        (tck),
      .rst_ni       (rst_n),
      .tdr_rst_ni   (tdr_rst_n),
      .ssn_en_i     (ssn_en),
      .job_valid_i  (job_valid),
      .job_i        (job),
      .seed_update_o(seed_update),
      .seed_free_o  (seed_free),
      .cmd_start_o  (cmd_start),
      .cmd_done_o   (cmd_done),
      .rsp_valid_o  (rsp_valid),
      .rsp_o        (rsp),
      .rsp_ready_i  (rsp_ready),
      .hold_i       (hold),
      .idle_o       (idle),
      .wait_limit_i (wait_limit),
      .gap_i        (gap),
      .chip_i       (chip),
      .inst_o       (inst),
      .inst_tdo_i   (inst_tdo)
  );

  kl_ssn_tdr_model u_model (
      .tck_i (tck),
      .port_i(inst),
      .gap_i (gap),
      .tdo_o (inst_tdo)
  );

  initial tck = 1'b0;
  always #(HalfPeriod) tck = ~tck;

  // Make the resets as kl_ssn_top does
  // The network reset is asserted at once and released after two edges. The
  // port reset passes through two flops without a reset of their own.
  /* verilator lint_off SYNCASYNCNET */
  always_ff @(posedge tck or negedge rst_pin) begin
    if (!rst_pin) rst_sync_q <= 2'b00;
    else rst_sync_q <= {rst_sync_q[0], 1'b1};
  end
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge tck) tdr_sync_q <= {tdr_sync_q[0], rst_pin};

  assign rst_n = rst_sync_q[1];
  assign tdr_rst_n = tdr_sync_q[1];

  // Count the cases
  int passed = 0;
  int failed = 0;
  int case_passed;
  int case_failed;
  int monitor_errors = 0;
  int monitor_mark;
  int model_mark;
  int update_mark;
  int capture_mark;

  function automatic int now();
    return u_model.edge_no;
  endfunction

  function automatic void check(input bit ok, input string name);
    if (ok) begin
      passed++;
      case_passed++;
    end else begin
      failed++;
      case_failed++;
      $display("[edge %0d] FAIL: %s", now(), name);
    end
  endfunction

  function automatic void note(input string msg);
    monitor_errors++;
    if (monitor_errors <= 40) $display("[edge %0d] monitor: %s", now(), msg);
  endfunction

  // Model the node
  typedef struct {
    kl_ssn_job_t job;
    int          edge_no;
    bit          with_error;
    kl_ssn_rsp_t error;
  } freed_t;

  typedef struct {
    kl_ssn_rsp_t rsp;
    int          edge_no;
    int          first_edge;
  } received_t;

  kl_ssn_job_t script                  [$];
  bit          node_run = 1'b1;
  bit          presenting = 1'b0;
  kl_ssn_job_t presented = '0;
  bit          seed_unconfirmed = 1'b0;
  kl_ssn_job_t unconfirmed;
  bit          cmd_taken = 1'b0;
  int          ready_max = 0;
  int          ready_wait = 0;
  bit          ready_block = 1'b0;
  int          cmd_pause = 0;
  bit          waiting_before = 1'b0;
  kl_ssn_rsp_t waiting_rsp;
  int          rsp_first = 0;

  kl_ssn_job_t updated                 [$];
  int          update_edges            [$];
  freed_t      freed                   [$];
  received_t   received                [$];
  int          start_edges             [$];
  int          done_edges              [$];
  int          handover_edges          [$];
  int          takeback_edges          [$];
  int          first_captures          [$];
  bit          chip_owns = 1'b1;
  bit          after_takeback = 1'b0;
  int          takeback_edge;
  int          pulses_while_off = 0;

  function automatic void node_clear();
    presenting       = 1'b0;
    seed_unconfirmed = 1'b0;
    cmd_taken        = 1'b0;
    waiting_before   = 1'b0;
    ready_wait       = 0;
    script.delete();
  endfunction

  // Sample the cycle that ends at the next edge
  function automatic void node_sample();
    int k;
    bit engine_port;
    bit error_now;
    k = now();

    // Follow the port owner
    engine_port = !(inst.sel_access && inst.sel_seed);
    if (!engine_port && inst !== chip)
      note("inst_o differs from chip_i while the chip TAP has the port");
    if (!engine_port && !chip_owns) handover_edges.push_back(k);
    if (engine_port && chip_owns) begin
      takeback_edges.push_back(k);
      after_takeback = 1'b1;
      takeback_edge  = k;
      if (inst.capture_dr || inst.shift_dr || inst.update_dr) begin
        note("TAP state driven on the edge that took the port");
      end
    end else if (engine_port && after_takeback && inst.capture_dr) begin
      first_captures.push_back(k - takeback_edge);
      after_takeback = 1'b0;
    end
    chip_owns = !engine_port;

    if (!rst_n) begin
      node_clear();
      return;
    end
    // Trace the engine events with +trace
    if (u_model.trace && (seed_update || seed_free || cmd_start || cmd_done || rsp_valid)) begin
      $display("[edge %0d] node: update %0b free %0b start %0b done %0b", k, seed_update,
               seed_free, cmd_start, cmd_done);
      if (rsp_valid && rsp_ready) $display("[edge %0d] node: response %s", k, rsp_text(rsp));
    end

    // Follow the pulses
    if (chip_owns && !ssn_en && (seed_update || cmd_start)) pulses_while_off++;
    if (seed_update && seed_free) note("seed_update_o and seed_free_o in one cycle");
    if (engine_port && inst.capture_dr && waiting_before)
      note("capture started while a response waited");
    error_now = rsp_valid && rsp.kind == KindError && (!waiting_before);
    if (error_now && !seed_free) note("seed ERROR presented without seed_free_o");

    if (seed_free) begin
      if (seed_unconfirmed) begin
        freed.push_back('{unconfirmed, k, error_now, rsp});
        seed_unconfirmed = 1'b0;
      end else if (presenting && presented.kind == JobSeed && !seed_update) begin
        freed.push_back('{presented, k, error_now, rsp});
        presenting = 1'b0;
      end else begin
        note("seed_free_o with no seed to free");
      end
    end
    if (seed_update) begin
      if (!presenting || presented.kind != JobSeed) begin
        note("seed_update_o without a presented seed");
      end else if (seed_unconfirmed) begin
        note("second seed updated before the first was confirmed");
      end else begin
        seed_unconfirmed = 1'b1;
        unconfirmed      = presented;
        presenting       = 1'b0;
        updated.push_back(presented);
        update_edges.push_back(k);
      end
    end
    if (cmd_start) begin
      if (!presenting || presented.kind == JobSeed) begin
        note("cmd_start_o without a presented command");
      end else if (cmd_taken) begin
        note("cmd_start_o with a command already taken");
      end else begin
        cmd_taken  = 1'b1;
        presenting = 1'b0;
        start_edges.push_back(k);
      end
    end

    // Take the response
    if (rsp_valid) begin
      if (!waiting_before) rsp_first = k;
      else if (rsp !== waiting_rsp) note("rsp_o changed while it waited");
      if (rsp_ready) begin
        received.push_back('{rsp, k + 1, rsp_first});
        waiting_before = 1'b0;
        ready_wait = (ready_max > 0) ? int'($urandom_range(ready_max)) : 0;
      end else begin
        waiting_before = 1'b1;
        waiting_rsp    = rsp;
      end
    end else begin
      if (waiting_before) note("rsp_valid_o fell before the response moved");
      waiting_before = 1'b0;
    end
    if (cmd_done) begin
      if (!cmd_taken) note("cmd_done_o with no command taken");
      cmd_taken = 1'b0;
      done_edges.push_back(k);
      cmd_pause = int'($urandom_range(4));
    end

    // Check that idle means nothing in flight
    if (idle && (rsp_valid || seed_update || cmd_start || (seed_unconfirmed && !seed_free)
        || (cmd_taken && !cmd_done) || (engine_port && (inst.shift_dr || inst.update_dr))
        || (u_model.xfer_on && u_model.xfer_shifts < TdrWidth))) begin
      note("idle_o high with work in flight");
    end
  endfunction

  // Drive the inputs after the edge
  function automatic void node_drive();
    if (!rst_n) begin
      job_valid = 1'b0;
      rsp_ready = 1'b0;
      return;
    end
    if (ready_wait > 0) begin
      ready_wait--;
      rsp_ready = 1'b0;
    end else begin
      rsp_ready = !ready_block;
    end
    if (cmd_pause > 0) cmd_pause--;
    if (!presenting && node_run && script.size() > 0) begin
      if (script[0].kind == JobSeed || (!cmd_taken && cmd_pause == 0)) begin
        presented  = script.pop_front();
        presenting = 1'b1;
      end
    end
    job_valid = presenting;
    if (presenting) job = presented;
  endfunction

  initial begin
    forever begin
      @(negedge tck);
      node_sample();
      @(posedge tck);
      #1;
      node_drive();
    end
  end

  // Drive chip TAP traffic
  // Both selects are high, which the engine never drives, so every cycle
  // shows who has the port and the model ignores the traffic.
  always @(posedge tck) begin
    #1;
    chip.tdi        <= 1'($urandom);
    chip.capture_dr <= 1'($urandom);
    chip.shift_dr   <= 1'($urandom);
    chip.update_dr  <= 1'($urandom);
    chip.sel_access <= 1'b1;
    chip.sel_seed   <= 1'b1;
  end

  // Check that inst_o moves only at rising edges or with chip_i
  realtime last_rise;
  always @(posedge tck) last_rise = $realtime;
  always @(inst) begin
    if ($realtime - last_rise > 2.0) begin
      note($sformatf("inst_o changed %0.1f ns after the edge", $realtime - last_rise));
    end
  end

  // Build jobs and responses
  int seq = 0;
  int wait_limit_now = int'(WaitLimitReset);
  int gap_now = int'(GapReset);
  bit timing_checks;
  int reset_updates = 0;

  task automatic tick(input int count = 1);
    repeat (count) begin
      @(posedge tck);
      #2;
    end
  endtask

  function automatic int gap_edges();
    return (gap_now == 0) ? 1 : gap_now;
  endfunction

  function automatic kl_ssn_job_t seed_job();
    seq++;
    return '{kind: JobSeed, tag: WordWidth'(seq), data: {$urandom, $urandom}};
  endfunction

  function automatic kl_ssn_job_t write_job(input logic [11:0] addr, input logic [31:0] value);
    return '{kind: JobWrite, tag: {4'h0, addr}, data: {$urandom, value}};
  endfunction

  function automatic kl_ssn_job_t read_job(input logic [11:0] addr);
    return '{kind: JobRead, tag: {4'h0, addr}, data: {$urandom, $urandom}};
  endfunction

  function automatic kl_ssn_job_t collect_job(input int first, input int count);
    kl_ssn_collect_tag_t tag;
    tag             = '0;
    tag.first       = IntervalWidth'(first);
    tag.last_offset = IntervalWidth'(count - 1);
    return '{kind: JobCollect, tag: tag, data: {$urandom, $urandom}};
  endfunction

  function automatic kl_ssn_rsp_t result_rsp(input kl_ssn_answer_e answer, input kl_ssn_code_e code,
                                             input logic [11:0] addr, input logic [31:0] rdata);
    kl_ssn_result_tag_t tag;
    tag = '{answer: answer, code: code, addr: addr};
    return '{kind: KindResult, tag: tag, data: {32'h0, rdata}};
  endfunction

  function automatic kl_ssn_rsp_t signature_rsp(input kl_ssn_code_e code, input int interval,
                                                input logic [63:0] value);
    kl_ssn_signature_tag_t tag;
    tag          = '0;
    tag.code     = code;
    tag.interval = IntervalWidth'(interval);
    return '{kind: KindSignature, tag: tag, data: value};
  endfunction

  function automatic kl_ssn_rsp_t error_rsp(input kl_ssn_error_e code, input kl_ssn_job_t seed);
    kl_ssn_error_tag_t tag;
    tag      = '0;
    tag.code = code;
    tag.kind = KindSeed;
    return '{kind: KindError, tag: tag, data: {48'h0, seed.tag}};
  endfunction

  function automatic logic [11:0] golden_addr(input int interval, input int half);
    return LbistGoldenBase + 12'(8 * (interval % 64) + 4 * half);
  endfunction

  // Match a response, leaving out the request ADDR of an ERROR tag
  function automatic bit rsp_match(input kl_ssn_rsp_t seen, input kl_ssn_rsp_t expected);
    logic [15:0] mask;
    mask = (expected.kind == KindError) ? 16'hFFF0 : 16'hFFFF;
    return seen.kind == expected.kind && (seen.tag & mask) == (expected.tag & mask)
        && seen.data == expected.data;
  endfunction

  function automatic string rsp_text(input kl_ssn_rsp_t value);
    return $sformatf("kind %h tag %04h data %016h", value.kind, value.tag, value.data);
  endfunction

  // Open and close a scenario
  task automatic begin_case(input string name);
    $display("tb_kl_ssn_tdr: %s", name);
    case_passed  = 0;
    case_failed  = 0;
    monitor_mark = monitor_errors;
    model_mark   = u_model.errors;
    update_mark  = u_model.updates.size();
    capture_mark = u_model.captures.size();
    updated.delete();
    update_edges.delete();
    freed.delete();
    received.delete();
    start_edges.delete();
    done_edges.delete();
    handover_edges.delete();
    takeback_edges.delete();
    first_captures.delete();
    pulses_while_off = 0;

    // A run between scenarios takes the seeds out of the FIFO
    u_model.level = 0;
  endtask

  task automatic end_case(input string name);
    check(monitor_errors == monitor_mark, $sformatf("%s: port and handshake monitors clean", name));
    check(u_model.errors == model_mark, $sformatf("%s: TDR model saw a legal protocol", name));
    $display("tb_kl_ssn_tdr: %s done, %0d passed, %0d failed", name, case_passed, case_failed);
  endtask

  // Wait until the node and the engine have nothing left
  task automatic drain(input string name, input int limit = 20000);
    int quiet = 0;
    int waited = 0;
    while (quiet < 4 && waited < limit) begin
      tick();
      waited++;
      if (script.size() == 0 && !presenting && !seed_unconfirmed && !cmd_taken && idle
          && !rsp_valid)
        quiet++;
      else quiet = 0;
    end
    check(quiet >= 4, $sformatf("%s: engine idle with all work done", name));
  endtask

  // Change the settings while the engine is held idle
  task automatic configure(input int limit, input int gap_value);
    int waited = 0;
    hold = 1'b1;
    tick();
    while (!idle && waited < 20000) begin
      tick();
      waited++;
    end
    check(idle, "idle_o rises under hold_i");
    wait_limit     = WaitLimitWidth'(limit);
    gap            = GapWidth'(gap_value);
    wait_limit_now = limit;
    gap_now        = gap_value;
    tick();
    hold = 1'b0;
    tick();
  endtask

  // Compare the responses with the expected list
  function automatic void expect_responses(input string name, input kl_ssn_rsp_t expected[$]);
    check(received.size() == expected.size(), $sformatf(
          "%s: %0d responses, expected %0d", name, received.size(), expected.size()));
    for (int i = 0; i < expected.size() && i < received.size(); i++) begin
      check(rsp_match(received[i].rsp, expected[i]), $sformatf(
            "%s: response %0d is %s, expected %s",
            name,
            i,
            rsp_text(
                received[i].rsp
            ),
            rsp_text(
                expected[i]
            )
            ));
    end
  endfunction

  // Compare the seeds that reached the model
  function automatic void expect_seed_updates(input string name, input kl_ssn_job_t seeds[$]);
    logic [63:0] values[$];
    for (int i = update_mark; i < u_model.updates.size(); i++) begin
      if (u_model.updates[i].seed) values.push_back(u_model.updates[i].value);
    end
    check(values.size() == seeds.size(), $sformatf(
          "%s: %0d seed updates, expected %0d", name, values.size(), seeds.size()));
    for (int i = 0; i < seeds.size() && i < values.size(); i++) begin
      check(values[i] == seeds[i].data, $sformatf(
            "%s: seed update %0d is %016h, expected %016h", name, i, values[i], seeds[i].data));
    end
  endfunction

  // Check that every seed leaves once, in order, with its ERROR
  function automatic void expect_freed(input string name, input kl_ssn_job_t seeds[$],
                                       input kl_ssn_rsp_t errors[$]);
    check(freed.size() == seeds.size(), $sformatf(
          "%s: %0d seeds freed, expected %0d", name, freed.size(), seeds.size()));
    for (int i = 0; i < seeds.size() && i < freed.size(); i++) begin
      check(
          freed[i].job.tag == seeds[i].tag && freed[i].with_error == (errors[i].kind == KindError),
          $sformatf(
          "%s: freed seed %0d has sequence %0d and error %0b",
          name,
          i,
          freed[i].job.tag,
          freed[i].with_error
          ));
      if (errors[i].kind == KindError && freed[i].with_error) begin
        check(rsp_match(freed[i].error, errors[i]), $sformatf(
              "%s: ERROR with seed_free_o is %s", name, rsp_text(freed[i].error)));
      end
    end
  endfunction

  // Collect the access updates that reached the model
  function automatic void access_updates(output logic [63:0] values[$]);
    values.delete();
    for (int i = update_mark; i < u_model.updates.size(); i++) begin
      if (!u_model.updates[i].seed) values.push_back(u_model.updates[i].value);
    end
  endfunction

  function automatic logic [12:0] cmd_key(input logic [63:0] value);
    kl_ssn_access_cmd_t command;
    command = value;
    return {command.write, command.addr};
  endfunction

  // Count the access captures of the case
  function automatic int access_captures(input int from_edge, input int to_edge);
    int count = 0;
    for (int i = capture_mark; i < u_model.captures.size(); i++) begin
      if (!u_model.captures[i].seed && u_model.captures[i].edge_no >= from_edge
          && u_model.captures[i].edge_no <= to_edge)
        count++;
    end
    return count;
  endfunction

  // Find the last capture of one TDR before an edge
  function automatic int last_capture(input bit seed_tdr, input int until_edge);
    int found = -1;
    for (int i = capture_mark; i < u_model.captures.size(); i++) begin
      if (u_model.captures[i].seed == seed_tdr && u_model.captures[i].edge_no < until_edge)
        found = i;
    end
    return found;
  endfunction

  // Check the give-up against the wait limit
  function automatic void check_timeout(input string name, input bit seed_tdr,
                                        input int presented_edge);
    int last;
    int first;
    int prev;
    int waited;
    last = last_capture(seed_tdr, presented_edge);
    check(last >= 0 && (u_model.captures[last].pending || u_model.captures[last].full), $sformatf(
          "%s: the transfer before the timeout could not go", name));
    if (last < 0) return;
    first = last;
    prev  = -1;
    for (int i = last - 1; i >= capture_mark; i--) begin
      if (u_model.captures[i].seed != seed_tdr) continue;
      if (!(u_model.captures[i].pending || u_model.captures[i].full)) break;
      if (prev < 0) prev = i;
      first = i;
    end
    waited = u_model.captures[last].edge_no - u_model.captures[first].edge_no;
    $display("tb_kl_ssn_tdr: %s gave up %0d edges after the first blocked capture, limit %0d",
             name, waited, wait_limit_now);
    check(waited >= wait_limit_now - 1, $sformatf("%s: gave up after %0d edges", name, waited));
    if (prev >= 0) begin
      check(u_model.captures[prev].edge_no - u_model.captures[first].edge_no < wait_limit_now + 1,
            $sformatf("%s: the transfer before could already give up", name));
    end
    check(presented_edge - u_model.captures[last].edge_no <= int'(Transfer) + 2, $sformatf(
          "%s: timeout presented %0d edges after its capture",
          name,
          presented_edge - u_model.captures[last].edge_no
          ));
  endfunction

  // Check the response offset from its capture
  function automatic void check_response_time(input string name, input int index,
                                              input bit seed_tdr, input int low, input int high);
    int last;
    int offset;
    if (index >= received.size()) return;
    last   = last_capture(seed_tdr, received[index].first_edge);
    offset = (last < 0) ? -1 : received[index].first_edge - u_model.captures[last].edge_no;
    check(offset >= low && offset <= high, $sformatf(
          "%s: response %0d presented %0d edges after its capture", name, index, offset));
  endfunction

  // Wait for engine events
  typedef enum int {
    SeedUpdates,
    Responses,
    CmdStarts,
    AccessUpdates
  } event_e;

  function automatic int event_count(input event_e kind);
    int count = 0;
    case (kind)
      SeedUpdates: count = updated.size();
      Responses:   count = received.size();
      CmdStarts:   count = start_edges.size();
      default: begin
        foreach (u_model.updates[i]) if (!u_model.updates[i].seed) count++;
      end
    endcase
    return count;
  endfunction

  task automatic wait_for(input string name, input event_e kind, input int target,
                          input int limit = 20000);
    int waited = 0;
    while (event_count(
        kind
    ) < target && waited < limit) begin
      tick();
      waited++;
    end
    check(event_count(kind) >= target, $sformatf("%s: event came within %0d edges", name, limit));
  endtask

  // Stream seeds and measure the rate
  task automatic seed_stream(input string name, input int count, input int gap_value,
                             input int turnaround, input bit expect_rate);
    kl_ssn_job_t seeds        [$];
    kl_ssn_rsp_t none         [$];
    kl_ssn_rsp_t no_errors    [$];
    int          min_interval;
    int          max_interval;
    int          confirm;
    int          last_update;
    int          seed_base;
    configure(wait_limit_now, gap_value);
    u_model.seed_turnaround = turnaround;
    begin_case(name);
    seed_base = int'(u_model.seed_count);
    for (int i = 0; i < count; i++) begin
      seeds.push_back(seed_job());
      no_errors.push_back('0);
    end
    foreach (seeds[i]) script.push_back(seeds[i]);
    drain(name);
    expect_responses(name, none);
    expect_seed_updates(name, seeds);
    expect_freed(name, seeds, no_errors);
    check(int'(u_model.seed_count) == seed_base + count, $sformatf(
          "%s: TAP_SEED_COUNT went up by %0d", name, int'(u_model.seed_count) - seed_base));

    // Measure the rate at the model
    min_interval = 1 << 30;
    max_interval = 0;
    last_update  = -1;
    for (int i = update_mark; i < u_model.updates.size(); i++) begin
      if (last_update >= 0) begin
        min_interval = (u_model.updates[i].edge_no - last_update < min_interval)
            ? u_model.updates[i].edge_no - last_update : min_interval;
        max_interval = (u_model.updates[i].edge_no - last_update > max_interval)
            ? u_model.updates[i].edge_no - last_update : max_interval;
      end
      last_update = u_model.updates[i].edge_no;
    end
    $display("tb_kl_ssn_tdr: %s: %0d to %0d edges per seed, seed turnaround %0d", name,
             min_interval, max_interval, turnaround);
    if (expect_rate) begin
      check(min_interval == int'(Transfer) + gap_edges() && max_interval == min_interval, $sformatf(
            "%s: seeds every %0d to %0d edges, expected %0d",
            name,
            min_interval,
            max_interval,
            int'(Transfer) + gap_edges()
            ));
    end

    // Match seed_update_o with the Update-DR level
    for (
        int i = update_mark, j = 0; i < u_model.updates.size() && j < update_edges.size(); i++
    ) begin
      if (!u_model.updates[i].seed) continue;
      check(update_edges[j] == u_model.updates[i].edge_no - 1, $sformatf(
            "%s: seed_update_o in cycle %0d, Update-DR taken at edge %0d",
            name,
            update_edges[j],
            u_model.updates[i].edge_no
            ));
      j++;
    end

    // Check the confirm transfer after the last seed
    confirm = -1;
    for (int i = capture_mark; i < u_model.captures.size(); i++) begin
      if (u_model.captures[i].edge_no > last_update && confirm < 0) confirm = i;
    end
    check(confirm >= 0 && u_model.captures[confirm].seed, $sformatf(
          "%s: a seed-TDR transfer follows the last seed", name));
    if (confirm >= 0) begin
      $display("tb_kl_ssn_tdr: %s confirm capture %0d edges after the last update", name,
               u_model.captures[confirm].edge_no - last_update);
      if (expect_rate) begin
        check(u_model.captures[confirm].edge_no - last_update == gap_edges(), $sformatf(
              "%s: confirm capture %0d edges after the last update",
              name,
              u_model.captures[confirm].edge_no - last_update
              ));
      end
    end
    if (expect_rate) begin
      foreach (freed[i]) begin
        int cap;
        cap = last_capture(1'b1, freed[i].edge_no);
        check(
            cap >= 0 && freed[i].edge_no - u_model.captures[cap].edge_no >= 53
              && freed[i].edge_no - u_model.captures[cap].edge_no <= 55,
            $sformatf(
            "%s: seed %0d freed %0d edges after its confirming capture",
            name,
            i,
            (cap >= 0) ? freed[i].edge_no - u_model.captures[cap].edge_no : -1
            ));
      end
    end
    end_case(name);
  endtask

  task automatic seed_lost_case();
    kl_ssn_job_t seeds                                                      [$];
    kl_ssn_rsp_t expected                                                   [$];
    kl_ssn_rsp_t errors                                                     [$];
    string       name = "SEED_LOST for a dropped update under backpressure";
    ready_max = 40;
    begin_case(name);
    for (int i = 0; i < 5; i++) seeds.push_back(seed_job());
    u_model.drop_seed[seeds[2].data] = 1'b1;
    foreach (seeds[i]) begin
      errors.push_back((i == 2) ? error_rsp(ErrSeedLost, seeds[i]) : '0);
      script.push_back(seeds[i]);
    end
    expected.push_back(error_rsp(ErrSeedLost, seeds[2]));
    drain(name);
    expect_responses(name, expected);
    expect_seed_updates(name, seeds);
    expect_freed(name, seeds, errors);
    ready_max = 0;
    end_case(name);
  endtask

  task automatic seed_timeout_cases();
    kl_ssn_job_t seeds        [$];
    kl_ssn_rsp_t expected     [$];
    kl_ssn_rsp_t errors       [$];
    kl_ssn_job_t updated_seeds[$];
    string       name;

    configure(300, 8);

    // Hold the FIFO full before the update
    name = "SEED_TIMEOUT with a full FIFO";
    begin_case(name);
    u_model.fifo_full = 1'b1;
    seeds = '{seed_job(), seed_job()};
    script.push_back(seeds[0]);
    wait_for(name, Responses, 1, 3000);
    u_model.fifo_full = 1'b0;
    script.push_back(seeds[1]);
    drain(name);
    expected = '{error_rsp(ErrSeedTimeout, seeds[0])};
    errors   = '{error_rsp(ErrSeedTimeout, seeds[0]), '0};
    expect_responses(name, expected);
    updated_seeds = '{seeds[1]};
    expect_seed_updates(name, updated_seeds);
    expect_freed(name, seeds, errors);
    if (received.size() > 0) check_timeout(name, 1'b1, received[0].first_edge);
    end_case(name);

    // Stick PENDING after the update
    name = "SEED_TIMEOUT with PENDING stuck after the update";
    begin_case(name);
    seeds = '{seed_job(), seed_job()};
    script.push_back(seeds[0]);
    wait_for(name, SeedUpdates, 1, 2000);
    u_model.pending_stuck = 1'b1;
    wait_for(name, Responses, 1, 3000);
    u_model.pending_stuck = 1'b0;
    script.push_back(seeds[1]);
    drain(name);
    expected = '{error_rsp(ErrSeedTimeout, seeds[0])};
    errors   = '{error_rsp(ErrSeedTimeout, seeds[0]), '0};
    expect_responses(name, expected);
    expect_seed_updates(name, seeds);
    expect_freed(name, seeds, errors);
    if (received.size() > 0) check_timeout(name, 1'b1, received[0].first_edge);
    end_case(name);

    // Stick PENDING before the update
    name = "SEED_TIMEOUT with PENDING stuck before the update";
    begin_case(name);
    seeds = '{seed_job(), seed_job()};
    u_model.pending_stuck = 1'b1;
    script.push_back(seeds[0]);
    wait_for(name, Responses, 1, 3000);
    u_model.pending_stuck = 1'b0;
    script.push_back(seeds[1]);
    drain(name);
    expected = '{error_rsp(ErrSeedTimeout, seeds[0])};
    errors   = '{error_rsp(ErrSeedTimeout, seeds[0]), '0};
    expect_responses(name, expected);
    updated_seeds = '{seeds[1]};
    expect_seed_updates(name, updated_seeds);
    expect_freed(name, seeds, errors);
    if (received.size() > 0) check_timeout(name, 1'b1, received[0].first_edge);
    end_case(name);
  endtask

  // Run one access and check its RESULT
  task automatic access_case(input string name, input kl_ssn_job_t command,
                             input kl_ssn_rsp_t expected, input bit expect_update,
                             input int transfers);
    kl_ssn_rsp_t        list     [$];
    logic        [63:0] values   [$];
    int                 captures;
    begin_case(name);
    script.push_back(command);
    drain(name);
    list = '{expected};
    expect_responses(name, list);
    access_updates(values);
    check(values.size() == (expect_update ? 1 : 0), $sformatf(
          "%s: %0d access updates reached the model", name, values.size()));
    if (values.size() > 0) begin
      check(cmd_key(values[0]) == {command.kind == JobWrite, command.tag[11:0]}, $sformatf(
            "%s: command update carries %016h", name, values[0]));
      if (command.kind == JobWrite) begin
        check(values[0][31:0] == command.data[31:0], $sformatf(
              "%s: write data %08h", name, values[0][31:0]));
      end
    end
    check(start_edges.size() == 1 && done_edges.size() == 1, $sformatf(
          "%s: one cmd_start_o and one cmd_done_o", name));
    if (done_edges.size() == 1 && received.size() == 1) begin
      check(done_edges[0] >= received[0].edge_no - 1 && done_edges[0] <= received[0].edge_no + 2,
            $sformatf(
            "%s: cmd_done_o %0d edges from the response move",
            name,
            done_edges[0] - received[0].edge_no
            ));
    end
    if (start_edges.size() == 1 && done_edges.size() == 1 && received.size() > 0) begin
      check(start_edges[0] >= received[received.size()-1].edge_no - 1 &&
                done_edges[0] == start_edges[0] + 1, $sformatf(
            "%s: cmd_start_o (edge %0d) and cmd_done_o (edge %0d) after the last response (edge %0d)",
            name,
            start_edges[0],
            done_edges[0],
            received[received.size()-1].edge_no
            ));
    end
    if (transfers > 0 && done_edges.size() == 1) begin
      captures = access_captures(0, done_edges[0]);
      check(captures == transfers, $sformatf(
            "%s: %0d access transfers, expected %0d", name, captures, transfers));
    end
    if (timing_checks && expected.tag[13:12] inside {CodeOk, CodeSlverr}) begin
      check_response_time(name, 0, 1'b0, 52, 54);
    end
    end_case(name);
  endtask

  task automatic access_cases();
    logic [31:0] value;
    configure(300, 8);
    timing_checks = 1'b1;
    value         = $urandom;
    access_case("WRITE OK", write_job(12'h014, value), result_rsp(AnswerWrite, CodeOk, 12'h014, 0),
                1'b1, 2);
    access_case("READ OK returns the written value", read_job(12'h014), result_rsp(
                AnswerRead, CodeOk, 12'h014, value), 1'b1, 2);
    access_case("READ OK of an unwritten register", read_job(12'h05C), result_rsp(
                AnswerRead, CodeOk, 12'h05C, default_value(12'h05C)), 1'b1, 2);
    u_model.slverr_addr[12'h058] = 1'b1;
    access_case("WRITE SLVERR", write_job(12'h058, $urandom), result_rsp(
                AnswerWrite, CodeSlverr, 12'h058, 0), 1'b1, 2);
    access_case("READ SLVERR", read_job(12'h058), result_rsp(AnswerRead, CodeSlverr, 12'h058, 0),
                1'b1, 2);
    u_model.slverr_addr.delete();
    u_model.drop_addr[12'h020] = 1'b1;
    access_case("WRITE DROPPED", write_job(12'h020, $urandom), result_rsp(
                AnswerWrite, CodeDropped, 12'h020, 0), 1'b1, 2);
    u_model.drop_addr[12'h064] = 1'b1;
    access_case("READ DROPPED", read_job(12'h064), result_rsp(AnswerRead, CodeDropped, 12'h064, 0),
                1'b1, 2);
    u_model.slow_addr[12'h030] = 150;
    access_case("READ OK after PENDING retries", read_job(12'h030), result_rsp(
                AnswerRead, CodeOk, 12'h030, default_value(12'h030)), 1'b1, 4);
    timing_checks = 1'b0;

    // Keep the result pending past the wait limit
    u_model.slow_addr[12'h024] = 500;
    access_case("READ TIMEOUT waiting for the result", read_job(12'h024), result_rsp(
                AnswerRead, CodeTimeout, 12'h024, 0), 1'b1, 0);
    if (received.size() > 0) check_timeout("READ TIMEOUT", 1'b0, received[0].first_edge);

    // Stick PENDING so the command never goes
    u_model.pending_stuck = 1'b1;
    access_case_pending_stuck();
  endtask

  task automatic access_case_pending_stuck();
    kl_ssn_rsp_t        list                                     [$];
    logic        [63:0] values                                   [$];
    string              name = "WRITE TIMEOUT before the update";
    begin_case(name);
    script.push_back(write_job(12'h028, $urandom));
    wait_for(name, Responses, 1, 3000);
    u_model.pending_stuck = 1'b0;
    drain(name);
    list = '{result_rsp(AnswerWrite, CodeTimeout, 12'h028, 0)};
    expect_responses(name, list);
    access_updates(values);
    check(values.size() == 0, $sformatf("%s: %0d access updates", name, values.size()));
    if (received.size() > 0) check_timeout(name, 1'b0, received[0].first_edge);
    end_case(name);
  endtask

  task automatic start_cases();
    int           retries;
    int           update_edge;
    logic  [63:0] values      [$];
    string        name;
    configure(2000, 8);

    u_model.start_delay = 0;
    access_case("START with the counters cleared at the result", write_job(LbistRegCtrl, 32'h1),
                result_rsp(AnswerWrite, CodeOk, LbistRegCtrl, 0), 1'b1, 2);

    name = "START retries while the count is one above";
    u_model.start_delay = 200;
    access_case(name, write_job(LbistRegCtrl, 32'h1), result_rsp(
                AnswerWrite, CodeOk, LbistRegCtrl, 0), 1'b1, 0);
    access_updates(values);
    retries     = 0;
    update_edge = -1;
    for (int i = update_mark; i < u_model.updates.size(); i++) begin
      if (!u_model.updates[i].seed) update_edge = u_model.updates[i].edge_no;
    end
    for (int i = capture_mark; i < u_model.captures.size(); i++) begin
      if (!u_model.captures[i].seed && u_model.captures[i].edge_no > update_edge
          && !u_model.captures[i].pending && u_model.captures[i].count != 0)
        retries++;
    end
    $display("tb_kl_ssn_tdr: START captured %0d times with the count one above", retries);
    check(retries >= 2, $sformatf("%s: %0d captures with the count one above", name, retries));
    u_model.start_delay = 0;

    u_model.slverr_addr[LbistRegCtrl] = 1'b1;
    access_case("START refused with RESULT 2", write_job(LbistRegCtrl, 32'h1), result_rsp(
                AnswerWrite, CodeSlverr, LbistRegCtrl, 0), 1'b1, 2);
    u_model.slverr_addr.delete();
    access_case("CTRL write without START", write_job(LbistRegCtrl, 32'h2), result_rsp(
                AnswerWrite, CodeOk, LbistRegCtrl, 0), 1'b1, 2);
  endtask

  // Read a golden entry from the model
  function automatic logic [63:0] golden_value(input int interval);
    return {
      u_model.read_value(golden_addr(interval, 1)), u_model.read_value(golden_addr(interval, 0))
    };
  endfunction

  task automatic collect_case(input string name, input int first, input int count,
                              input kl_ssn_code_e codes[$], input logic [63:0] values[$],
                              input bit check_time);
    kl_ssn_rsp_t        expected [$];
    logic        [63:0] reads    [$];
    int                 captures;
    begin_case(name);
    for (int i = 0; i < count; i++) begin
      expected.push_back(signature_rsp(codes[i], (first + i) % 64, values[i]));
    end
    script.push_back(collect_job(first, count));
    drain(name, 40000);
    expect_responses(name, expected);
    access_updates(reads);
    check(reads.size() == 2 * count, $sformatf(
          "%s: %0d reads reached the model, expected %0d", name, reads.size(), 2 * count));
    for (int i = 0; i < reads.size() && i < 2 * count; i++) begin
      check(cmd_key(reads[i]) == {1'b0, golden_addr(first + i / 2, i % 2)}, $sformatf(
            "%s: read %0d addresses %03h", name, i, reads[i][43:32]));
    end
    check(start_edges.size() == 1 && done_edges.size() == 1, $sformatf(
          "%s: one cmd_start_o and one cmd_done_o", name));
    if (start_edges.size() == 1 && done_edges.size() == 1 && received.size() > 0) begin
      check(start_edges[0] >= received[received.size()-1].edge_no - 1 &&
                done_edges[0] == start_edges[0] + 1, $sformatf(
            "%s: cmd_start_o (edge %0d) and cmd_done_o (edge %0d) after the last response (edge %0d)",
            name,
            start_edges[0],
            done_edges[0],
            received[received.size()-1].edge_no
            ));
    end
    if (check_time && done_edges.size() == 1) begin
      captures = access_captures(0, done_edges[0]);
      check(captures == 2 * count + 1, $sformatf(
            "%s: %0d access transfers, expected %0d", name, captures, 2 * count + 1));
      for (int i = 0; i < received.size(); i++) check_response_time(name, i, 1'b0, 52, 54);
    end
    end_case(name);
  endtask

  task automatic collect_cases();
    kl_ssn_code_e codes[$];
    logic [63:0] values[$];
    configure(300, 8);

    codes  = '{CodeOk, CodeOk, CodeOk, CodeOk};
    values = '{golden_value(62), golden_value(63), golden_value(0), golden_value(1)};
    collect_case("COLLECT of four intervals across the wrap", 62, 4, codes, values, 1'b1);

    // Inject one fault per interval
    // The stale read follows an OK read, so its capture shows RESULT 1 and old data
    u_model.slverr_addr[golden_addr(10, 0)] = 1'b1;
    u_model.drop_addr[golden_addr(11, 0)] = 1'b1;
    u_model.stale_addr[golden_addr(12, 0)] = 1'b1;
    u_model.drop_addr[golden_addr(13, 0)] = 1'b1;
    u_model.slverr_addr[golden_addr(13, 1)] = 1'b1;
    u_model.slow_addr[golden_addr(14, 1)] = 500;
    codes = '{CodeSlverr, CodeDropped, CodeDropped, CodeDropped, CodeTimeout};
    values = '{
        golden_value(10) & 64'hFFFF_FFFF_0000_0000,
        golden_value(11) & 64'hFFFF_FFFF_0000_0000,
        golden_value(12) & 64'hFFFF_FFFF_0000_0000,
        64'h0,
        golden_value(14) & 64'h0000_0000_FFFF_FFFF
    };
    collect_case("COLLECT with SLVERR, DROPPED and TIMEOUT reads", 10, 5, codes, values, 1'b0);
    u_model.slverr_addr.delete();
    tick(600);

    // Lock the table as in a run
    u_model.slverr_all = 1'b1;
    codes = '{CodeSlverr, CodeSlverr};
    values = '{64'h0, 64'h0};
    collect_case("COLLECT during a run", 30, 2, codes, values, 1'b1);
    u_model.slverr_all = 1'b0;

    // Read back written entries
    u_model.regs[golden_addr(40, 0)] = $urandom;
    u_model.regs[golden_addr(40, 1)] = $urandom;
    codes = '{CodeOk};
    values = '{golden_value(40)};
    collect_case("COLLECT of one written interval", 40, 1, codes, values, 1'b1);
  endtask

  // Serve seeds and a command in arrival order
  task automatic order_case();
    kl_ssn_job_t seeds                                           [$];
    kl_ssn_job_t command;
    kl_ssn_rsp_t expected                                        [$];
    kl_ssn_rsp_t no_errors                                       [$];
    int          last_early;
    int          confirm;
    int          first_access;
    int          last_access;
    int          late_update;
    string       name = "seeds, WRITE and seed in arrival order";
    configure(300, 8);
    begin_case(name);
    seeds = '{seed_job(), seed_job(), seed_job()};
    command = write_job(12'h040, $urandom);
    no_errors = '{'0, '0, '0};
    script.push_back(seeds[0]);
    script.push_back(seeds[1]);
    script.push_back(command);
    script.push_back(seeds[2]);
    drain(name);
    expected = '{result_rsp(AnswerWrite, CodeOk, 12'h040, 0)};
    expect_responses(name, expected);
    expect_seed_updates(name, seeds);
    expect_freed(name, seeds, no_errors);
    last_early   = -1;
    late_update  = -1;
    first_access = -1;
    last_access  = -1;
    confirm      = -1;
    for (int i = update_mark; i < u_model.updates.size(); i++) begin
      if (u_model.updates[i].seed && u_model.updates[i].value == seeds[1].data)
        last_early = u_model.updates[i].edge_no;
      if (u_model.updates[i].seed && u_model.updates[i].value == seeds[2].data)
        late_update = u_model.updates[i].edge_no;
    end
    for (int i = capture_mark; i < u_model.captures.size(); i++) begin
      if (u_model.captures[i].edge_no > last_early && confirm < 0) confirm = i;
      if (!u_model.captures[i].seed && first_access < 0) first_access = i;
      if (!u_model.captures[i].seed) last_access = u_model.captures[i].edge_no;
    end
    check(confirm >= 0 && u_model.captures[confirm].seed && confirm < first_access, $sformatf(
          "%s: the last seed is confirmed before the command", name));
    check(late_update > last_access + int'(Transfer), $sformatf(
          "%s: the later seed waits for the command", name));
    end_case(name);
  endtask

  task automatic reset_fault_cases();
    kl_ssn_job_t seeds   [$];
    kl_ssn_rsp_t expected[$];
    kl_ssn_rsp_t errors  [$];
    string       name;
    configure(1000, 8);

    name = "core reset with a seed in flight";
    begin_case(name);
    u_model.seed_turnaround = 6;
    seeds = '{seed_job(), seed_job(), seed_job()};
    foreach (seeds[i]) script.push_back(seeds[i]);
    wait_for(name, SeedUpdates, 1, 2000);
    u_model.core_reset_req = 60;
    drain(name);
    expected = '{error_rsp(ErrSeedLost, seeds[0])};
    errors   = '{error_rsp(ErrSeedLost, seeds[0]), '0, '0};
    expect_responses(name, expected);
    expect_seed_updates(name, seeds);
    expect_freed(name, seeds, errors);
    check(u_model.level == 2, $sformatf("%s: FIFO holds %0d seeds", name, u_model.level));
    u_model.seed_turnaround = 4;
    end_case(name);

    name = "TAP reset with a seed in flight";
    begin_case(name);
    u_model.seed_turnaround = 6;
    seeds = '{seed_job(), seed_job()};
    foreach (seeds[i]) script.push_back(seeds[i]);
    wait_for(name, SeedUpdates, 1, 2000);
    u_model.tap_reset_req = 60;
    drain(name);
    expected.delete();
    errors = '{'0, '0};
    expect_responses(name, expected);
    expect_seed_updates(name, seeds);
    expect_freed(name, seeds, errors);
    u_model.seed_turnaround = 4;
    end_case(name);

    name = "core reset with a command in flight";
    begin_case(name);
    u_model.access_turnaround = 40;
    script.push_back(write_job(12'h044, $urandom));
    wait_for(name, AccessUpdates, event_count(AccessUpdates) + 1, 2000);
    u_model.core_reset_req = 60;
    drain(name);
    expected = '{result_rsp(AnswerWrite, CodeDropped, 12'h044, 0)};
    expect_responses(name, expected);
    end_case(name);

    name = "TAP reset with a command in flight";
    begin_case(name);
    script.push_back(read_job(12'h048));
    wait_for(name, AccessUpdates, event_count(AccessUpdates) + 1, 2000);
    u_model.tap_reset_req = 60;
    drain(name);
    expected = '{result_rsp(AnswerRead, CodeDropped, 12'h048, 0)};
    expect_responses(name, expected);
    u_model.access_turnaround = 8;
    end_case(name);
  endtask

  task automatic hold_cases();
    kl_ssn_job_t seeds                               [$];
    kl_ssn_job_t replaced;
    kl_ssn_job_t delivered                           [$];
    kl_ssn_rsp_t none                                [$];
    kl_ssn_rsp_t expected                            [$];
    int          waited;
    int          updates_at_idle;
    int          captures_at_idle;
    int          interval;
    string       name = "hold_i stops at a boundary";
    configure(300, 8);
    begin_case(name);
    for (int i = 0; i < 6; i++) seeds.push_back(seed_job());
    foreach (seeds[i]) script.push_back(seeds[i]);
    wait_for(name, SeedUpdates, 2, 2000);
    hold   = 1'b1;
    waited = 0;
    while (!idle && waited < 2000) begin
      tick();
      waited++;
    end
    $display("tb_kl_ssn_tdr: %s idle %0d edges after hold_i", name, waited);
    check(idle, $sformatf("%s: idle_o rises", name));
    check(updated.size() == freed.size(), $sformatf(
          "%s: %0d updated, %0d confirmed at idle", name, updated.size(), freed.size()));
    check(waited <= 2 * (int'(Transfer) + gap_edges()) + 4, $sformatf(
          "%s: idle after %0d edges", name, waited));
    updates_at_idle  = u_model.updates.size();
    captures_at_idle = u_model.captures.size();
    tick(300);
    check(u_model.updates.size() == updates_at_idle && u_model.captures.size() == captures_at_idle,
          $sformatf("%s: no transfer while held", name));
    check(idle, $sformatf("%s: idle_o stays high", name));

    // Replace the presented seed as FLUSH would and move the gap
    replaced  = presented;
    delivered = updated;
    if (presenting) begin
      presented = seed_job();
      job       = presented;
    end
    delivered.push_back(presented);
    foreach (script[i]) delivered.push_back(script[i]);
    gap     = 8'd12;
    gap_now = 12;
    tick();
    hold = 1'b0;
    drain(name);
    expect_responses(name, none);
    expect_seed_updates(name, delivered);
    check(replaced.tag == seeds[2].tag, $sformatf(
          "%s: the held engine took no job (seed %0d presented)", name, replaced.tag));
    interval = u_model.updates[u_model.updates.size()-1].edge_no
        - u_model.updates[u_model.updates.size()-2].edge_no;
    check(interval == int'(Transfer) + 12, $sformatf(
          "%s: seeds every %0d edges at the new GAP 12", name, interval));
    end_case(name);

    name = "hold_i during a command";
    begin_case(name);
    u_model.slow_addr[12'h04C] = 150;
    script.push_back(read_job(12'h04C));
    wait_for(name, AccessUpdates, event_count(AccessUpdates) + 1, 2000);
    hold   = 1'b1;
    waited = 0;
    while (!idle && waited < 3000) begin
      tick();
      waited++;
    end
    check(idle && done_edges.size() == 1 && received.size() == 1, $sformatf(
          "%s: idle only after the command has its result", name));
    hold = 1'b0;
    drain(name);
    expected = '{result_rsp(AnswerRead, CodeOk, 12'h04C, default_value(12'h04C))};
    expect_responses(name, expected);
    end_case(name);

    name = "response backpressure holds the next transfer";
    begin_case(name);
    ready_block = 1'b1;
    script.push_back(read_job(12'h050));
    script.push_back(seed_job());
    wait_for(name, AccessUpdates, event_count(AccessUpdates) + 1, 2000);
    waited = 0;
    while (!rsp_valid && waited < 2000) begin
      tick();
      waited++;
    end
    captures_at_idle = u_model.captures.size();
    tick(400);
    check(rsp_valid && u_model.captures.size() == captures_at_idle, $sformatf(
          "%s: no capture while the RESULT waits", name));
    ready_block = 1'b0;
    drain(name);
    check(received.size() == 1 && freed.size() == 1, $sformatf("%s: work resumes", name));
    end_case(name);
  endtask

  // Drop ssn_en_i and measure the hand-over
  task automatic enable_case(input string name, input kl_ssn_job_t jobs[$], input int trigger_kind,
                             input int stuck_mode, input int off_edges, input bit between_reads);
    int bound;
    int low_edge;
    int handover;
    int waited;
    bit stuck_set;
    begin_case(name);
    bound = 2 * (int'(Transfer) + gap_edges()) + wait_limit_now + 4;
    foreach (jobs[i]) script.push_back(jobs[i]);

    // Wait for the first seed or command update
    if (trigger_kind == 0) wait_for(name, SeedUpdates, 1, 3000);
    else wait_for(name, AccessUpdates, event_count(AccessUpdates) + 1, 3000);
    if (stuck_mode == 1) u_model.pending_stuck = 1'b1;
    tick(int'($urandom_range(30)));
    ssn_en = 1'b0;
    low_edge = now() + 1;
    waited = 0;
    stuck_set = stuck_mode == 1;
    while (handover_edges.size() == 0 && waited < bound + 200) begin
      tick();
      waited++;
      if (stuck_set && received.size() > 0) begin
        u_model.pending_stuck = 1'b0;
        stuck_set = 1'b0;
      end
    end
    u_model.pending_stuck = 1'b0;
    check(handover_edges.size() == 1, $sformatf("%s: the chip TAP gets the port", name));
    handover = (handover_edges.size() > 0) ? handover_edges[0] - low_edge : -1;
    $display("tb_kl_ssn_tdr: %s hand-over %0d edges after ssn_en_i fell, bound %0d", name,
             handover, bound);
    check(handover >= 0 && handover <= bound, $sformatf(
          "%s: hand-over after %0d edges, bound %0d", name, handover, bound));
    check(updated.size() == freed.size() && (between_reads || !cmd_taken), $sformatf(
          "%s: no seed or command open at the hand-over", name));
    check(!rsp_valid && u_model.access_busy == 1'b0, $sformatf(
          "%s: the last access has its result at the hand-over", name));
    tick(off_edges);
    check(chip_owns && pulses_while_off == 0, $sformatf(
          "%s: the engine stays off the port while ssn_en_i is low", name));
    first_captures.delete();
    after_takeback = 1'b0;
    ssn_en = 1'b1;
    drain(name, 40000);
    if (takeback_edges.size() > 0 && first_captures.size() > 0) begin
      check(first_captures[0] == 1, $sformatf(
            "%s: first capture %0d edges after the port came back", name, first_captures[0]));
    end
    end_case(name);
  endtask

  task automatic enable_cases();
    kl_ssn_job_t        jobs     [$];
    kl_ssn_job_t        seeds    [$];
    kl_ssn_rsp_t        expected [$];
    kl_ssn_rsp_t        no_errors[$];
    logic        [63:0] reads    [$];
    int                 waited;
    string              name;
    configure(300, 8);

    seeds = '{seed_job(), seed_job(), seed_job(), seed_job()};
    enable_case("ssn_en_i falls during a seed push", seeds, 0, 0, 200, 1'b0);
    no_errors = '{'0, '0, '0, '0};
    expect_seed_updates("seed push across the hand-over", seeds);
    expect_freed("seed push across the hand-over", seeds, no_errors);

    u_model.slow_addr[12'h054] = 120;
    jobs = '{write_job(12'h054, $urandom)};
    enable_case("ssn_en_i falls during a command", jobs, 1, 0, 150, 1'b0);
    expected = '{result_rsp(AnswerWrite, CodeOk, 12'h054, 0)};
    expect_responses("command across the hand-over", expected);

    seeds = '{seed_job(), seed_job()};
    enable_case("ssn_en_i falls with PENDING stuck on a seed", seeds, 0, 1, 100, 1'b0);
    expected = '{error_rsp(ErrSeedTimeout, seeds[0])};
    expect_responses("seed timeout before the hand-over", expected);

    // Interrupt a COLLECT
    name = "COLLECT continues after the port comes back";
    jobs = '{collect_job(20, 6)};
    enable_case(name, jobs, 1, 0, 300, 1'b1);
    expected.delete();
    for (int i = 0; i < 6; i++)
      expected.push_back(signature_rsp(CodeOk, 20 + i, golden_value(20 + i)));
    expect_responses(name, expected);
    access_updates(reads);
    check(reads.size() == 12, $sformatf("%s: %0d reads", name, reads.size()));
    for (int i = 0; i < reads.size() && i < 12; i++) begin
      check(cmd_key(reads[i]) == {1'b0, golden_addr(20 + i / 2, i % 2)}, $sformatf(
            "%s: read %0d addresses %03h", name, i, reads[i][43:32]));
    end

    // Drop ssn_en_i briefly inside an access
    name = "ssn_en_i low for a few edges inside a transfer";
    begin_case(name);
    seeds = '{seed_job(), seed_job()};
    foreach (seeds[i]) script.push_back(seeds[i]);
    wait_for(name, SeedUpdates, 1, 2000);
    tick(20);
    ssn_en = 1'b0;
    tick(5);
    ssn_en = 1'b1;
    drain(name);
    check(handover_edges.size() == 0, $sformatf("%s: the port stays with the engine", name));
    no_errors = '{'0, '0};
    expect_freed(name, seeds, no_errors);
    end_case(name);

    // Drop ssn_en_i while idle
    name = "ssn_en_i falls while idle";
    begin_case(name);
    tick(5);
    ssn_en = 1'b0;
    waited = 0;
    while (!chip_owns && waited < 100) begin
      tick();
      waited++;
    end
    $display("tb_kl_ssn_tdr: %s chip TAP has the port %0d edges later", name, waited);
    check(chip_owns && waited <= 2 * (int'(Transfer) + gap_edges()) + wait_limit_now + 4, $sformatf(
          "%s: hand-over after %0d edges", name, waited));
    tick(50);
    ssn_en = 1'b1;
    tick(5);
    end_case(name);
  endtask

  // Assert the network reset inside a transfer
  task automatic reset_at(input string name, input kl_ssn_job_t first_job, input int offset,
                          input int fraction, input int release_delay);
    kl_ssn_job_t             next_job;
    kl_ssn_tdr_port_t        pre_edge;
    int                      first_edge;
    int                      updates_before;
    int                      update_at_first;
    int                      late_updates;
    int                      waited;
    bit                      idle_ok;
    bit                      update_driven;
    logic             [63:0] values          [$];
    u_model.level = 0;
    script.push_back(first_job);
    if (offset >= 0) begin
      tick(offset);
    end else begin
      // Find the cycle that drives the Update-DR
      waited = 0;
      while (!(inst.update_dr && !(inst.sel_access && inst.sel_seed)) && waited < 1000) begin
        tick();
        waited++;
      end
    end

    // Assert inside the cycle, then sample around the edge
    repeat (fraction) #1;
    rst_pin = 1'b0;
    u_model.cut_ok = 1'b1;
    updates_before = u_model.updates.size();
    first_edge = now() + 1;
    repeat (17 - fraction) #1;
    #0.5;
    pre_edge = inst;
    update_driven = pre_edge.update_dr && !(pre_edge.sel_access && pre_edge.sel_seed);
    @(posedge tck);
    #0.5;
    idle_ok = inst === chip;
    repeat (3) begin
      @(negedge tck);
      idle_ok &= inst === chip;
    end
    update_at_first = 0;
    late_updates    = 0;
    for (int i = updates_before; i < u_model.updates.size(); i++) begin
      if (u_model.updates[i].edge_no == first_edge) update_at_first++;
      else late_updates++;
    end
    check(idle_ok, $sformatf("%s, offset %0d: inst_o idle from the first edge", name, offset));
    check(late_updates == 0 && update_at_first <= 1, $sformatf(
          "%s, offset %0d: no update after the first edge", name, offset));
    if (update_driven) begin
      reset_updates++;
      check(update_at_first == 1, $sformatf(
            "%s, offset %0d: update of the reset cycle taken whole", name, offset));
    end

    // Release and give a new job at once
    @(posedge tck);
    repeat (fraction / 2 + 1) #1;
    rst_pin = 1'b1;
    while (!rst_n) @(posedge tck);
    #2;
    tick(release_delay);
    node_clear();
    u_model.cut_ok = 1'b0;
    updates_before = u_model.updates.size();
    next_job = (first_job.kind == JobSeed) ? seed_job() : read_job(12'h05C);
    script.push_back(next_job);
    waited = 0;
    while (!(script.size() == 0 && !presenting && !seed_unconfirmed && !cmd_taken && idle
             && !rsp_valid) && waited < 3000) begin
      tick();
      waited++;
    end
    values.delete();
    for (int i = updates_before; i < u_model.updates.size(); i++) begin
      values.push_back(u_model.updates[i].value);
    end
    if (next_job.kind == JobSeed) begin
      check(
          values.size() == 1 && values[0] == next_job.data && freed.size() > 0
            && freed[freed.size()-1].job.tag == next_job.tag && !freed[freed.size()-1].with_error,
          $sformatf("%s, offset %0d: a seed after the release is delivered", name, offset));
    end else begin
      check(values.size() == 1 && received.size() > 0 && rsp_match(
            received[received.size()-1].rsp,
            result_rsp(
                AnswerRead, CodeOk, 12'h05C, default_value(12'h05C))
            ), $sformatf("%s, offset %0d: a READ after the release is OK", name, offset));
    end
    tick(int'($urandom_range(3)));
  endtask

  task automatic reset_sweep();
    string name;
    configure(300, 8);
    name = "network reset during a seed transfer";
    begin_case(name);
    for (int offset = 0; offset < 160; offset += (offset >= 58 && offset < 76) ? 1 : 5) begin
      reset_at(name, seed_job(), offset, 1 + int'($urandom_range(17)), offset % 3);
    end
    for (int i = 0; i < 6; i++) begin
      reset_at(name, seed_job(), -1, 1 + int'($urandom_range(17)), i % 3);
    end
    $display("tb_kl_ssn_tdr: %0d resets fell in a cycle that drove Update-DR", reset_updates);
    end_case(name);

    name = "network reset during a command";
    reset_updates = 0;
    begin_case(name);
    for (int offset = 0; offset < 160; offset += (offset >= 58 && offset < 76) ? 1 : 6) begin
      reset_at(name, write_job(12'h060, $urandom), offset, 1 + int'($urandom_range(17)),
               offset % 3);
    end
    for (int i = 0; i < 6; i++) begin
      reset_at(name, write_job(12'h060, $urandom), -1, 1 + int'($urandom_range(17)), i % 3);
    end
    $display("tb_kl_ssn_tdr: %0d resets fell in a cycle that drove Update-DR", reset_updates);
    end_case(name);
  endtask

  // Run the scenarios
  initial begin
    void'($urandom(Seed));
    rst_pin    = 1'b0;
    ssn_en     = 1'b1;
    job_valid  = 1'b0;
    job        = '0;
    rsp_ready  = 1'b1;
    hold       = 1'b0;
    wait_limit = WaitLimitReset;
    gap        = GapReset;
    chip       = '{default: 1'b1};
    tick(5);
    check(inst === chip, "the chip TAP has the port in reset");
    rst_pin = 1'b1;
    tick(4);

    begin_case("reset");
    check(idle === 1'b1, "idle_o after reset");
    check(rsp_valid === 1'b0 && seed_update === 1'b0 && cmd_start === 1'b0,
          "no pulses after reset");
    end_case("reset");

    seed_stream("seeds stream at GAP 8", 6, 8, 4, 1'b1);
    seed_stream("seeds stream at GAP 0", 4, 0, 1, 1'b1);
    seed_stream("seeds stream at GAP 20", 4, 20, 4, 1'b1);
    seed_stream("seeds with a turnaround above GAP", 4, 8, 30, 1'b0);
    ready_max = 30;
    seed_stream("seeds with response backpressure", 5, 8, 4, 1'b0);
    ready_max = 0;
    seed_lost_case();
    seed_timeout_cases();
    access_cases();
    start_cases();
    collect_cases();
    order_case();
    reset_fault_cases();
    hold_cases();
    enable_cases();
    reset_sweep();

    $display("tb_kl_ssn_tdr: %0d edges simulated", now());
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Stop a hung bench
  localparam longint unsigned WatchdogCycles = 3_000_000;
  `include "kl_watchdog.svh"

endmodule
