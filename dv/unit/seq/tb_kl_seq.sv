// Unit testbench for kl_seq

module tb_kl_seq;
  import kl_pkg::*;

  // Clock, reset and cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int   cyc = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cyc <= cyc + 1;

  // DUT ports
  kl_cfg_t                  cfg;
  logic                     start = 1'b0;
  logic                     go = 1'b0;
  logic                     abort_in = 1'b0;
  logic                     scan_en;
  logic                     scan_shift_en;
  logic                     cc_req;
  logic                     cc_loc;
  logic                     cc_ack = 1'b0;
  logic                     shift;
  kl_tag_t                  tag;
  kl_event_t                seq_event;
  logic                     seed_ready = 1'b1;
  logic                     mask_ready = 1'b1;
  logic                     golden_ready = 1'b1;
  logic                     diag_done = 1'b0;
  logic                     done;
  logic                     idle;
  logic                     cc_timeout;
  logic      [PatWidth-1:0] patterns_done;

  kl_seq dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .test_en_i      (1'b0),
      .cfg_i          (cfg),
      .start_i        (start),
      .go_i           (go),
      .abort_i        (abort_in),
      .scan_en_o      (scan_en),
      .scan_shift_en_o(scan_shift_en),
      .cc_req_o       (cc_req),
      .cc_loc_o       (cc_loc),
      .cc_ack_i       (cc_ack),
      .shift_o        (shift),
      .tag_o          (tag),
      .event_o        (seq_event),
      .seed_ready_i   (seed_ready),
      .mask_ready_i   (mask_ready),
      .golden_ready_i (golden_ready),
      .diag_done_i    (diag_done),
      .done_o         (done),
      .idle_o         (idle),
      .cc_timeout_o   (cc_timeout),
      .patterns_done_o(patterns_done)
  );

  // Pseudo-random numbers with a fixed seed
  int unsigned rnd_state = 32'h1234_5678;

  function automatic int unsigned rnd();
    rnd_state ^= rnd_state << 13;
    rnd_state ^= rnd_state >> 17;
    rnd_state ^= rnd_state << 5;
    return rnd_state;
  endfunction

  function automatic int rnd_range(int lo, int hi);
    int unsigned span;
    span = hi - lo + 1;
    return lo + int'(rnd() % span);
  endfunction

  // Clock controller model
  //
  // A request first seen in cycle r is acknowledged in cycle r plus the rise
  // latency, one cycle later for a pulse pair. A request first seen low in
  // cycle f drops the acknowledge in cycle f plus the fall latency.
  typedef enum int {
    CcIdle,
    CcBusy,
    CcAck,
    CcFall,
    CcLate,
    CcLateHigh
  } cc_state_e;

  cc_state_e cc_state = CcIdle;
  int        cc_rise_lat = 1;
  int        cc_fall_lat = 1;
  int        cc_hang_from = -1;  // request index from which the model never answers
  int        cc_stuck_from = -1;  // request index from which the acknowledge never falls
  int        cc_late_ack = 0;  // raise an acknowledge this late after a withdrawn request
  int        cc_late_hold = 0;
  int        cc_requests = 0;
  int        cc_count = 0;
  logic      cc_ack_next = 1'b0;

  always @(negedge clk) begin
    if (!rst_n) begin
      cc_state    = CcIdle;
      cc_ack_next = 1'b0;
    end else begin
      case (cc_state)
        CcIdle: begin
          if (cc_req) begin
            cc_requests++;
            if (cc_hang_from >= 0 && cc_requests - 1 >= cc_hang_from) begin
              cc_count = -1;
              cc_state = CcBusy;
            end else begin
              cc_count = cc_rise_lat + (cc_loc ? 1 : 0) - 1;
              if (cc_count <= 0) begin
                cc_ack_next = 1'b1;
                cc_state    = CcAck;
              end else begin
                cc_state = CcBusy;
              end
            end
          end
        end
        CcBusy: begin
          if (!cc_req) begin
            if (cc_late_ack > 0) begin
              cc_count = cc_late_ack;
              cc_state = CcLate;
            end else begin
              cc_state = CcIdle;
            end
          end else if (cc_count > 0) begin
            cc_count--;
            if (cc_count == 0) begin
              cc_ack_next = 1'b1;
              cc_state    = CcAck;
            end
          end
        end
        CcAck: begin
          if (!cc_req && !(cc_stuck_from >= 0 && cc_requests - 1 >= cc_stuck_from)) begin
            cc_count = cc_fall_lat - 1;
            if (cc_count <= 0) begin
              cc_ack_next = 1'b0;
              cc_state    = CcIdle;
            end else begin
              cc_state = CcFall;
            end
          end
        end
        CcFall: begin
          cc_count--;
          if (cc_count <= 0) begin
            cc_ack_next = 1'b0;
            cc_state    = CcIdle;
          end
        end
        CcLate: begin
          cc_count--;
          if (cc_count <= 0) begin
            cc_ack_next = 1'b1;
            cc_count    = cc_late_hold;
            cc_state    = CcLateHigh;
          end
        end
        CcLateHigh: begin
          cc_count--;
          if (cc_count <= 0) begin
            cc_ack_next = 1'b0;
            cc_state    = CcIdle;
          end
        end
        default: cc_state = CcIdle;
      endcase
    end
  end

  always @(posedge clk) cc_ack <= cc_ack_next;

  // Ready and diagnosis models
  //
  // The readies drop for a set number of cycles after each event, the seed
  // ready after each reseed. A limited seed count topped up at a fixed
  // interval stands for the TAP seed FIFO in deterministic mode.
  int   mask_gap = 0;
  int   golden_gap = 0;
  int   seed_gap = 0;
  int   prep_gap = 0;
  bit   ready_random = 1'b0;
  int   seed_preload = -1;  // seeds available at start, -1 for unlimited
  int   seed_trickle = 0;  // cycles between arriving seeds, 0 for none
  int   diag_lat = 4;
  bit   diag_never = 1'b0;
  int   mask_cnt = 0;
  int   golden_cnt = 0;
  int   seed_cnt = 0;
  int   prep_cnt = 0;
  int   trickle_cnt = 0;
  int   seeds_avail = -1;
  int   diag_cnt = 0;
  logic mask_next = 1'b1;
  logic golden_next = 1'b1;
  logic seed_next = 1'b1;
  logic diag_next = 1'b0;

  always @(negedge clk) begin
    if (start) begin
      prep_cnt    = prep_gap;
      seeds_avail = seed_preload;
      trickle_cnt = seed_trickle;
      mask_cnt    = 0;
      golden_cnt  = 0;
      seed_cnt    = 0;
    end else if (prep_cnt > 0) begin
      prep_cnt--;
    end

    // Refetch after an event
    if (seq_event.valid) begin
      mask_cnt   = mask_gap;
      golden_cnt = golden_gap;
      if (seq_event.reseed) begin
        seed_cnt = seed_gap;
        if (seeds_avail > 0) seeds_avail--;
      end
    end else begin
      if (mask_cnt > 0) mask_cnt--;
      if (golden_cnt > 0) golden_cnt--;
      if (seed_cnt > 0) seed_cnt--;
    end

    // Seeds arriving from the tester
    if (seed_trickle > 0 && seeds_avail >= 0) begin
      trickle_cnt--;
      if (trickle_cnt <= 0) begin
        seeds_avail++;
        trickle_cnt = seed_trickle;
      end
    end

    mask_next = (prep_cnt == 0) && (mask_cnt == 0) && (!ready_random || rnd() % 4 != 0);
    golden_next = (prep_cnt == 0) && (golden_cnt == 0) && (!ready_random || rnd() % 4 != 0);
    seed_next   = (prep_cnt == 0) && (seed_cnt == 0) && (seeds_avail != 0) &&
                  (!ready_random || rnd() % 4 != 0);

    // Diagnosis finishes a few cycles after the last tag of the run
    if (tag.run_last && shift) begin
      diag_cnt = diag_never ? 0 : diag_lat;
    end else if (diag_cnt > 0) begin
      diag_cnt--;
    end
    diag_next = (diag_cnt == 1);
  end

  always @(posedge clk) begin
    mask_ready   <= mask_next;
    golden_ready <= golden_next;
    seed_ready   <= seed_next;
    diag_done    <= diag_next;
  end

  // Checker
  //
  // The checker predicts every strobe, request, event and tag from the port
  // rules alone. It samples in the middle of each cycle, so a value seen in
  // cycle n is the one that the rising edge ending cycle n takes. Besides the
  // rule that the acknowledge was seen low since the last request fell, it
  // expects the request to rise only on an edge that samples it low.
  typedef enum int {
    MIdle,
    MArmed,
    MSetup,
    MShift,
    MPreReq,
    MReq,
    MTimedOut,
    MPost,
    MDrain,
    MAbort,
    MStopped,
    MDone
  } mon_e;

  // Run parameters
  int L, P, K, S, SK, I, RS, RP, N, T;

  // Run tracking
  mon_e ph = MIdle;
  int seg, sidx, last_shift, due, req_rise, ack_cyc, ev_cyc, se_rise, go_cyc;
  int drain_start, diag_cyc, done_cyc, stop_cyc, abort_cyc;
  bit ev_done, ack_flag, diag_seen, aborting;
  bit   prev_req;
  bit   prev_ack;
  logic prev_loc;
  int   acks;
  int   seg_first  [int];
  int   reseed_pats[$];

  // Statistics of the current test
  int n_events, n_tags, n_req_delayed, n_timeouts, n_done, n_stalls;

  // Results
  int errors = 0;
  int test_err0 = 0;
  int passed = 0;
  int failed = 0;
  string test_name;

  function automatic void fail(string msg);
    errors++;
    if (errors - test_err0 <= 10) $display("  ERROR %s cycle %0d: %s", test_name, cyc, msg);
  endfunction

  // Seed k (1 <= k < N) is loaded before pattern RS + (k - 1) RP when that is below P
  function automatic bit exp_reseed(int j);
    if (j >= P || N <= 1 || j < RS) return 1'b0;
    if ((j - RS) % RP != 0) return 1'b0;
    return ((j - RS) / RP + 1) <= N - 1;
  endfunction

  function automatic int max2(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // One shift edge of segment seg; segment P is the final unload
  function automatic void take_shift(int n);
    kl_tag_t exp_tag;
    int p;
    if (sidx == 0) seg_first[seg] = n;
    sidx++;
    last_shift = n;
    exp_tag = '0;
    if (seg >= 1) begin
      p                 = seg - 1;
      exp_tag.valid     = 1'b1;
      exp_tag.pat_last  = (sidx == L);
      exp_tag.intv_last = exp_tag.pat_last && (((p + 1) % I == 0) || p == P - 1);
      exp_tag.run_last  = exp_tag.pat_last && (p == P - 1);
      exp_tag.interval  = IntvWidth'(p / I);
      n_tags++;
    end
    if (tag.valid !== exp_tag.valid || (exp_tag.valid && tag !== exp_tag)) begin
      fail($sformatf("tag %p, expected %p (segment %0d shift %0d)", tag, exp_tag, seg, sidx));
    end
    if (sidx == L) begin
      if (seg == P) begin
        ph          = MDrain;
        drain_start = n + 1;
      end else begin
        ph  = MPreReq;
        due = n + SK;
      end
    end else begin
      ph = MShift;
    end
  endfunction

  function automatic void check_quiet(string where);
    if (scan_en) fail({"scan_en_o high ", where});
    if (shift) fail({"shift ", where});
    if (cc_req) fail({"cc_req_o high ", where});
    if (seq_event.valid) fail({"event ", where});
  endfunction

  // One cycle with the request high: acknowledge, timeout or wait
  function automatic void request_cycle(int n);
    if (abort_in) aborting = 1'b1;
    if (cc_ack) begin
      ack_cyc = n;
      acks++;
      ev_done = 1'b0;
      if (aborting) begin
        ph       = MStopped;
        stop_cyc = n + 2;
      end else begin
        ph = MPost;
      end
    end else if (n - req_rise == T - 1) begin
      ph = MTimedOut;
    end else begin
      ph = MReq;
    end
  endfunction

  function automatic void start_abort(int n);
    aborting  = 1'b1;
    abort_cyc = n;
    if (ph != MReq) ph = MAbort;
  endfunction

  always @(negedge clk) begin
    bit flag_prev;
    bit exp_rs;
    bit rdy;
    int b;
    flag_prev = ack_flag;
    if (!rst_n) begin
      ph       = MIdle;
      ack_flag = 1'b0;
      prev_req = 1'b0;
      prev_ack = 1'b0;
      acks     = 0;
    end else begin
      // Rules that hold in every cycle
      if (scan_shift_en !== shift) fail("scan_shift_en_o differs from shift_o");
      if (tag.valid && !shift) fail("tag valid without a shift");
      if (shift && !scan_en) fail("shift with scan_en_o low");
      if (shift && cc_req) fail("shift with cc_req_o high");
      if (seq_event.valid && shift) fail("event on a shift edge");
      if (seq_event.valid &&
          !(mask_ready && (golden_ready || !seq_event.first) &&
            (seed_ready || !seq_event.reseed))) begin
        fail("event while a ready is low");
      end
      if (cc_req && !prev_req && !flag_prev) begin
        fail("request raised before cc_ack_i was seen low");
      end
      if (cc_req && !prev_req && prev_ack) fail("request raised on an edge with cc_ack_i high");
      if (cc_req && prev_req && cc_loc !== prev_loc) fail("cc_loc_o changed during a request");
      if (cc_req && cc_loc !== cfg.capture_mode) fail("cc_loc_o differs from CAPTURE");
      if (patterns_done !== PatWidth'(acks)) begin
        fail($sformatf("patterns_done_o %0d, expected %0d", patterns_done, acks));
      end
      if (cc_timeout) n_timeouts++;
      if (done) n_done++;
      if (diag_done) begin
        diag_seen = 1'b1;
        diag_cyc  = cyc;
      end

      case (ph)
        MIdle, MDone, MStopped: begin
          check_quiet("while idle");
          if (done && !(ph == MDone && cyc == done_cyc)) fail("done_o while idle");
          if (cc_timeout && !(ph == MStopped && cyc == stop_cyc - 1))
            fail("cc_timeout_o while idle");
          if (!idle && (ph == MIdle || (ph == MDone && cyc > done_cyc) ||
                        (ph == MStopped && cyc >= stop_cyc))) begin
            fail("idle_o low while no run is active");
          end
        end

        MArmed: begin
          check_quiet("before go_i");
          if (!idle) fail("idle_o low before go_i");
          if (cc_timeout || done) fail("pulse before go_i");
          if (abort_in) begin
            ph       = MStopped;
            stop_cyc = cyc;
          end else if (go) begin
            ph      = MSetup;
            go_cyc  = cyc;
            se_rise = -1;
            ev_done = 1'b0;
          end
        end

        MSetup: begin
          if (cc_req || cc_timeout || done) fail("request or pulse before pattern 0");
          if (se_rise < 0) begin
            if (scan_en) begin
              se_rise = cyc;
            end else begin
              if (cyc > go_cyc + 2) fail("scan_en_o did not rise after go_i");
              if (shift || seq_event.valid) fail("shift or event before scan_en_o rose");
            end
          end
          if (se_rise >= 0) begin
            if (!scan_en) fail("scan_en_o fell before pattern 0");
            if (idle) fail("idle_o high during the run");
            if (seq_event.valid) begin
              if (ev_done) fail("second start event");
              if (!seq_event.first || !seq_event.reseed || seq_event.unload_valid) begin
                fail($sformatf("start event %p", seq_event));
              end
              ev_done = 1'b1;
              ev_cyc  = cyc;
              n_events++;
              reseed_pats.push_back(0);
            end
            if (shift) begin
              b = cyc - K + 1;
              if (!ev_done) fail("pattern 0 shifted before the start event");
              if (b - se_rise < SK)
                fail("scan_en_o high for less than S K cycles before pattern 0");
              if (ev_done && b > max2(se_rise + SK, ev_cyc + 1) + 1) fail("pattern 0 started late");
              seg  = 0;
              sidx = 0;
              take_shift(cyc);
            end
          end
          if (abort_in) start_abort(cyc);
        end

        MShift: begin
          if (!scan_en) fail("scan_en_o low during shift");
          if (cc_req || seq_event.valid || cc_timeout || done) fail("activity during shift");
          if (idle) fail("idle_o high during shift");
          if (shift) begin
            if (cyc != last_shift + K)
              fail($sformatf("shift %0d cycles after the last", cyc - last_shift));
            take_shift(cyc);
          end else if (cyc >= last_shift + K) begin
            fail("missing shift");
          end
          if (abort_in) start_abort(cyc);
        end

        MPreReq: begin
          if (scan_en) fail("scan_en_o high in the capture window before the acknowledge");
          if (shift || seq_event.valid || done) fail("activity before the request");
          if (idle && !cc_timeout) fail("idle_o high in the capture window");
          if (cyc < due) begin
            if (cc_req) fail("request before cycle S K - 1");
            if (cc_timeout) fail("cc_timeout_o before the request");
          end else if (!prev_ack) begin
            if (!cc_req) begin
              fail("request not raised at its time");
            end else begin
              req_rise = cyc;
              if (cyc > due) n_req_delayed++;
              request_cycle(cyc);
            end
          end else if (cyc - due == T) begin
            if (!cc_timeout) fail("no cc_timeout_o after CC_TIMEOUT cycles of acknowledge high");
            if (cc_req) fail("request raised although cc_ack_i stayed high");
            ph       = MStopped;
            stop_cyc = cyc + 1;
          end else begin
            if (cc_req) fail("request raised while cc_ack_i has not been low");
            if (cc_timeout) fail("early cc_timeout_o");
          end
          if (abort_in && ph == MPreReq) start_abort(cyc);
        end

        MReq: begin
          if (!cc_req) fail("request dropped before the acknowledge");
          if (scan_en || shift || seq_event.valid || done || cc_timeout) begin
            fail("activity during the request");
          end
          if (idle) fail("idle_o high with a request open");
          request_cycle(cyc);
        end

        MTimedOut: begin
          if (!cc_timeout) fail("no cc_timeout_o pulse after CC_TIMEOUT cycles of request");
          if (cc_req) fail("request held past CC_TIMEOUT");
          if (scan_en || shift || seq_event.valid || done) fail("activity after the timeout");
          ph       = MStopped;
          stop_cyc = cyc + 1;
        end

        MPost: begin
          if (cc_req) fail("request high after the acknowledge");
          if (!scan_en) fail("scan_en_o low after the acknowledge");
          if (idle || cc_timeout || done) fail("idle_o or pulse in the capture window");
          exp_rs = exp_reseed(seg + 1);
          if (!ev_done) begin
            // Only the first event waits for the golden prefetch
            rdy = mask_ready && (seed_ready || !exp_rs);
            if (seq_event.valid !== rdy) begin
              fail(rdy ? "event held although ready" : "event while not ready");
            end
            if (!rdy) n_stalls++;
            if (seq_event.valid) begin
              if (seq_event.first || seq_event.reseed !== exp_rs || !seq_event.unload_valid ||
                  seq_event.unload_pattern !== PatWidth'(seg)) begin
                fail($sformatf(
                     "event %p after pattern %0d, reseed expected %0d", seq_event, seg, exp_rs));
              end
              ev_done = 1'b1;
              ev_cyc  = cyc;
              n_events++;
              if (seq_event.reseed) reseed_pats.push_back(seg + 1);
            end
            if (shift) fail("shift before the event");
          end else begin
            if (seq_event.valid) fail("second event in one window");
            b = max2(ack_cyc + SK + 1, ev_cyc + 1);
            if (shift) begin
              if (cyc != b + K - 1) begin
                fail(
                    $sformatf(
                    "first shift of segment %0d in cycle %0d, expected %0d", seg + 1, cyc, b + K - 1
                    ));
              end
              seg++;
              sidx = 0;
              take_shift(cyc);
            end else if (cyc >= b + K - 1) begin
              fail("first shift of the next pattern missing");
            end
          end
          if (abort_in) start_abort(cyc);
        end

        MDrain: begin
          if (scan_en || shift || cc_req || seq_event.valid || cc_timeout) begin
            fail("activity after the final unload");
          end
          if (done) begin
            if (!diag_seen || cyc <= diag_cyc) fail("done_o before diag_done_i");
            else if (cyc > max2(diag_cyc, drain_start) + 2) fail("done_o late");
            ph       = MDone;
            done_cyc = cyc;
          end else begin
            if (idle) fail("idle_o high before done_o");
            if (diag_seen && cyc == max2(diag_cyc, drain_start) + 3) fail("done_o missing");
          end
          if (abort_in) start_abort(cyc);
        end

        MAbort: begin
          if (shift && cyc > abort_cyc + 1) fail("shift edge more than 1 cycle after abort_i");
          if (scan_en && cyc > abort_cyc + 1) fail("scan_en_o high after abort_i");
          if (cc_req) fail("request raised after abort_i");
          if (seq_event.valid) fail("event after abort_i");
          if (done) fail("done_o after abort_i");
          if (cc_timeout) fail("cc_timeout_o after abort_i");
          if (cyc >= abort_cyc + 2) begin
            ph       = MStopped;
            stop_cyc = cyc;
          end
        end

        default: ph = MIdle;
      endcase

      // Start clears the run state
      if (start) begin
        if (!(ph == MIdle || ph == MDone || ph == MStopped || ph == MArmed)) begin
          fail("start_i during a run");
        end
        ph        = MArmed;
        acks      = 0;
        aborting  = 1'b0;
        diag_seen = 1'b0;
        seg_first.delete();
        reseed_pats.delete();
      end

      // Four-phase bookkeeping
      prev_req = cc_req;
      prev_ack = cc_ack;
      prev_loc = cc_loc;
      if (cc_req) ack_flag = 1'b0;
      else if (!cc_ack) ack_flag = 1'b1;
    end
  end

  // Test sequencing
  task automatic set_defaults();
    cfg                 = '0;
    cfg.shift_rate      = RateFull;
    cfg.capture_mode    = CaptureStuck;
    cfg.seed_source     = SeedTable;
    cfg.diag_mode       = DiagCompare;
    cfg.se_settle       = 2'd1;
    cfg.chain_len       = 10'd8;
    cfg.pattern_count   = 21'd4;
    cfg.interval_len    = 21'd2;
    cfg.reseed_start    = 21'd0;
    cfg.reseed_period   = 21'd1;
    cfg.seed_count      = 21'd1;
    cfg.mask_ranges     = 5'd1;
    cfg.cc_timeout      = 16'd64;
    cfg.quiesce_timeout = 16'd4096;
    cfg.reset_timeout   = 16'd4096;
    cfg.holdoff         = 8'd16;
    cc_rise_lat         = 1;
    cc_fall_lat         = 1;
    cc_hang_from        = -1;
    cc_stuck_from       = -1;
    cc_late_ack         = 0;
    cc_late_hold        = 0;
    mask_gap            = 0;
    golden_gap          = 0;
    seed_gap            = 0;
    prep_gap            = 0;
    ready_random        = 1'b0;
    seed_preload        = -1;
    seed_trickle        = 0;
    diag_lat            = 4;
    diag_never          = 1'b0;
  endtask

  task automatic set_run(int rate, int settle, bit loc, int len, int pats, int intv);
    cfg.shift_rate    = rate_e'(rate);
    cfg.se_settle     = 2'(settle);
    cfg.capture_mode  = capture_e'(loc);
    cfg.chain_len     = LenWidth'(len);
    cfg.pattern_count = PatWidth'(pats);
    cfg.interval_len  = PatWidth'(intv);
  endtask

  task automatic set_reseed(int start_pat, int period, int count);
    cfg.reseed_start  = PatWidth'(start_pat);
    cfg.reseed_period = PatWidth'(period);
    cfg.seed_count    = PatWidth'(count);
  endtask

  task automatic begin_test(string name);
    test_name   = name;
    test_err0   = errors;
    cc_requests = 0;

    // Reset a sequencer that an earlier failure left running
    if (!idle || cc_ack) begin
      $display("  resetting the sequencer before %s", name);
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
      repeat (3) @(posedge clk);
    end
  endtask

  task automatic end_test(bit extra_ok = 1'b1, string extra_msg = "");
    if (!extra_ok) fail(extra_msg);
    if (errors == test_err0) begin
      passed++;
      $display("PASS %s", test_name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", test_name, errors - test_err0);
    end
  endtask

  // Copy the configuration into the checker and pulse start_i
  task automatic start_run();
    L             = int'(cfg.chain_len);
    P             = int'(cfg.pattern_count);
    K             = 1 << int'(cfg.shift_rate);
    S             = int'(cfg.se_settle);
    SK            = S * K;
    I             = int'(cfg.interval_len);
    RS            = int'(cfg.reseed_start);
    RP            = int'(cfg.reseed_period);
    N             = int'(cfg.seed_count);
    T             = int'(cfg.cc_timeout);
    n_events      = 0;
    n_tags        = 0;
    n_req_delayed = 0;
    n_timeouts    = 0;
    n_done        = 0;
    n_stalls      = 0;
    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
  endtask

  task automatic pulse_abort();
    @(posedge clk);
    abort_in <= 1'b1;
    @(posedge clk);
    abort_in <= 1'b0;
  endtask

  // Wait for the end of the run, then drop go_i as the partition would
  task automatic wait_end(int limit, int go_hold = 1);
    int t0;
    t0 = cyc;
    while (!(ph == MDone || ph == MStopped) && cyc - t0 < limit) @(negedge clk);
    if (!(ph == MDone || ph == MStopped)) fail($sformatf("run did not end in %0d cycles", limit));
    repeat (go_hold) @(posedge clk);
    go <= 1'b0;
    repeat (4) @(posedge clk);
  endtask

  task automatic run(int go_delay = 3, int limit = 200000, int go_hold = 1);
    start_run();
    repeat (go_delay) @(posedge clk);
    go <= 1'b1;
    wait_end(limit, go_hold);
  endtask

  // Wait until the checker reaches a phase, then some cycles more
  task automatic wait_phase(mon_e target, int min_seg = 0, int extra = 0);
    while (!(ph == target && seg >= min_seg)) @(negedge clk);
    repeat (extra) @(negedge clk);
  endtask

  function automatic bit run_completed();
    return (ph == MDone) && (n_done == 1) && (n_timeouts == 0);
  endfunction

  function automatic bit periods_are(int expected);
    for (int j = 0; j < P; j++) begin
      if (!seg_first.exists(j) || !seg_first.exists(j + 1)) return 1'b0;
      if (seg_first[j+1] - seg_first[j] != expected) begin
        $display("  pattern %0d period %0d, expected %0d", j, seg_first[j+1] - seg_first[j],
                 expected);
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit reseeds_are(int expected[$]);
    if (reseed_pats.size() != expected.size()) begin
      $display("  %0d reseeds, expected %0d", reseed_pats.size(), expected.size());
      return 1'b0;
    end
    foreach (expected[i]) begin
      if (reseed_pats[i] != expected[i]) begin
        $display("  reseed %0d before pattern %0d, expected %0d", i, reseed_pats[i], expected[i]);
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic string capture_name(bit loc);
    return loc ? "pair" : "single";
  endfunction

  // Pattern periods from the specification table, S = 1
  function automatic int table_period(int rate, bit loc, int len);
    case (rate)
      0: return loc ? len + 4 : len + 3;
      1: return loc ? 2 * len + 6 : 2 * len + 5;
      default: return loc ? 4 * len + 10 : 4 * len + 9;
    endcase
  endfunction

  // Tests
  task automatic test_periods();
    int lens[3] = '{1, 8, 512};
    for (int rate = 0; rate < 3; rate++) begin
      for (int loc = 0; loc < 2; loc++) begin
        foreach (lens[i]) begin
          set_defaults();
          set_run(rate, 1, loc[0], lens[i], 5, 2);
          begin_test($sformatf("period K=%0d %s L=%0d", 1 << rate, capture_name(loc != 0), lens[i]
                     ));
          run();
          end_test(run_completed() && periods_are(table_period(rate, loc[0], lens[i])),
                   "period or completion");
        end
      end
    end
  endtask

  task automatic test_settle();
    int rates[4] = '{0, 1, 2, 1};
    int settles[4] = '{2, 3, 3, 2};
    int locs[4] = '{0, 1, 0, 1};
    int lens[4] = '{5, 1, 3, 2};
    foreach (rates[i]) begin
      set_defaults();
      set_run(rates[i], settles[i], locs[i][0], lens[i], 4, 3);
      begin_test($sformatf("settle S=%0d K=%0d L=%0d", settles[i], 1 << rates[i], lens[i]));
      run();
      end_test(run_completed() && periods_are(lens[i] * K + 2 * SK + 1 + locs[i]),
               "period from the window steps");
    end
  endtask

  task automatic test_reseed();
    int exp_pats[$];

    set_defaults();
    set_run(0, 1, 0, 3, 12, 4);
    set_reseed(3, 2, 4);
    seed_gap = 5;
    begin_test("reseed RS=3 RP=2 N=4 P=12");
    run();
    exp_pats = '{0, 3, 5, 7};
    end_test(run_completed() && reseeds_are(exp_pats), "reseed schedule");

    // Top-off seeds after 16,384 random patterns, run shortened to 16 of them
    set_defaults();
    set_run(0, 1, 0, 1, 16400, 257);
    set_reseed(16384, 1, 33);
    begin_test("reseed RS=16384 RP=1 N=33 P=16400");
    run(3, 400000);
    exp_pats = '{0};
    for (int j = 16384; j < 16400; j++) exp_pats.push_back(j);
    end_test(run_completed() && reseeds_are(exp_pats), "top-off schedule");

    set_defaults();
    set_run(1, 1, 1, 1, 16420, 257);
    set_reseed(16384, 1, 33);
    begin_test("reseed RS=16384 RP=1 N=33 P=16420 K=2 pair");
    run(3, 800000);
    exp_pats = '{0};
    for (int j = 16384; j < 16416; j++) exp_pats.push_back(j);
    end_test(run_completed() && reseeds_are(exp_pats), "top-off schedule");

    // Seed 32 would be due at pattern P, and the model holds only 32 seeds
    set_defaults();
    set_run(0, 1, 0, 2, 32, 8);
    set_reseed(1, 1, 33);
    seed_preload = 32;
    seed_gap     = 1;
    begin_test("reseed at P: RS=1 RP=1 N=33 P=32");
    run();
    exp_pats = '{0};
    for (int j = 1; j < 32; j++) exp_pats.push_back(j);
    end_test(run_completed() && reseeds_are(exp_pats), "reseed at P skipped");

    set_defaults();
    set_run(1, 2, 1, 4, 5, 2);
    set_reseed(5, 1, 2);
    seed_preload = 1;
    begin_test("reseed at P: RS=P=5 N=2");
    run();
    exp_pats = '{0};
    end_test(run_completed() && reseeds_are(exp_pats), "seed 1 never loaded");

    set_defaults();
    set_run(0, 1, 1, 2, 16, 4);
    set_reseed(10, 3, 5);
    seed_preload = 3;
    begin_test("reseed past P: RS=10 RP=3 N=5 P=16");
    run();
    exp_pats = '{0, 10, 13};
    end_test(run_completed() && reseeds_are(exp_pats), "seeds 3 and 4 never loaded");

    set_defaults();
    set_run(2, 1, 0, 1, 6, 6);
    set_reseed(1, 1, 64);
    seed_gap = 3;
    begin_test("reseed every pattern K=4 with seed refetch");
    run();
    exp_pats = '{0, 1, 2, 3, 4, 5};
    end_test(run_completed() && reseeds_are(exp_pats), "reseed every pattern");
  endtask

  task automatic test_tags();
    int lens [5] = '{4, 2, 3, 1, 7};
    int pats [5] = '{10, 7, 5, 1, 64};
    int intvs[5] = '{3, 1, 5, 1, 1};
    foreach (lens[i]) begin
      set_defaults();
      set_run(i % 3, 1, i[0], lens[i], pats[i], intvs[i]);
      begin_test($sformatf("tags L=%0d P=%0d I=%0d", lens[i], pats[i], intvs[i]));
      run();
      end_test(run_completed() && n_tags == pats[i] * lens[i] && n_events == pats[i] + 1,
               "tag or event count");
    end
  endtask

  task automatic test_four_phase();
    // The acknowledge falls three cycles later than the fastest controller
    for (int loc = 0; loc < 2; loc++) begin
      set_defaults();
      set_run(0, 1, loc[0], 1, 8, 2);
      cc_fall_lat = 4;
      begin_test($sformatf("four-phase late ack fall L=1 K=1 %s", capture_name(loc != 0)));
      run();
      end_test(run_completed() && n_req_delayed == 7, "every later request waits for ack low");
    end

    set_defaults();
    set_run(1, 1, 1, 1, 6, 2);
    cc_fall_lat = 6;
    cc_rise_lat = 3;
    begin_test("four-phase late ack fall L=1 K=2 pair");
    run();
    end_test(run_completed() && n_req_delayed > 0, "requests wait for ack low");

    // A late acknowledge of a timed-out request must not end the next run's capture
    set_defaults();
    set_run(0, 1, 0, 2, 3, 1);
    cfg.cc_timeout = 16'd6;
    cc_hang_from   = 0;
    cc_late_ack    = 4;
    cc_late_hold   = 30;
    begin_test("late acknowledge after a timeout, then restart");
    run();
    if (!(ph == MStopped && n_timeouts == 1)) fail("first run did not time out");
    cc_hang_from   = -1;
    cfg.cc_timeout = 16'd64;
    run(1);
    end_test(run_completed() && n_req_delayed == 1, "first request waits for the late ack");
  endtask

  task automatic test_timeouts();
    set_defaults();
    set_run(0, 1, 0, 4, 6, 2);
    cfg.cc_timeout = 16'd20;
    cc_hang_from   = 2;
    begin_test("clock controller hang ends in cc_timeout_o");
    run();
    end_test(ph == MStopped && n_timeouts == 1 && n_done == 0 && acks == 2, "hang outcome");

    set_defaults();
    set_run(1, 2, 1, 3, 3, 1);
    cfg.cc_timeout = 16'd5;
    cc_rise_lat    = 3;
    begin_test("acknowledge in the last cycle of CC_TIMEOUT");
    run();
    end_test(run_completed(), "completion");

    set_defaults();
    set_run(0, 1, 0, 3, 3, 1);
    cfg.cc_timeout = 16'd5;
    cc_rise_lat    = 5;
    begin_test("acknowledge one cycle after CC_TIMEOUT");
    run();
    end_test(ph == MStopped && n_timeouts == 1 && n_done == 0 && acks == 0, "timeout outcome");

    set_defaults();
    set_run(2, 1, 1, 2, 5, 1);
    cfg.cc_timeout = 16'd9;
    cc_stuck_from  = 1;
    begin_test("acknowledge stuck high ends in cc_timeout_o");
    run();
    end_test(ph == MStopped && n_timeouts == 1 && n_done == 0 && acks == 2, "timeout outcome");

    set_defaults();
    set_run(0, 1, 0, 1, 4, 1);
    cfg.cc_timeout = 16'd1;
    begin_test("CC_TIMEOUT = 1 with a one-cycle controller");
    run();
    end_test(ph == MStopped && n_timeouts == 1 && acks == 0, "timeout outcome");
  endtask

  task automatic test_aborts();
    int exp_pats[$];

    set_defaults();
    set_run(1, 1, 0, 8, 4, 2);
    begin_test("abort in shift K=2");
    start_run();
    go <= 1'b1;
    wait_phase(MShift, 1, 5);
    pulse_abort();
    wait_end(1000);
    end_test(ph == MStopped && n_done == 0, "abort outcome");

    set_defaults();
    set_run(0, 1, 1, 5, 4, 2);
    begin_test("abort in shift K=1 on the last shift");
    start_run();
    go <= 1'b1;
    wait_phase(MShift, 2);
    while (!(sidx == L - 2)) @(negedge clk);
    pulse_abort();
    wait_end(1000);
    end_test(ph == MStopped && n_done == 0, "abort outcome");

    set_defaults();
    set_run(2, 1, 0, 3, 4, 2);
    begin_test("abort in final unload");
    start_run();
    go <= 1'b1;
    wait_phase(MShift, 4, 2);
    pulse_abort();
    wait_end(1000);
    end_test(ph == MStopped && n_done == 0, "abort outcome");

    set_defaults();
    set_run(0, 1, 1, 4, 4, 2);
    cc_rise_lat = 6;
    begin_test("abort with the capture request open");
    start_run();
    go <= 1'b1;
    wait_phase(MReq, 1, 1);
    pulse_abort();
    wait_end(1000);
    end_test(ph == MStopped && n_done == 0 && n_timeouts == 0 && acks == 2, "request finished");

    set_defaults();
    set_run(1, 1, 0, 4, 4, 2);
    cfg.cc_timeout = 16'd12;
    cc_hang_from   = 1;
    begin_test("abort with a hung request ends by its timeout");
    start_run();
    go <= 1'b1;
    wait_phase(MReq, 1, 2);
    pulse_abort();
    wait_end(1000);
    end_test(ph == MStopped && n_done == 0 && n_timeouts == 1 && acks == 1, "request timed out");

    set_defaults();
    set_run(1, 3, 0, 4, 4, 2);
    begin_test("abort in the window before the request");
    start_run();
    go <= 1'b1;
    wait_phase(MPreReq, 1, 1);
    pulse_abort();
    wait_end(1000);
    end_test(ph == MStopped && n_done == 0 && acks == 1, "no request after abort");

    set_defaults();
    set_run(0, 2, 0, 4, 4, 2);
    mask_gap = 20;
    begin_test("abort in the window after the acknowledge");
    start_run();
    go <= 1'b1;
    wait_phase(MPost, 1, 4);
    pulse_abort();
    wait_end(1000);
    end_test(ph == MStopped && n_done == 0 && acks == 2, "abort outcome");

    set_defaults();
    set_run(0, 1, 0, 2, 4, 2);
    cfg.cc_timeout = 16'd50;
    cc_stuck_from  = 1;
    begin_test("abort while waiting for acknowledge low");
    start_run();
    go <= 1'b1;
    wait_phase(MPreReq, 2, 5);
    pulse_abort();
    wait_end(1000);
    end_test(ph == MStopped && n_done == 0 && n_timeouts == 0, "abort outcome");

    set_defaults();
    set_run(0, 1, 0, 2, 3, 2);
    diag_never = 1'b1;
    begin_test("abort while waiting for diag_done_i");
    start_run();
    go <= 1'b1;
    wait_phase(MDrain, 0, 6);
    pulse_abort();
    wait_end(1000);
    end_test(ph == MStopped && n_done == 0, "abort outcome");

    set_defaults();
    set_run(0, 1, 0, 2, 3, 2);
    begin_test("abort before go_i");
    start_run();
    repeat (2) @(posedge clk);
    pulse_abort();
    repeat (2) @(posedge clk);
    go <= 1'b1;
    repeat (40) @(posedge clk);
    go <= 1'b0;
    repeat (2) @(posedge clk);
    end_test(ph == MStopped && n_events == 0, "no run after abort");

    // A new run after an abort starts from a clean state
    set_defaults();
    set_run(1, 1, 1, 3, 5, 2);
    set_reseed(2, 2, 3);
    begin_test("run after abort");
    run();
    exp_pats = '{0, 2, 4};
    end_test(run_completed() && reseeds_are(exp_pats), "clean restart");
  endtask

  task automatic test_stalls();
    set_defaults();
    set_run(0, 1, 0, 2, 12, 3);
    set_reseed(1, 1, 13);
    mask_gap   = 7;
    golden_gap = 3;
    seed_gap   = 9;
    begin_test("ready stalls hold the window");
    run();
    end_test(run_completed() && n_stalls > 0, "stalls seen");

    set_defaults();
    set_run(1, 1, 1, 4, 20, 5);
    set_reseed(1, 1, 20);
    cfg.seed_source = SeedTap;
    seed_preload    = 3;
    seed_trickle    = 60;
    begin_test("deterministic seeds arriving slowly");
    run(3, 100000);
    end_test(run_completed() && n_stalls > 0, "stalls seen");

    set_defaults();
    set_run(2, 2, 0, 3, 4, 2);
    prep_gap = 40;
    begin_test("preparation longer than the settle time");
    run();
    end_test(run_completed(), "completion");

    set_defaults();
    set_run(0, 1, 1, 3, 30, 4);
    set_reseed(2, 3, 9);
    ready_random = 1'b1;
    begin_test("random ready drops");
    run();
    end_test(run_completed() && n_stalls > 0, "stalls seen");
  endtask

  task automatic test_run_control();
    int exp_pats[$];

    set_defaults();
    set_run(0, 1, 0, 1, 1, 1);
    begin_test("single pattern L=1");
    run();
    end_test(run_completed() && n_tags == 1, "completion");

    set_defaults();
    set_run(2, 3, 1, 512, 2, 1);
    begin_test("L=512 K=4 S=3 pair");
    run();
    end_test(run_completed() && periods_are(512 * 4 + 2 * 12 + 2), "completion");

    set_defaults();
    set_run(1, 1, 0, 3, 4, 2);
    diag_lat = 1;
    begin_test("diag_done_i right after the last tag");
    run();
    end_test(run_completed(), "completion");

    set_defaults();
    set_run(0, 2, 1, 3, 4, 2);
    diag_lat = 40;
    begin_test("diag_done_i late");
    run();
    end_test(run_completed(), "completion");

    // go_i stays high after done_o and must not start another run
    set_defaults();
    set_run(0, 1, 0, 4, 3, 3);
    begin_test("go_i held after done_o");
    run(3, 10000, 20);
    end_test(run_completed() && n_events == 4, "single run");

    set_defaults();
    set_run(1, 1, 1, 6, 5, 2);
    set_reseed(3, 1, 3);
    begin_test("back-to-back runs");
    run(1);
    set_run(0, 2, 0, 2, 7, 3);
    set_reseed(2, 4, 4);
    run(1);
    exp_pats = '{0, 2, 6};
    end_test(run_completed() && reseeds_are(exp_pats), "second run schedule");
  endtask

  task automatic test_random(int count);
    for (int t = 0; t < count; t++) begin
      set_defaults();
      set_run(rnd_range(0, 2), rnd_range(1, 3), rnd_range(0, 1) == 1, rnd_range(1, 24), rnd_range(
              1, 40), 1);
      cfg.interval_len = PatWidth'(rnd_range((int'(cfg.pattern_count) + 63) / 64, 8));
      if (rnd_range(0, 2) != 0) begin
        set_reseed(rnd_range(1, 12), rnd_range(1, 5), rnd_range(1, 20));
      end
      cc_rise_lat  = rnd_range(1, 5);
      cc_fall_lat  = rnd_range(1, 6);
      mask_gap     = rnd_range(0, 12);
      golden_gap   = rnd_range(0, 12);
      seed_gap     = rnd_range(0, 20);
      prep_gap     = rnd_range(0, 20);
      diag_lat     = rnd_range(1, 10);
      ready_random = (rnd_range(0, 3) == 0);
      begin_test($sformatf(
                 "random %0d: K=%0d S=%0d L=%0d P=%0d I=%0d RS=%0d RP=%0d N=%0d",
                 t,
                 1 << int'(cfg.shift_rate),
                 cfg.se_settle,
                 cfg.chain_len,
                 cfg.pattern_count,
                 cfg.interval_len,
                 cfg.reseed_start,
                 cfg.reseed_period,
                 cfg.seed_count
                 ));
      run(rnd_range(1, 6));
      end_test(run_completed(), "completion");
    end
  endtask

  initial begin
    set_defaults();

    // Start out of reset so the reset falls on an edge
    #1;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    test_periods();
    test_settle();
    test_reseed();
    test_tags();
    test_four_phase();
    test_timeouts();
    test_aborts();
    test_stalls();
    test_run_control();
    test_random(40);

    $display("%0d passed, %0d failed", passed, failed);
    $finish(0);
  end

  // Cycle watchdog
  localparam longint unsigned WatchdogCycles = 3_000_000;
  `include "kl_watchdog.svh"

endmodule
