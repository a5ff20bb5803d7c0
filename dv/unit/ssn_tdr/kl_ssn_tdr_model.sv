// LBIST TDR model for the TDR engine bench

// The model updates its state in order inside one clocked process, so
// blocking assignments are intended there, and its state starts from the
// declared values.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off UNUSEDSIGNAL */

// Keep the shared types beside the model that fills them
/* verilator lint_off DECLFILENAME */
package kl_ssn_tdr_model_pkg;

  // Record one Update-DR
  typedef struct {
    int          edge_no;
    bit          seed;
    logic [63:0] value;
    bit          taken;
  } tdr_update_t;

  // Record one Capture-DR
  typedef struct {
    int          edge_no;
    bit          seed;
    bit          pending;
    bit          full;
    logic [1:0]  result;
    int          count;
    logic [63:0] status;
  } tdr_capture_t;

  // Derive the value of an unwritten register
  function automatic logic [31:0] default_value(logic [11:0] addr);
    return {4'hA, addr, 4'h5, ~addr};
  endfunction

endpackage
/* verilator lint_on DECLFILENAME */

module kl_ssn_tdr_model
  import kl_ssn_pkg::*;
  import kl_ssn_tdr_model_pkg::*;
(
    input  logic                            tck_i,
    input  kl_ssn_tdr_port_t                port_i,
    input  logic             [GapWidth-1:0] gap_i,
    output logic                            tdo_o
);

  // Set the faults and timing
  int                  access_turnaround = 8;
  int                  seed_turnaround = 4;
  int                  start_delay = 0;
  bit                  fifo_full = 1'b0;
  bit                  pending_stuck = 1'b0;
  bit                  slverr_all = 1'b0;
  bit                  slverr_addr            [logic [11:0]];
  bit                  drop_addr              [logic [11:0]];
  bit                  stale_addr             [logic [11:0]];
  int                  slow_addr              [logic [11:0]];
  bit                  drop_seed              [logic [63:0]];
  int                  slow_seed              [logic [63:0]];
  int                  core_reset_req = 0;
  int                  tap_reset_req = 0;
  bit                  cut_ok = 1'b0;

  // Record what the engine did
  int                  edge_no = 0;
  tdr_update_t         updates                [$];
  tdr_capture_t        captures               [$];
  int                  errors = 0;
  int                  fault_edge = -1;

  // Hold the shift register of both TDRs
  logic         [63:0] shift_q = '0;

  // Hold the access command state
  bit                  access_busy = 1'b0;
  int                  access_done_edge;
  bit                  access_write;
  logic         [11:0] access_addr;
  logic         [31:0] access_wdata;
  bit                  access_lost = 1'b0;
  logic         [ 1:0] result = TdrResultNone;
  logic         [31:0] rdata = '0;
  logic         [15:0] cmd_count = '0;
  int                  start_clear_edge = -1;
  logic         [31:0] regs                   [logic [11:0]];

  // Hold the seed state
  bit                  seed_busy = 1'b0;
  int                  seed_done_edge;
  logic         [20:0] seed_count = '0;
  int                  level = 0;
  bit                  seed_dropped = 1'b0;

  // Show PENDING until this edge after a reset
  int                  valid_from = 0;

  // Track the transfer in progress
  bit                  xfer_on = 1'b0;
  bit                  xfer_seed;
  int                  xfer_shifts;
  int                  xfer_capture_edge;
  bit                  xfer_may_update;
  int                  slot_edge = -1;
  int                  slot_gap;
  bit                  trace = 1'b0;

  initial trace = $test$plusargs("trace");

  function automatic void error(input string msg);
    errors++;
    if (errors <= 20) $display("[edge %0d] model: %s", edge_no, msg);
  endfunction

  function automatic logic [31:0] read_value(input logic [11:0] addr);
    return regs.exists(addr) ? regs[addr] : default_value(addr);
  endfunction

  function automatic bit access_pending();
    return access_busy || edge_no < valid_from || pending_stuck;
  endfunction

  function automatic bit seed_pending();
    return seed_busy || edge_no < valid_from || pending_stuck;
  endfunction

  function automatic int level_shown();
    return fifo_full ? FifoDepth : level + int'(seed_busy);
  endfunction

  function automatic logic [63:0] access_status();
    kl_ssn_access_status_t status;
    status           = '0;
    status.cmd_count = cmd_count;
    status.result    = result;
    status.pending   = access_pending();
    if (result == TdrResultDone) status.rdata = rdata;
    return status;
  endfunction

  function automatic logic [63:0] seed_status();
    kl_ssn_seed_status_t status;
    status            = '0;
    status.seed_count = seed_count;
    status.level      = FifoLevelWidth'(level_shown());
    status.dropped    = seed_dropped;
    status.pending    = seed_pending();
    return status;
  endfunction

  // Finish the command in flight
  function automatic void finish_access();
    bit start;
    access_busy = 1'b0;
    cmd_count++;
    if (access_lost) begin
      result = TdrResultNone;
      rdata  = '0;
      return;
    end
    if (slverr_all || slverr_addr.exists(access_addr)) begin
      result = TdrResultError;
      rdata  = '0;
      return;
    end
    result = TdrResultDone;
    rdata  = access_write ? '0 : read_value(access_addr);
    if (access_write) regs[access_addr] = access_wdata;

    // Clear the counters at START
    start = access_write && access_addr == LbistRegCtrl && access_wdata[0];
    if (start && start_delay == 0) begin
      cmd_count  = '0;
      seed_count = '0;
    end else if (start) begin
      start_clear_edge = edge_no + start_delay;
    end
  endfunction

  // Finish the seed in flight
  function automatic void finish_seed();
    seed_busy = 1'b0;
    if (fifo_full || level >= FifoDepth) begin
      seed_dropped = 1'b1;
    end else begin
      seed_dropped = 1'b0;
      level++;
      seed_count++;
    end
  endfunction

  // Take an access Update-DR
  function automatic void take_access(input logic [63:0] value);
    kl_ssn_access_cmd_t command;
    tdr_update_t        update;
    command = value;
    update  = '{edge_no: edge_no, seed: 1'b0, value: value, taken: 1'b0};
    if (!command.valid) begin
      error("update of a status-only access value");
    end else if (access_busy) begin
      error("access update while a command is in flight");
    end else if (edge_no < valid_from) begin
      result = TdrResultDropped;
    end else if (drop_addr.exists(command.addr)) begin
      drop_addr.delete(command.addr);
      result = TdrResultDropped;
    end else if (stale_addr.exists(command.addr)) begin
      stale_addr.delete(command.addr);
    end else begin
      access_busy      = 1'b1;
      access_lost      = 1'b0;
      access_write     = command.write;
      access_addr      = command.addr;
      access_wdata     = command.wdata;
      access_done_edge = edge_no + access_turnaround;
      if (slow_addr.exists(command.addr)) begin
        access_done_edge = edge_no + slow_addr[command.addr];
        slow_addr.delete(command.addr);
      end
      update.taken = 1'b1;
    end
    updates.push_back(update);
    if (trace)
      $display("[edge %0d] model: access update %016h taken %0b", edge_no, value, update.taken);
  endfunction

  // Take a seed Update-DR
  function automatic void take_seed(input logic [63:0] value);
    tdr_update_t update;
    update = '{edge_no: edge_no, seed: 1'b1, value: value, taken: 1'b0};
    if (seed_busy) begin
      error("seed update while a seed is in flight");
      seed_dropped = 1'b1;
    end else if (edge_no < valid_from) begin
      seed_dropped = 1'b1;
    end else if (drop_seed.exists(value)) begin
      drop_seed.delete(value);
      seed_dropped = 1'b1;
    end else begin
      seed_busy      = 1'b1;
      seed_done_edge = edge_no + seed_turnaround;
      if (slow_seed.exists(value)) begin
        seed_done_edge = edge_no + slow_seed[value];
        slow_seed.delete(value);
      end
      update.taken = 1'b1;
    end
    updates.push_back(update);
    if (trace)
      $display("[edge %0d] model: seed update %016h taken %0b", edge_no, value, update.taken);
  endfunction

  // Apply the reset knobs
  // A core reset drops the work in flight and clears the counters and the
  // FIFO. A TAP reset loses the result of a command in flight, which still
  // completes and counts.
  function automatic void apply_resets();
    if (core_reset_req > 0) begin
      if (access_busy) result = TdrResultDropped;
      if (seed_busy) seed_dropped = 1'b1;
      access_busy      = 1'b0;
      seed_busy        = 1'b0;
      cmd_count        = '0;
      seed_count       = '0;
      level            = 0;
      start_clear_edge = -1;
      valid_from       = edge_no + core_reset_req;
      fault_edge       = edge_no;
      core_reset_req   = 0;
    end
    if (tap_reset_req > 0) begin
      if (access_busy) access_lost = 1'b1;
      result        = TdrResultNone;
      valid_from    = edge_no + tap_reset_req;
      fault_edge    = edge_no;
      tap_reset_req = 0;
    end
  endfunction

  function automatic void capture(input bit seed);
    tdr_capture_t entry;
    int           gap;
    gap = slot_gap;
    if (xfer_on && !cut_ok) error($sformatf("capture after %0d shifts of a transfer", xfer_shifts));
    if (slot_edge >= 0 && edge_no - slot_edge < gap) begin
      error($sformatf("capture %0d edges after the last transfer, GAP %0d", edge_no - slot_edge, gap
            ));
    end
    shift_q = seed ? seed_status() : access_status();
    entry = '{
        edge_no: edge_no,
        seed: seed,
        pending: seed ? seed_pending() : access_pending(),
        full: seed && level_shown() >= FifoDepth,
        result: result,
        count: seed ? int'(seed_count) : int'(cmd_count),
        status: shift_q
    };
    captures.push_back(entry);
    if (trace) begin
      $display("[edge %0d] model: capture %s pending %0b full %0b result %0d count %0d", edge_no,
               seed ? "seed" : "access", entry.pending, entry.full, entry.result, entry.count);
    end
    xfer_on           = 1'b1;
    xfer_seed         = seed;
    xfer_shifts       = 0;
    xfer_capture_edge = edge_no;
    xfer_may_update   = !entry.pending && !entry.full;
  endfunction

  function automatic void shift(input bit seed, input logic tdi);
    if (!xfer_on) error("shift without a capture");
    else if (seed != xfer_seed) error("select changed inside a transfer");
    xfer_shifts++;
    if (xfer_shifts > TdrWidth) error("more than 64 shift edges");
    shift_q = {tdi, shift_q[63:1]};
  endfunction

  function automatic void update(input bit seed);
    bit pending_now;
    if (!xfer_on || xfer_shifts != TdrWidth || seed != xfer_seed
        || edge_no != xfer_capture_edge + TdrWidth + 1) begin
      error("update that does not end a whole transfer of the same TDR");
    end
    if (!xfer_may_update) error("update after a capture that showed PENDING or a full FIFO");
    pending_now = seed ? seed_pending() : access_pending();
    if (pending_now && fault_edge < xfer_capture_edge) error("update while PENDING is set");
    if (seed) take_seed(shift_q);
    else take_access(shift_q);
    xfer_on   = 1'b0;
    slot_edge = edge_no;
    slot_gap  = (gap_i == 0) ? 1 : int'(gap_i);
  endfunction

  always @(posedge tck_i) begin
    kl_ssn_tdr_port_t port;
    int               ops;
    port = port_i;
    edge_no++;

    // Complete the work in flight
    if (access_busy && edge_no >= access_done_edge) finish_access();
    if (seed_busy && edge_no >= seed_done_edge) finish_seed();
    if (start_clear_edge >= 0 && edge_no >= start_clear_edge) begin
      cmd_count        = '0;
      seed_count       = '0;
      start_clear_edge = -1;
    end
    apply_resets();

    // Decode the port
    // Both selects high marks chip TAP traffic, which never reaches the TDRs
    ops = int'(port.capture_dr) + int'(port.shift_dr) + int'(port.update_dr);
    if (port.sel_access && port.sel_seed) begin
      if (xfer_on && !cut_ok) error("transfer cut by the hand-over to the chip TAP");
      xfer_on   = 1'b0;
      slot_edge = -1;
    end else if (ops > 1) begin
      error("more than one of capture, shift and update");
    end else if (ops == 1 && !port.sel_access && !port.sel_seed) begin
      error("TAP state without a select");
    end else if (port.capture_dr) begin
      capture(port.sel_seed);
    end else if (port.shift_dr) begin
      shift(port.sel_seed, port.tdi);
    end else if (port.update_dr) begin
      update(port.sel_seed);
    end else if (xfer_on) begin
      if (xfer_shifts == TdrWidth) begin
        xfer_on   = 1'b0;
        slot_edge = edge_no;
        slot_gap  = (gap_i == 0) ? 1 : int'(gap_i);
      end else begin
        if (!cut_ok) error($sformatf("transfer cut after %0d shifts", xfer_shifts));
        xfer_on   = 1'b0;
        slot_edge = -1;
      end
    end
    tdo_o <= shift_q[0];
  end

  initial tdo_o = 1'b0;

endmodule
