// Memory BIST run controller

`include "kl_assert.svh"

module kl_mbist_ctrl
  import kl_mbist_pkg::*;
#(
    parameter int unsigned NumMems = RefNumMems,
    parameter kl_mbist_geom_t [MaxMems-1:0] Geometry = RefGeometry
) (
    input logic clk_i,
    input logic rst_ni,

    // Block ports
    input  logic start_i,
    input  logic mem_ack_i,
    output logic mem_req_o,
    output logic done_o,
    output logic pass_o,

    // Registers
    input  kl_mbist_cfg_t                      cfg_i,
    input  logic                               apb_start_i,
    input  logic                               apb_abort_i,
    input  logic                               repair_req_i,
    input  logic             [MemIdxWidth-1:0] repair_mem_i,
    input  kl_mbist_repair_t                   repair_data_i,
    output logic                               repair_done_o,
    output logic                               busy_o,
    output logic             [MemIdxWidth-1:0] mem_o,
    output logic             [            2:0] step_o,
    output logic                               run_start_o,
    output logic                               done_event_o,
    output kl_mbist_errors_t                   errors_o,
    output logic             [MemIdxWidth-1:0] result_mem_o,
    output kl_mbist_result_t                   result_o,
    output logic                               result_verdict_we_o,
    output logic                               result_status_we_o,

    // March engine and analysis
    output kl_mbist_cfg_t                       run_cfg_o,
    output logic                                pass_start_o,
    output logic              [MemIdxWidth-1:0] pass_mem_o,
    output logic                                pass_repaired_o,
    output kl_mbist_geom_t                      pass_geom_o,
    output logic                                march_abort_o,
    input  logic                                analysis_valid_i,
    input  kl_mbist_verdict_e                   verdict_i,
    input  kl_mbist_repair_t                    solution_i,
    input  logic              [            1:0] rows_used_i,
    input  logic              [            1:0] ios_used_i,
    input  logic                                pass_fail_i,

    // Collars
    output logic             [MaxMems-1:0] bist_sel_o,
    output logic             [MaxMems-1:0] stage_we_o,
    output kl_mbist_repair_t               stage_data_o,
    output logic             [MaxMems-1:0] commit_o
);

  // Edges from a load's staging to the repair register holding it
  localparam int unsigned CommitToRepair = 3;
  localparam int unsigned LoadCycles = 1 + CommitToRepair;
  localparam int unsigned RepairWaitStages = LoadCycles;

  // Edges from an abort to the fall of mem_req_o
  localparam int unsigned AbortCycles = 5;

  localparam logic [MaxMems-1:0] PresentMask = MaxMems'((1 << NumMems) - 1);

  typedef enum logic [2:0] {
    StIdle    = 3'd0,
    StRequest = 3'd1,
    StAcquire = 3'd2,
    StPass    = 3'd3,
    StLoad    = 3'd4,
    StDrain   = 3'd5,
    StStop    = 3'd6,
    StRelease = 3'd7
  } state_e;

  typedef enum logic [2:0] {
    StepIdle     = 3'd0,
    StepRequest  = 3'd1,
    StepRaw      = 3'd2,
    StepAnalysis = 3'd3,
    StepLoad     = 3'd4,
    StepVerify   = 3'd5,
    StepRelease  = 3'd6
  } step_e;

  // Inputs as seen at the rising edges
  logic                                    start_q;
  logic                                    ack_q;
  logic                                    start_seen_q;
  logic                                    start_prev_q;
  logic                                    ack_seen_q;
  logic                                    start_rise;

  // Run state
  state_e                                  state_q;
  state_e                                  state_d;
  logic             [    TimeoutWidth-1:0] timer_q;
  logic             [    TimeoutWidth-1:0] timer_d;
  logic                                    wait_expired;
  logic                                    busy_q;
  logic                                    busy_d;
  logic                                    ended_q;
  logic                                    done_q;
  logic                                    done_d;
  logic                                    pass_q;
  logic                                    pass_d;
  logic                                    keyon_q;
  logic                                    keyon_d;
  logic                                    run_ok_q;
  logic                                    run_ok_d;
  logic                                    acquired_q;
  logic                                    acquired_d;
  logic                                    mem_req_q;
  logic                                    mem_req_d;
  logic             [         MaxMems-1:0] bist_sel_q;
  logic             [         MaxMems-1:0] bist_sel_d;
  logic             [         MaxMems-1:0] remaining_q;
  logic             [         MaxMems-1:0] remaining_d;
  logic             [         MaxMems-1:0] start_select;

  // Passes
  logic                                    pass_start_q;
  logic                                    pass_start_d;
  logic                                    pass_repaired_q;
  logic                                    pass_repaired_d;
  logic             [     MemIdxWidth-1:0] mem_q;
  logic             [     MemIdxWidth-1:0] mem_d;
  kl_mbist_geom_t                          pass_geom_q;
  kl_mbist_geom_t                          pass_geom_d;
  logic                                    march_abort_q;
  logic                                    march_abort_d;
  logic             [     MemIdxWidth-1:0] next_mem;
  logic                                    next_valid;
  logic                                    advance;

  // Events
  logic                                    key_start;
  logic                                    run_start;
  logic                                    ack_drop;
  logic                                    abort_request;
  logic                                    finish;
  logic                                    rise_timeout;
  logic                                    fall_timeout;
  logic                                    verdict_we;
  logic                                    status_we;
  kl_mbist_status_e                        status;
  logic                                    run_stage;

  // Repair staging
  logic             [         MaxMems-1:0] stage_we_q;
  logic             [         MaxMems-1:0] stage_we_d;
  kl_mbist_repair_t                        stage_data_q;
  logic             [         MaxMems-1:0] commit_q;
  logic             [RepairWaitStages-1:0] repair_wait_q;
  logic                                    repair_done_q;

  // Sample start_i and mem_ack_i on the falling edge
  // The system launches them from rising-edge flops with a minimum delay far
  // below the clock insertion delay inside the block. The falling edge gives
  // half a cycle of hold margin, and the value taken there is the one seen at
  // the next rising edge.
  always_ff @(negedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= 1'b0;
      ack_q   <= 1'b0;
    end else begin
      start_q <= start_i;
      ack_q   <= mem_ack_i;
    end
  end

  // Detect a start_i rise
  // The rise is acted on one edge after it is seen, so it is registered
  // first. A reset counts as start_i seen low.
  assign start_rise = start_seen_q && !start_prev_q;

  // Accept a start
  // A start_i rise seen at the edge at which the run ends is still refused,
  // and an APB start for the same edge wins.
  assign key_start = start_rise && !busy_q && !ended_q && !apb_start_i;
  assign run_start = !busy_q && (apb_start_i || key_start);
  assign start_select = (apb_start_i ? cfg_i.mem_select : KeyOnCfg.mem_select) & PresentMask;

  // Find the next selected memory in index order
  always_comb begin
    next_valid = 1'b0;
    next_mem   = '0;
    for (int m = MaxMems - 1; m >= 0; m--) begin
      if (remaining_q[m]) begin
        next_valid = 1'b1;
        next_mem   = MemIdxWidth'(m);
      end
    end
  end

  assign wait_expired = (timer_q == run_cfg_o.timeout);

  // Flag a drop of mem_ack_i while the memories are held
  assign ack_drop = acquired_q && mem_req_q && ack_seen_q && !ack_q;

  // Sequence the run
  always_comb begin
    state_d = state_q;
    timer_d = timer_q;
    busy_d = busy_q;
    done_d = done_q;
    keyon_d = keyon_q;
    acquired_d = acquired_q;
    mem_req_d = mem_req_q;
    bist_sel_d = bist_sel_q;
    remaining_d = remaining_q;
    pass_start_d = 1'b0;
    pass_repaired_d = pass_repaired_q;
    mem_d = mem_q;
    pass_geom_d = pass_geom_q;
    march_abort_d = 1'b0;
    abort_request = 1'b0;
    advance = 1'b0;
    finish = 1'b0;
    rise_timeout = 1'b0;
    fall_timeout = 1'b0;
    verdict_we = 1'b0;
    status_we = 1'b0;
    status = StatusAborted;
    run_stage = 1'b0;

    unique case (state_q)
      StIdle: begin
        if (run_start) begin
          state_d = StRequest;
          timer_d = '0;
          busy_d = 1'b1;
          done_d = 1'b0;
          keyon_d = !apb_start_i;
          remaining_d = start_select;
        end
      end

      // Raise the request once mem_ack_i is seen low
      StRequest: begin
        if (wait_expired) begin
          rise_timeout = 1'b1;
          finish = 1'b1;
        end else if (apb_abort_i) begin
          abort_request = 1'b1;
          state_d = StStop;
        end else if (!ack_q) begin
          state_d   = StAcquire;
          timer_d   = '0;
          mem_req_d = 1'b1;
        end else begin
          timer_d = timer_q + 1'b1;
        end
      end

      // Take the memories once mem_ack_i is seen high
      StAcquire: begin
        if (wait_expired) begin
          rise_timeout = 1'b1;
          state_d = StRelease;
          timer_d = '0;
          mem_req_d = 1'b0;
        end else if (apb_abort_i) begin
          abort_request = 1'b1;
          state_d = StDrain;
          timer_d = '0;
          if (ack_q) begin
            acquired_d = 1'b1;
            bist_sel_d = remaining_q;
          end
        end else if (ack_q) begin
          acquired_d = 1'b1;
          bist_sel_d = remaining_q;
          advance = 1'b1;
        end else begin
          timer_d = timer_q + 1'b1;
        end
      end

      // Take the verdict one edge after analysis_valid_i
      StPass: begin
        if (apb_abort_i || ack_drop) begin
          abort_request = 1'b1;
          status_we = 1'b1;
          state_d = StDrain;
          timer_d = '0;
        end else if (analysis_valid_i) begin
          status_we = 1'b1;
          if (pass_repaired_q) begin
            status  = pass_fail_i ? StatusFailedRepair : StatusRepaired;
            advance = 1'b1;
          end else begin
            verdict_we = 1'b1;
            unique case (verdict_i)
              VerdictNoFail: begin
                status  = StatusPassed;
                advance = 1'b1;
              end
              VerdictRepairable: begin
                status = StatusNotLoaded;
                if (run_cfg_o.repair_en) begin
                  status_we = 1'b0;
                  run_stage = 1'b1;
                  state_d   = StLoad;
                  timer_d   = '0;
                end else begin
                  advance = 1'b1;
                end
              end
              default: begin
                status  = StatusUnrepairable;
                advance = 1'b1;
              end
            endcase
          end
        end
      end

      // Wait for the repair register to take the load
      StLoad: begin
        if (apb_abort_i || ack_drop) begin
          abort_request = 1'b1;
          status_we = 1'b1;
          state_d = StDrain;
          timer_d = '0;
        end else if (timer_q == TimeoutWidth'(LoadCycles - 1)) begin
          if (run_cfg_o.verify_en) begin
            state_d = StPass;
            pass_start_d = 1'b1;
            pass_repaired_d = 1'b1;
          end else begin
            status_we = 1'b1;
            status = StatusRepaired;
            advance = 1'b1;
          end
        end else begin
          timer_d = timer_q + 1'b1;
        end
      end

      // Let the stopped pass drain before the release
      // mem_ack_i may still rise here, and the memories then count as taken
      // until the release.
      StDrain: begin
        if (!acquired_q && ack_q) begin
          acquired_d = 1'b1;
          bist_sel_d = remaining_q;
        end
        if (timer_q == TimeoutWidth'(AbortCycles - 1)) begin
          state_d = StRelease;
          timer_d = '0;
          mem_req_d = 1'b0;
          bist_sel_d = '0;
        end else begin
          timer_d = timer_q + 1'b1;
        end
      end

      StStop: begin
        finish = 1'b1;
      end

      // Wait for mem_ack_i to be seen low
      StRelease: begin
        if (wait_expired) begin
          fall_timeout = 1'b1;
          finish = 1'b1;
        end else if (!ack_q) begin
          finish = 1'b1;
        end else begin
          timer_d = timer_q + 1'b1;
        end
      end

      default: begin
        state_d = StIdle;
      end
    endcase

    // Start the next memory or release
    if (advance) begin
      if (next_valid) begin
        state_d = StPass;
        pass_start_d = 1'b1;
        pass_repaired_d = 1'b0;
        mem_d = next_mem;
        pass_geom_d = Geometry[next_mem];
        remaining_d[next_mem] = 1'b0;
      end else begin
        state_d = StRelease;
        timer_d = '0;
        mem_req_d = 1'b0;
        bist_sel_d = '0;
      end
    end

    if (abort_request) begin
      march_abort_d = 1'b1;
    end

    if (finish) begin
      state_d = StIdle;
      timer_d = '0;
      busy_d = 1'b0;
      done_d = 1'b1;
      acquired_d = 1'b0;
    end
  end

  // Track the verdict of the run
  always_comb begin
    run_ok_d = run_ok_q;
    pass_d   = pass_q;
    if (run_start) begin
      run_ok_d = 1'b1;
      pass_d   = 1'b0;
    end
    if (abort_request || rise_timeout || fall_timeout || ack_drop) begin
      run_ok_d = 1'b0;
    end
    if (status_we && !(status inside {StatusPassed, StatusRepaired})) begin
      run_ok_d = 1'b0;
    end
    if (finish) begin
      pass_d = run_ok_d;
    end
  end

  // Stage a repair from the analysis or from an APB write
  // The two never overlap, and the commit always follows the staging by one
  // edge, so one register serves both.
  always_comb begin
    stage_we_d = '0;
    if (repair_req_i) begin
      stage_we_d[repair_mem_i] = 1'b1;
    end
    if (run_stage) begin
      stage_we_d[mem_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_seen_q <= 1'b0;
      start_prev_q <= 1'b0;
      ack_seen_q <= 1'b0;
      state_q <= StIdle;
      timer_q <= '0;
      busy_q <= 1'b0;
      ended_q <= 1'b0;
      done_q <= 1'b0;
      pass_q <= 1'b0;
      keyon_q <= 1'b0;
      run_ok_q <= 1'b0;
      acquired_q <= 1'b0;
      mem_req_q <= 1'b0;
      bist_sel_q <= '0;
      remaining_q <= '0;
      pass_start_q <= 1'b0;
      pass_repaired_q <= 1'b0;
      mem_q <= '0;
      pass_geom_q <= '0;
      march_abort_q <= 1'b0;
      stage_we_q <= '0;
      stage_data_q <= '0;
      commit_q <= '0;
      repair_wait_q <= '0;
      repair_done_q <= 1'b0;
    end else begin
      start_seen_q <= start_q;
      start_prev_q <= start_seen_q;
      ack_seen_q <= ack_q;
      state_q <= state_d;
      timer_q <= timer_d;
      busy_q <= busy_d;
      ended_q <= finish;
      done_q <= done_d;
      pass_q <= pass_d;
      keyon_q <= keyon_d;
      run_ok_q <= run_ok_d;
      acquired_q <= acquired_d;
      mem_req_q <= mem_req_d;
      bist_sel_q <= bist_sel_d;
      remaining_q <= remaining_d;
      pass_start_q <= pass_start_d;
      pass_repaired_q <= pass_repaired_d;
      mem_q <= mem_d;
      pass_geom_q <= pass_geom_d;
      march_abort_q <= march_abort_d;
      stage_we_q <= stage_we_d;
      if (repair_req_i) begin
        stage_data_q <= repair_data_i;
      end else if (run_stage) begin
        stage_data_q <= solution_i;
      end
      commit_q <= stage_we_q;
      repair_wait_q <= {repair_wait_q[RepairWaitStages-2:0], repair_req_i};
      repair_done_q <= repair_wait_q[RepairWaitStages-1];
    end
  end

  // Decode the step
  always_comb begin
    unique case (state_q)
      StIdle: step_o = StepIdle;
      StRequest, StAcquire: step_o = StepRequest;
      StPass: begin
        if (pass_repaired_q) begin
          step_o = StepVerify;
        end else if (analysis_valid_i) begin
          step_o = StepAnalysis;
        end else begin
          step_o = StepRaw;
        end
      end
      StLoad: step_o = StepLoad;
      default: step_o = StepRelease;
    endcase
  end

  // Write the results
  always_comb begin
    result_o = '0;
    result_o.status = status;
    result_o.verdict = verdict_i;
    if (verdict_i == VerdictRepairable) begin
      result_o.rows_used = rows_used_i;
      result_o.ios_used  = ios_used_i;
      result_o.solution  = solution_i;
    end
  end

  assign result_mem_o = mem_q;
  assign result_verdict_we_o = verdict_we;
  assign result_status_we_o = status_we;

  // Report the errors
  always_comb begin
    errors_o = '0;
    errors_o.start_busy = start_rise && !key_start;
    errors_o.ack_rise_timeout = rise_timeout;
    errors_o.ack_drop = ack_drop;
    errors_o.ack_fall_timeout = fall_timeout;
  end

  // Drive the outputs
  assign mem_req_o = mem_req_q;
  assign done_o = done_q;
  assign pass_o = pass_q;
  assign busy_o = busy_q;
  assign mem_o = mem_q;
  assign run_start_o = run_start;
  assign done_event_o = finish;
  assign run_cfg_o = keyon_q ? KeyOnCfg : cfg_i;
  assign pass_start_o = pass_start_q;
  assign pass_mem_o = mem_q;
  assign pass_repaired_o = pass_repaired_q;
  assign pass_geom_o = pass_geom_q;
  assign march_abort_o = march_abort_q;
  assign bist_sel_o = bist_sel_q;
  assign stage_we_o = stage_we_q;
  assign stage_data_o = stage_data_q;
  assign commit_o = commit_q;
  assign repair_done_o = repair_done_q;

  // Checker state
  // These flops only feed the assertions below.
  logic                      pass_open_q;
  logic [CommitToRepair-2:0] commit_age_q;
  logic                      commit_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_open_q  <= 1'b0;
      commit_age_q <= '0;
    end else begin
      pass_open_q  <= pass_start_q || (pass_open_q && !analysis_valid_i);
      commit_age_q <= {commit_age_q[CommitToRepair-3:0], |commit_q};
    end
  end

  assign commit_busy = |commit_q || |commit_age_q;

  // The assertions are disabled by the reset that also clears the flops.
  /* verilator lint_off SYNCASYNCNET */

  // Four-phase handshake
  `KL_ASSERT(ReqRiseAckLow_A, $rose(mem_req_o) |-> $past(!ack_q), clk_i, rst_ni)
  `KL_ASSERT(ReqRiseInRequest_A, $rose(mem_req_o) |-> $past(state_q == StRequest), clk_i, rst_ni)
  `KL_ASSERT(ReqInRun_A, mem_req_o |-> busy_o, clk_i, rst_ni)
  `KL_ASSERT(ReqFallReleases_A, $fell(mem_req_o) |-> state_q == StRelease, clk_i, rst_ni)
  `KL_ASSERT(DoneAfterRelease_A, $rose(done_o) |-> !mem_req_o && bist_sel_o == '0, clk_i, rst_ni)
  `KL_ASSERT(DoneAckLow_A, $rose(done_o) && $past(state_q == StRelease) |-> $past
                           (!ack_q || wait_expired), clk_i, rst_ni)

  // Memories selected only between E and F
  `KL_ASSERT(SelWhileHeld_A, bist_sel_o != '0 |-> mem_req_o && acquired_q, clk_i, rst_ni)
  `KL_ASSERT(SelRiseAckHigh_A, $rose(|bist_sel_o) |-> $past(ack_q), clk_i, rst_ni)
  `KL_ASSERT(SelFallWithReq_A, $fell(|bist_sel_o) |-> $fell(mem_req_o), clk_i, rst_ni)
  `KL_ASSERT(SelPresent_A, (bist_sel_o & ~PresentMask) == '0, clk_i, rst_ni)

  // One pass at a time
  `KL_ASSERT(OnePass_A, pass_start_o |-> !pass_open_q, clk_i, rst_ni)
  `KL_ASSERT(PassWhileHeld_A, pass_start_o |-> bist_sel_o[pass_mem_o], clk_i, rst_ni)
  `KL_ASSERT(AnalysisOfPass_A, analysis_valid_i |-> pass_open_q, clk_i, rst_ni)
  `KL_ASSERT(MemPresent_A, busy_o |-> 32'(mem_o) < NumMems, clk_i, rst_ni)

  // Abort to idle within the drain and one release wait
  `KL_ASSERT(AbortDrains_A, march_abort_o |-> state_q inside {StDrain, StStop}, clk_i, rst_ni)
  `KL_ASSERT(StopEnds_A, state_q == StStop |=> state_q == StIdle, clk_i, rst_ni)
  `KL_ASSERT(DrainBound_A, state_q == StDrain |-> timer_q < TimeoutWidth'(AbortCycles), clk_i,
             rst_ni)
  `KL_ASSERT(ReleaseBound_A, state_q == StRelease |-> timer_q <= run_cfg_o.timeout, clk_i, rst_ni)

  // Repair loads
  `KL_ASSERT(VerifyAfterCommit_A, pass_start_o && pass_repaired_o |-> !commit_busy, clk_i, rst_ni)
  `KL_ASSERT(StageOneSource_A, !(repair_req_i && run_stage), clk_i, rst_ni)
  `KL_ASSERT(StageNotInFlight_A, stage_we_o != '0 |-> !commit_busy, clk_i, rst_ni)
  `KL_ASSERT(StageOneMem_A, $onehot0(stage_we_o), clk_i, rst_ni)
  `KL_ASSERT(RepairOneAtATime_A, repair_req_i |-> repair_wait_q == '0, clk_i, rst_ni)
  `KL_ASSERT(RepairMemPresent_A, repair_req_i |-> 32'(repair_mem_i) < NumMems, clk_i, rst_ni)

  // Run control
  `KL_ASSERT(ApbStartIdle_A, apb_start_i |-> !busy_o, clk_i, rst_ni)
  `KL_ASSERT(BusyRise_A, $rose(busy_o) |-> $past(run_start_o), clk_i, rst_ni)
  `KL_ASSERT(BusyFall_A, $fell(busy_o) |-> $rose(done_o), clk_i, rst_ni)
  `KL_ASSERT(RunHasMemory_A, $rose(busy_o) |-> remaining_q != '0, clk_i, rst_ni)
  `KL_ASSERT(RunTimeoutSet_A, busy_o |-> run_cfg_o.timeout != '0, clk_i, rst_ni)
  `KL_ASSERT(PassOnlyDone_A, pass_o |-> done_o, clk_i, rst_ni)

  `KL_COVER(AbortAtVerdict_C, state_q == StPass && analysis_valid_i && abort_request, clk_i, rst_ni)
  `KL_COVER(AbortInLoad_C, state_q == StLoad && abort_request, clk_i, rst_ni)
  `KL_COVER(StartMeet_C, apb_start_i && start_rise, clk_i, rst_ni)

  /* verilator lint_on SYNCASYNCNET */

endmodule
