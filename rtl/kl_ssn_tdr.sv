// Streaming-scan network TDR engine

`include "kl_assert.svh"

module kl_ssn_tdr
  import kl_ssn_pkg::*;
(
    input  logic                                  tck_i,
    input  logic                                  rst_ni,
    input  logic                                  tdr_rst_ni,
    input  logic                                  ssn_en_i,
    input  logic                                  job_valid_i,
    input  kl_ssn_job_t                           job_i,
    output logic                                  seed_update_o,
    output logic                                  seed_free_o,
    output logic                                  cmd_start_o,
    output logic                                  cmd_done_o,
    output logic                                  rsp_valid_o,
    output kl_ssn_rsp_t                           rsp_o,
    input  logic                                  rsp_ready_i,
    input  logic                                  hold_i,
    output logic                                  idle_o,
    input  logic             [WaitLimitWidth-1:0] wait_limit_i,
    input  logic             [      GapWidth-1:0] gap_i,
    input  kl_ssn_tdr_port_t                      chip_i,
    output kl_ssn_tdr_port_t                      inst_o,
    input  logic                                  inst_tdo_i
);

  // Captured bits the engine reads, which end with the counter of each TDR
  localparam int unsigned SeedCountLsb = 32;
  localparam int unsigned SeedLevelMsb = FifoLevelWidth + 2;
  localparam int unsigned AccessCountLsb = 36;
  localparam int unsigned AccessPendingBit = 32;
  localparam int unsigned SeedStatusBits = SeedCountLsb + SeedCountWidth;
  localparam int unsigned AccessStatusBits = AccessCountLsb + CmdCountWidth;
  localparam int unsigned CountLowWidth = SeedCountWidth - CmdCountWidth;
  localparam int unsigned TailBits = TdrWidth - SeedStatusBits;

  // Transfer steps
  localparam int unsigned StepWidth = GapWidth;
  localparam logic [StepWidth-1:0] LastShift = StepWidth'(TdrWidth - 1);
  localparam logic [StepWidth-1:0] SeedDecide = StepWidth'(SeedStatusBits);
  localparam logic [StepWidth-1:0] AccessDecide = StepWidth'(AccessStatusBits);

  localparam int unsigned ReadWidth = IntervalWidth + 1;
  localparam logic [FifoLevelWidth-1:0] FifoFull = FifoLevelWidth'(FifoDepth);
  localparam logic [SeedCountWidth-1:0] SeedStep = SeedCountWidth'(1);
  localparam logic [SeedCountWidth-1:0] CmdStep = SeedStep << CountLowWidth;

  typedef enum logic [1:0] {
    PhaseIdle    = 2'd0,
    PhaseCapture = 2'd1,
    PhaseShift   = 2'd2,
    PhaseUpdate  = 2'd3
  } phase_e;

  typedef enum logic [1:0] {
    RspError     = 2'd0,
    RspResult    = 2'd1,
    RspSignature = 2'd2
  } rsp_e;

  // Transfer sequencing
  phase_e                                     phase_q;
  phase_e                                     phase_d;
  logic                  [     StepWidth-1:0] step_q;
  logic                  [     StepWidth-1:0] step_d;
  logic                                       xfer_seed_q;
  logic                                       xfer_seed_d;
  logic                                       old_q;
  logic                                       old_d;
  logic                                       new_q;
  logic                                       new_d;
  logic                                       go_q;
  logic                                       go_d;
  logic                  [      TdrWidth-1:0] shift_q;
  logic                  [      TdrWidth-1:0] load_word;
  logic                                       status_shift;

  // Start of a transfer
  logic                                       start_allowed;
  logic                                       rsp_free;
  logic                                       job_changing;
  logic                                       want_next_read;
  logic                                       want_job;
  logic                                       start;
  logic                                       start_seed;
  logic                                       paused;

  // Seeds and reads in flight
  logic                                       seed_out_q;
  logic                                       seed_out_d;
  logic                                       acc_out_q;
  logic                                       acc_out_d;
  logic                  [     ReadWidth-1:0] read_q;
  logic                  [     ReadWidth-1:0] read_d;
  logic                                       sent_all_q;
  logic                                       sent_all_d;
  logic                  [SeedCountWidth-1:0] base_q;
  logic                  [SeedCountWidth-1:0] base_d;
  logic                  [SeedCountWidth-1:0] count_now;
  kl_ssn_code_e                               lo_code_q;
  kl_ssn_code_e                               lo_code_d;

  // Presented command
  logic                                       cmd_busy;
  logic                                       start_rule;
  logic                  [     ReadWidth-1:0] last_read;
  logic                                       last_now;
  logic                                       more_reads;
  logic                  [ IntervalWidth-1:0] new_interval;
  kl_ssn_access_cmd_t                         access_word;

  // The reserved tag bits go unused
  /* verilator lint_off UNUSEDSIGNAL */
  kl_ssn_collect_tag_t                        job_range;
  /* verilator lint_on UNUSEDSIGNAL */

  // Wait limit
  logic                                       waiting_q;
  logic                                       waiting_d;
  logic                  [WaitLimitWidth-1:0] remaining_q;
  logic                  [WaitLimitWidth-1:0] remaining_d;

  // Decision on the captured status
  // Only the flags, the counters and the read data of the status are read
  /* verilator lint_off UNUSEDSIGNAL */
  kl_ssn_seed_status_t                        seed_status;
  kl_ssn_access_status_t                      access_status;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  [SeedCountWidth-1:0] count_top;
  logic                                       decide;
  logic                                       pending;
  logic                                       fifo_full;
  logic                                       count_hit;
  logic                                       settle;
  kl_ssn_code_e                               access_code;
  kl_ssn_code_e                               old_code;
  logic                  [ HostDataWidth-1:0] old_word;
  kl_ssn_code_e                               fail_code;
  logic                                       old_blocked;
  logic                                       new_go;
  logic                                       new_blocked;
  logic                                       blocked;
  logic                                       give_up;
  logic                                       old_done;
  logic                                       new_fail;

  // Responses
  logic                                       rsp_valid_q;
  logic                                       rsp_valid_d;
  rsp_e                                       rsp_kind_q;
  rsp_e                                       rsp_kind_d;
  kl_ssn_code_e                               rsp_code_q;
  kl_ssn_code_e                               rsp_code_d;
  logic                  [ IntervalWidth-1:0] rsp_interval_q;
  logic                  [ IntervalWidth-1:0] rsp_interval_d;
  logic                                       rsp_last_q;
  logic                                       rsp_last_d;
  logic                  [ HostDataWidth-1:0] word_lo_q;
  logic                  [ HostDataWidth-1:0] word_lo_d;
  logic                                       rsp_lo_q;
  logic                                       rsp_lo_d;
  logic                                       rsp_hi_q;
  logic                                       rsp_hi_d;
  logic                                       second_q;
  logic                                       second_d;
  logic                                       seed_free_q;
  logic                                       seed_free_d;
  logic                                       cmd_start_q;
  logic                                       cmd_start_d;
  logic                                       cmd_done_q;

  // Instance port
  kl_ssn_tdr_port_t                           port_q;
  kl_ssn_tdr_port_t                           port_d;
  logic                                       own_q;
  logic                                       own_d;
  logic                                       at_boundary;

  // Take the first result code that is not OK
  function automatic kl_ssn_code_e first_fault(kl_ssn_code_e first, kl_ssn_code_e second);
    return first != CodeOk ? first : second;
  endfunction

  // Read the status where it stands at the decision
  // The counter of either TDR then sits at the top of the shift register,
  // so both share one comparison. The access count is kept in the upper
  // bits, where it wraps as the 16-bit counter does.
  assign seed_status = kl_ssn_seed_status_t'(shift_q >> (TdrWidth - SeedStatusBits));
  assign access_status = kl_ssn_access_status_t'(shift_q >> (TdrWidth - AccessStatusBits));
  assign count_top = shift_q[TdrWidth-1-:SeedCountWidth];

  assign decide = phase_q == PhaseShift && step_q == (xfer_seed_q ? SeedDecide : AccessDecide);
  assign pending = xfer_seed_q ? seed_status.pending : access_status.pending;
  assign fifo_full = seed_status.level >= FifoFull;
  assign count_now = {
    count_top[SeedCountWidth-1:CountLowWidth], xfer_seed_q ? count_top[CountLowWidth-1:0] : '0
  };
  assign count_hit = count_now == base_q + (xfer_seed_q ? SeedStep : CmdStep);

  // Classify the access result
  // START clears the counters, so a START is done when the count reads 0 and
  // not yet settled while it still reads one above.
  always_comb begin
    settle = 1'b0;
    access_code = CodeDropped;
    if (start_rule && access_status.result == TdrResultDone) begin
      if (access_status.cmd_count == '0) begin
        access_code = CodeOk;
      end else if (count_hit) begin
        settle = 1'b1;
      end
    end else if (count_hit && access_status.result == TdrResultDone) begin
      access_code = CodeOk;
    end else if (count_hit && access_status.result == TdrResultError) begin
      access_code = CodeSlverr;
    end
  end

  // Decide what goes, what waits and what gives up
  assign old_blocked = old_q && (pending || (!xfer_seed_q && settle));
  assign new_go = new_q && !pending && !(xfer_seed_q && fifo_full);
  assign new_blocked = new_q && !new_go;
  assign blocked = old_blocked || new_blocked;
  assign give_up = blocked && (waiting_q ? remaining_q <= WaitLimitWidth'(1) : wait_limit_i == '0);
  assign old_done = old_q && (!old_blocked || give_up);
  assign new_fail = new_blocked && give_up;
  assign old_code = old_blocked ? CodeTimeout : access_code;
  assign old_word = old_done && old_code == CodeOk && job_i.kind != JobWrite ?
      access_status.rdata : '0;
  assign fail_code = old_done ? CodeTimeout : first_fault(lo_code_q, CodeTimeout);

  // Follow the reads of the presented command
  // The node presents the command until cmd_start_o, which comes only after
  // its last response, so every field is read from job_i.
  assign cmd_busy = read_q != '0 || acc_out_q || sent_all_q;
  assign start_rule = job_i.kind == JobWrite && job_i.tag[RegAddrWidth-1:0] == LbistRegCtrl
                      && job_i.data[0];
  assign job_range = kl_ssn_collect_tag_t'(job_i.tag);
  assign last_read = job_i.kind == JobCollect ? {job_range.last_offset, 1'b1} : '0;
  assign last_now = read_q == last_read;
  assign more_reads = !sent_all_q;
  assign new_interval = job_range.first + read_q[IntervalWidth:1];

  // Build the access command of the next read
  always_comb begin
    access_word = '0;
    access_word.valid = 1'b1;
    access_word.write = job_i.kind == JobWrite;
    access_word.addr = job_i.tag[RegAddrWidth-1:0];
    if (job_i.kind == JobWrite) access_word.wdata = job_i.data[HostDataWidth-1:0];
    if (job_i.kind == JobCollect) begin
      access_word.addr = LbistGoldenBase + RegAddrWidth'({new_interval, read_q[0], 2'b00});
    end
  end

  // Decide on the next transfer
  // The step counter holds GAP after the update cycle and counts down, so a
  // capture may be driven once it reads 2 or less, or in the update cycle
  // itself when GAP is 0 or 1.
  assign start_allowed = (phase_q == PhaseIdle && step_q < StepWidth'(3))
                         || (phase_q == PhaseUpdate && gap_i < GapWidth'(2));
  assign rsp_free = !second_q && (!rsp_valid_q || rsp_ready_i);
  assign job_changing = seed_free_q || cmd_start_q || cmd_done_q;
  assign want_next_read = read_q != '0 && !acc_out_q && more_reads && ssn_en_i;
  assign want_job = !seed_out_q && !cmd_busy && job_valid_i && ssn_en_i && !hold_i && !job_changing;
  assign start = start_allowed && own_q && rsp_free
                 && (seed_out_q || acc_out_q || want_next_read || want_job);
  assign start_seed = seed_out_q || (!cmd_busy && job_i.kind == JobSeed);
  assign paused = start_allowed && !start && rsp_free && !job_changing;

  // Choose the word to shift in
  always_comb begin
    new_d = new_q;
    load_word = '0;
    if (phase_q == PhaseCapture) begin
      if (xfer_seed_q) begin
        new_d = job_valid_i && job_i.kind == JobSeed && ssn_en_i && !hold_i && !cmd_busy;
        if (new_d) load_word = job_i.data;
      end else begin
        new_d = !acc_out_q || (more_reads && ssn_en_i);
        if (new_d) load_word = access_word;
      end
    end
  end

  // Step through capture, shift, update and gap
  always_comb begin
    phase_d = phase_q;
    step_d = step_q;
    xfer_seed_d = xfer_seed_q;
    old_d = old_q;
    go_d = go_q;

    unique case (phase_q)
      PhaseIdle: begin
        if (step_q != '0) step_d = step_q - 1'b1;
      end
      PhaseCapture: begin
        phase_d = PhaseShift;
        step_d  = '0;
      end
      PhaseShift: begin
        step_d = step_q + 1'b1;
        if (step_q == LastShift) phase_d = PhaseUpdate;
      end
      default: begin
        phase_d = PhaseIdle;
        step_d  = gap_i;
      end
    endcase

    if (decide) go_d = new_go;

    if (start) begin
      phase_d = PhaseCapture;
      xfer_seed_d = start_seed;
      old_d = start_seed ? seed_out_q : acc_out_q;
      go_d = 1'b0;
    end
  end

  // Track the seeds, the reads and the responses
  always_comb begin
    seed_out_d = seed_out_q;
    acc_out_d = acc_out_q;
    read_d = read_q;
    sent_all_d = sent_all_q;
    base_d = base_q;
    lo_code_d = lo_code_q;
    rsp_valid_d = rsp_valid_q;
    rsp_kind_d = rsp_kind_q;
    rsp_code_d = rsp_code_q;
    rsp_interval_d = rsp_interval_q;
    rsp_lo_d = rsp_lo_q;
    rsp_hi_d = rsp_hi_q;
    rsp_last_d = rsp_last_q;
    word_lo_d = word_lo_q;
    second_d = second_q;
    seed_free_d = 1'b0;
    cmd_start_d = 1'b0;

    // Hand over the response and end the command after its last one
    if (rsp_valid_q && rsp_ready_i) begin
      rsp_valid_d = 1'b0;
      if (rsp_last_q) begin
        cmd_start_d = 1'b1;
        read_d = '0;
        sent_all_d = 1'b0;
      end
    end

    // Time out the presented seed once the older one has left
    // Its sequence number waits in the upper half of the low word, and an
    // ERROR shows it in the lower half.
    if (second_q && (!rsp_valid_q || rsp_ready_i)) begin
      second_d = 1'b0;
      seed_free_d = 1'b1;
      rsp_valid_d = 1'b1;
      rsp_kind_d = RspError;
      rsp_code_d = CodeTimeout;
      rsp_last_d = 1'b0;
      word_lo_d[WordWidth-1:0] = word_lo_q[HostDataWidth-1:WordWidth];
    end

    // Confirm the updated seed and update or time out the presented one
    if (decide && xfer_seed_q) begin
      seed_out_d = (old_q && !old_done) || new_go;
      if (old_done) begin
        seed_free_d = 1'b1;
        if (old_blocked || !count_hit) begin
          rsp_valid_d = 1'b1;
          rsp_kind_d = RspError;
          rsp_code_d = old_blocked ? CodeTimeout : CodeDropped;
          rsp_last_d = 1'b0;
          word_lo_d[WordWidth-1:0] = word_lo_q[HostDataWidth-1:WordWidth];
        end
      end
      if (new_go || new_fail) word_lo_d[HostDataWidth-1:WordWidth] = job_i.tag;
      if (new_go) base_d = count_now;
      if (new_fail) second_d = 1'b1;
    end

    // Finish the outstanding read and update or time out the next one
    if (decide && !xfer_seed_q) begin
      acc_out_d = (old_q && !old_done) || new_go;
      if (new_go) base_d = count_now;
      if (new_go || new_fail) begin
        read_d = read_q + 1'b1;
        if (last_now) sent_all_d = 1'b1;
      end

      // Name the interval of a high word as it goes out
      if (read_q[0]) rsp_interval_d = new_interval;

      if (job_i.kind != JobCollect) begin
        if (old_done || new_fail) begin
          rsp_valid_d = 1'b1;
          rsp_kind_d  = RspResult;
          rsp_code_d  = old_done ? old_code : CodeTimeout;
          rsp_last_d  = 1'b1;
          word_lo_d   = old_word;
        end
      end else begin
        // Keep the low word until the high word of its interval
        if (old_done && read_q[0]) begin
          lo_code_d = old_code;
          word_lo_d = old_word;
        end
        if (old_done && !read_q[0]) begin
          rsp_valid_d = 1'b1;
          rsp_kind_d = RspSignature;
          rsp_code_d = first_fault(lo_code_q, old_code);
          rsp_lo_d = lo_code_q == CodeOk;
          rsp_hi_d = old_code == CodeOk;
          rsp_last_d = sent_all_q;
        end

        // Give up the next read with the outstanding one
        if (new_fail && !read_q[0]) lo_code_d = CodeTimeout;
        if (new_fail && read_q[0]) begin
          rsp_valid_d = 1'b1;
          rsp_kind_d = RspSignature;
          rsp_code_d = fail_code;
          rsp_lo_d = !old_done && lo_code_q == CodeOk;
          rsp_hi_d = 1'b0;
          rsp_last_d = last_now;
        end
      end
    end
  end

  // Count down the wait limit
  // The count loads WAIT_LIMIT at the decision of the first transfer that
  // cannot go, and a later decision, a whole number of transfers on, gives up
  // once it reads 1 or less. A wait ends when the engine stops at a boundary
  // for hold_i, a hand-over or a lack of work, and the next one starts anew.
  always_comb begin
    waiting_d   = waiting_q;
    remaining_d = remaining_q;
    if (waiting_q && remaining_q != '0) remaining_d = remaining_q - 1'b1;
    if (decide) begin
      waiting_d = blocked && !give_up;
      if (!waiting_q) remaining_d = wait_limit_i;
    end else if (paused) begin
      waiting_d = 1'b0;
    end
  end

  // Drive the instance port
  assign at_boundary = phase_q == PhaseIdle && !seed_out_q && !acc_out_q;
  assign own_d = at_boundary ? ssn_en_i : own_q;

  always_comb begin
    port_d = '0;
    if (start) begin
      port_d.capture_dr = 1'b1;
      port_d.sel_seed   = start_seed;
      port_d.sel_access = !start_seed;
    end else if (phase_q == PhaseCapture || phase_q == PhaseShift) begin
      port_d.sel_seed   = xfer_seed_q;
      port_d.sel_access = !xfer_seed_q;
      if (phase_q == PhaseCapture) begin
        port_d.shift_dr = 1'b1;
        port_d.tdi = load_word[0];
      end else if (step_q != LastShift) begin
        port_d.shift_dr = 1'b1;
        port_d.tdi = shift_q[1];
      end else begin
        port_d.update_dr = go_q;
      end
    end
  end

  always_ff @(posedge tck_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q        <= PhaseIdle;
      step_q         <= '0;
      xfer_seed_q    <= 1'b0;
      old_q          <= 1'b0;
      new_q          <= 1'b0;
      go_q           <= 1'b0;
      seed_out_q     <= 1'b0;
      acc_out_q      <= 1'b0;
      read_q         <= '0;
      sent_all_q     <= 1'b0;
      lo_code_q      <= CodeOk;
      waiting_q      <= 1'b0;
      remaining_q    <= '0;
      rsp_valid_q    <= 1'b0;
      rsp_kind_q     <= RspError;
      rsp_code_q     <= CodeOk;
      rsp_interval_q <= '0;
      rsp_lo_q       <= 1'b0;
      rsp_hi_q       <= 1'b0;
      rsp_last_q     <= 1'b0;
      second_q       <= 1'b0;
      seed_free_q    <= 1'b0;
      cmd_start_q    <= 1'b0;
      cmd_done_q     <= 1'b0;
    end else begin
      phase_q        <= phase_d;
      step_q         <= step_d;
      xfer_seed_q    <= xfer_seed_d;
      old_q          <= old_d;
      new_q          <= new_d;
      go_q           <= go_d;
      seed_out_q     <= seed_out_d;
      acc_out_q      <= acc_out_d;
      read_q         <= read_d;
      sent_all_q     <= sent_all_d;
      lo_code_q      <= lo_code_d;
      waiting_q      <= waiting_d;
      remaining_q    <= remaining_d;
      rsp_valid_q    <= rsp_valid_d;
      rsp_kind_q     <= rsp_kind_d;
      rsp_code_q     <= rsp_code_d;
      rsp_interval_q <= rsp_interval_d;
      rsp_lo_q       <= rsp_lo_d;
      rsp_hi_q       <= rsp_hi_d;
      rsp_last_q     <= rsp_last_d;
      second_q       <= second_d;
      seed_free_q    <= seed_free_d;
      cmd_start_q    <= cmd_start_d;
      cmd_done_q     <= cmd_start_q;
    end
  end

  // Shift the word out and the status in
  // The status part stops at the decision and holds the captured status,
  // read data included, until the next capture. The tail keeps shifting to
  // send the rest of a seed. The data registers are written before they
  // are read, so none of them needs a reset.
  assign status_shift = phase_q == PhaseShift && step_q < (xfer_seed_q ? SeedDecide : AccessDecide);

  always_ff @(posedge tck_i) begin
    if (phase_q == PhaseCapture) begin
      shift_q <= load_word;
    end else begin
      if (status_shift)
        shift_q[TdrWidth-1:TailBits] <= {inst_tdo_i, shift_q[TdrWidth-1:TailBits+1]};
      if (phase_q == PhaseShift) shift_q[TailBits-1:0] <= shift_q[TailBits:1];
    end
    base_q    <= base_d;
    word_lo_q <= word_lo_d;
  end

  // Hold the port flops and the port select
  // Their inputs go idle while rst_ni is low, so an asynchronous network
  // reset reaches the instance on the next edge of tck_i and never between
  // edges. tdr_rst_ni then keeps them idle until it is released.
  /* verilator lint_off SYNCASYNCNET */
  always_ff @(posedge tck_i) begin
    if (!tdr_rst_ni) begin
      port_q <= '0;
      own_q  <= 1'b0;
    end else begin
      port_q <= rst_ni ? port_d : '0;
      own_q  <= rst_ni && own_d;
    end
  end
  /* verilator lint_on SYNCASYNCNET */

  // Present the response
  // A RESULT names the command that job_i still presents, and a SIGNATURE
  // takes its high word from the status held in the shift register.
  always_comb begin
    rsp_o = '0;
    rsp_o.data[HostDataWidth-1:0] = word_lo_q;
    unique case (rsp_kind_q)
      RspError: begin
        rsp_o.kind = KindError;
        rsp_o.tag = kl_ssn_error_tag_t'{
            code: rsp_code_q == CodeTimeout ? ErrSeedTimeout : ErrSeedLost,
            reserved: '0,
            kind: KindSeed,
            addr: '0
        };
        rsp_o.data[HostDataWidth-1:WordWidth] = '0;
      end
      RspResult: begin
        rsp_o.kind = KindResult;
        rsp_o.tag = kl_ssn_result_tag_t'{
            answer: job_i.kind == JobRead ? AnswerRead : AnswerWrite,
            code: rsp_code_q,
            addr: job_i.tag[RegAddrWidth-1:0]
        };
      end
      default: begin
        rsp_o.kind = KindSignature;
        rsp_o.tag = kl_ssn_signature_tag_t'{
            reserved_hi: '0,
            code: rsp_code_q,
            reserved_lo: '0,
            interval: rsp_interval_q
        };
        if (!rsp_lo_q) rsp_o.data[HostDataWidth-1:0] = '0;
        if (rsp_hi_q) rsp_o.data[DataWidth-1:HostDataWidth] = access_status.rdata;
      end
    endcase
  end

  assign inst_o = own_q ? port_q : chip_i;
  assign seed_update_o = phase_q == PhaseUpdate && go_q && xfer_seed_q;
  assign seed_free_o = seed_free_q;
  assign cmd_start_o = cmd_start_q;
  assign cmd_done_o = cmd_done_q;
  assign rsp_valid_o = rsp_valid_q;
  assign idle_o = phase_q == PhaseIdle && !seed_out_q && !cmd_busy && !rsp_valid_q && !second_q
                  && !cmd_start_q;

  /* verilator lint_off SYNCASYNCNET */

  // Check the port
  `KL_ASSERT(PortOneHot_A, $onehot0({port_q.capture_dr, port_q.shift_dr, port_q.update_dr}), tck_i,
             rst_ni)
  `KL_ASSERT(OneSelect_A, !(port_q.sel_seed && port_q.sel_access), tck_i, rst_ni)
  `KL_ASSERT(SelectBetweenTransfers_A,
             $changed(own_q) |-> port_q == '0 && $past(port_q) == '0 && $past
             (phase_q == PhaseIdle && !seed_out_q && !acc_out_q), tck_i, rst_ni)

  /* verilator lint_off TICKCOUNT */

  // Check that an update follows a capture of the same transfer that
  // showed PENDING 0, and room in the FIFO for a seed
  `KL_ASSERT(UpdateAfterClearCapture_A, port_q.update_dr |-> $past(port_q.capture_dr, TdrWidth + 1)
                                        && (port_q.sel_seed ? !$past(inst_tdo_i, TdrWidth)
                                        && !$past(inst_tdo_i, TdrWidth - SeedLevelMsb) : !$past
                                        (inst_tdo_i, TdrWidth - AccessPendingBit)), tck_i, rst_ni)

  /* verilator lint_on TICKCOUNT */

  // Check the engine handshakes
  `KL_ASSERT(RspHeld_A, rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(rsp_o), tck_i,
             rst_ni)
  `KL_ASSERT(UpdateFreeApart_A, !(seed_update_o && seed_free_o), tck_i, rst_ni)
  `KL_ASSERT(NoStartWhileRspWaits_A, $rose(port_q.capture_dr) |-> $past
                                     (!second_q && (!rsp_valid_o || rsp_ready_i)), tck_i, rst_ni)
  `KL_ASSERT(RspWrittenFree_A, decide && (old_done || new_fail) |-> !rsp_valid_q && !second_q,
             tck_i, rst_ni)
  `KL_ASSERT(SeedOrCommand_A, !(seed_out_q && cmd_busy), tck_i, rst_ni)
  `KL_ASSERT(CmdDoneAfterStart_A, cmd_done_o |-> $past(cmd_start_o), tck_i, rst_ni)

  // Cover the seed outcomes
  `KL_COVER(SeedDelivered_C, decide && xfer_seed_q && old_done && !old_blocked && count_hit, tck_i,
            rst_ni)
  `KL_COVER(SeedLost_C, decide && xfer_seed_q && old_done && !old_blocked && !count_hit, tck_i,
            rst_ni)
  `KL_COVER(SeedTimeout_C, decide && xfer_seed_q && give_up, tck_i, rst_ni)
  `KL_COVER(TwoOutcomes_C, second_q, tck_i, rst_ni)

  // Cover the command outcomes
  `KL_COVER(CmdOk_C, decide && !xfer_seed_q && old_done && old_code == CodeOk, tck_i, rst_ni)
  `KL_COVER(CmdSlverr_C, decide && !xfer_seed_q && old_done && old_code == CodeSlverr, tck_i,
            rst_ni)
  `KL_COVER(CmdDropped_C, decide && !xfer_seed_q && old_done && old_code == CodeDropped, tck_i,
            rst_ni)
  `KL_COVER(CmdTimeout_C, decide && !xfer_seed_q && give_up, tck_i, rst_ni)

  // Cover the retries
  `KL_COVER(StartRetry_C, decide && !xfer_seed_q && old_q && !pending && settle, tck_i, rst_ni)
  `KL_COVER(PendingRetry_C, decide && pending && (old_q || new_q) && !give_up, tck_i, rst_ni)
  `KL_COVER(FifoFullRetry_C, decide && xfer_seed_q && new_q && !pending && fifo_full && !give_up,
            tck_i, rst_ni)

  // Cover hold and hand-over
  `KL_COVER(HoldServed_C, hold_i && idle_o && $past(!idle_o), tck_i, rst_ni)
  `KL_COVER(HandToChip_C, $fell(own_q), tck_i, rst_ni)
  `KL_COVER(HandBack_C, $rose(own_q) && $past(rst_ni, 4), tck_i, rst_ni)
  `KL_COVER(CollectContinued_C, $rose(own_q) && cmd_busy && job_i.kind == JobCollect, tck_i, rst_ni)

  /* verilator lint_on SYNCASYNCNET */

endmodule
