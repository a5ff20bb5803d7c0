// Memory BIST test plan cover points

module kl_mbist_cover
  import kl_mbist_pkg::*;
(
    // Ports of the block
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  por_ni,
    input logic                  bist_rst_ni,
    input logic                  start_i,
    input logic [RefNumMems-1:0] ce_i,
    input logic [RefNumMems-1:0] busy_i,

    // Signals between the units
    input kl_mbist_cfg_t                      run_cfg_i,
    input logic                               run_busy_i,
    input logic             [            2:0] run_step_i,
    input logic                               run_start_i,
    input logic                               done_event_i,
    input logic                               apb_start_i,
    input logic                               apb_abort_i,
    input kl_mbist_errors_t                   run_errors_i,
    input logic             [MemIdxWidth-1:0] result_mem_i,
    input kl_mbist_result_t                   result_i,
    input logic                               result_verdict_we_i,
    input kl_mbist_op_t                       op_i,
    input logic                               early_stop_i,
    input logic             [    MaxMems-1:0] bist_sel_i,
    input logic             [    MaxMems-1:0] stage_we_i,
    input logic             [    MaxMems-1:0] commit_i,
    input kl_mbist_repair_t [    MaxMems-1:0] repair_i,

    // Unit internals
    input kl_mbist_result_t [RefNumMems-1:0] results_i,
    input logic                              config_error_i,
    input logic                              ctrl_write_i,
    input logic             [           1:0] ctrl_data_i,
    input logic                              write_en_i,
    input logic                              config_write_i,
    input logic                              repair_write_i,
    input logic             [           2:0] chosen_i
);

  localparam int unsigned CommitToRepair = 3;
  localparam int unsigned AgeLimit = 1000;
  localparam logic [2:0] StepAnalysis = 3'd3;
  localparam int unsigned CtrlStart = 0;
  localparam int unsigned CtrlAbort = 1;

  typedef enum int unsigned {
    ErrConfig,
    ErrStartBusy,
    ErrAckRiseTimeout,
    ErrAckDrop,
    ErrAckFallTimeout
  } error_case_e;

  typedef enum int unsigned {
    MeetStartPairSeen,
    MeetStartPairDue,
    MeetStartAbortIdle,
    MeetAbortAckDrop,
    MeetAbortAtVerdict,
    MeetResetCutsCommit,
    MeetResetAfterCommit,
    MeetFuncBusyRise,
    MeetFuncBusyFall,
    MeetStartAtDone,
    MeetKeyonConfigWrite,
    MeetKeyonRepairWrite,
    MeetFuncRepairWrite
  } meet_case_e;

  typedef enum int unsigned {
    ResetRstInRun,
    ResetPor
  } reset_case_e;

  // Sampled values
  kl_mbist_prog_e                     program_value;
  logic             [MemIdxWidth-1:0] memory_value;
  kl_mbist_bg_e                       background_value;
  kl_mbist_status_e                   status_value;
  error_case_e                        error_case;
  logic                               stop_value;
  logic             [            2:0] order_value;
  meet_case_e                         meet_case;
  reset_case_e                        reset_case;

  covergroup program_cg;
    prog: coverpoint program_value {
      bins mats_plus = {ProgMatsPlus};
      bins march_cm = {ProgMarchCm};
      bins march_ss = {ProgMarchSs};
      bins retention = {ProgRetention};
    }
    memory: coverpoint memory_value {bins mem0 = {0}; bins mem1 = {1}; bins mem2 = {2};}
    prog_x_memory: cross prog, memory;
  endgroup

  covergroup background_cg;
    background: coverpoint background_value {
      bins solid = {BgSolid};
      bins checkerboard = {BgChecker};
      bins row_stripe = {BgRow};
      bins column_stripe = {BgColumn};
    }
  endgroup

  covergroup status_cg;
    status: coverpoint status_value {
      bins not_tested = {StatusNotTested};
      bins passed = {StatusPassed};
      bins repaired = {StatusRepaired};
      bins not_loaded = {StatusNotLoaded};
      bins unrepairable = {StatusUnrepairable};
      bins failed_repair = {StatusFailedRepair};
      bins aborted = {StatusAborted};
    }
  endgroup

  covergroup error_cg;
    error: coverpoint error_case {
      bins config_error = {ErrConfig};
      bins start_busy = {ErrStartBusy};
      bins ack_rise_timeout = {ErrAckRiseTimeout};
      bins ack_drop = {ErrAckDrop};
      bins ack_fall_timeout = {ErrAckFallTimeout};
    }
  endgroup

  covergroup early_stop_cg;
    taken: coverpoint stop_value {bins pass_cut = {1'b1};}
  endgroup

  covergroup order_cg;
    chosen: coverpoint order_value {
      bins rrcc = {0};
      bins rcrc = {1};
      bins rccr = {2};
      bins crrc = {3};
      bins crcr = {4};
      bins ccrr = {5};
    }
  endgroup

  covergroup meet_cg;
    meet: coverpoint meet_case {
      bins start_pair_seen = {MeetStartPairSeen};
      bins start_pair_due = {MeetStartPairDue};
      bins start_abort_idle = {MeetStartAbortIdle};
      bins abort_ack_drop = {MeetAbortAckDrop};
      bins abort_at_verdict = {MeetAbortAtVerdict};
      bins reset_cuts_commit = {MeetResetCutsCommit};
      bins reset_after_commit = {MeetResetAfterCommit};
      bins func_busy_rise = {MeetFuncBusyRise};
      bins func_busy_fall = {MeetFuncBusyFall};
      bins start_at_done = {MeetStartAtDone};
      bins keyon_config_write = {MeetKeyonConfigWrite};
      bins keyon_repair_write = {MeetKeyonRepairWrite};
      bins func_repair_write = {MeetFuncRepairWrite};
    }
  endgroup

  covergroup reset_cg;
    alone: coverpoint reset_case {bins rst_in_run = {ResetRstInRun}; bins por = {ResetPor};}
  endgroup

  program_cg    program_cov = new;
  background_cg background_cov = new;
  status_cg     status_cov = new;
  error_cg      error_cov = new;
  early_stop_cg early_stop_cov = new;
  order_cg      order_cov = new;
  meet_cg       meet_cov = new;
  reset_cg      reset_cov = new;

  function automatic void error_seen(input error_case_e value);
    error_case = value;
    error_cov.sample();
  endfunction

  function automatic void meet_seen(input meet_case_e value);
    meet_case = value;
    meet_cov.sample();
  endfunction

  function automatic void reset_seen(input reset_case_e value);
    reset_case = value;
    reset_cov.sample();
  endfunction

  // Program and memory of every raw test whose verdict is taken
  always @(posedge clk_i) begin
    if (bist_rst_ni && result_verdict_we_i) begin
      program_value = run_cfg_i.prog;
      memory_value  = result_mem_i;
      program_cov.sample();
    end
  end

  // Background of every new stretch of slots on the op bus
  logic slot_seen_q = 1'b0;
  kl_mbist_bg_e slot_bg_q = BgSolid;

  always @(posedge clk_i) begin
    if (bist_rst_ni && op_i.valid && (!slot_seen_q || op_i.tag.bg != slot_bg_q)) begin
      background_value = op_i.tag.bg;
      background_cov.sample();
    end
    slot_seen_q <= bist_rst_ni && op_i.valid;
    slot_bg_q   <= op_i.tag.bg;
  end

  // Status of every memory at the end of a run
  always @(posedge clk_i) begin
    if (bist_rst_ni && done_event_i) begin
      for (int m = 0; m < RefNumMems; m++) begin
        status_value = results_i[m].status;
        status_cov.sample();
      end
    end
  end

  // ERROR bits as they are set
  always @(posedge clk_i) begin
    if (bist_rst_ni) begin
      if (config_error_i) error_seen(ErrConfig);
      if (run_errors_i.start_busy) error_seen(ErrStartBusy);
      if (run_errors_i.ack_rise_timeout) error_seen(ErrAckRiseTimeout);
      if (run_errors_i.ack_drop) error_seen(ErrAckDrop);
      if (run_errors_i.ack_fall_timeout) error_seen(ErrAckFallTimeout);
    end
  end

  // Early stop that takes the place of a slot
  always @(posedge clk_i) begin
    if (bist_rst_ni && early_stop_i && op_i.valid) begin
      stop_value = 1'b1;
      early_stop_cov.sample();
    end
  end

  // Chosen sub-analyzer of every repairable verdict that is taken
  always @(posedge clk_i) begin
    if (bist_rst_ni && result_verdict_we_i && result_i.verdict == VerdictRepairable) begin
      order_value = chosen_i;
      order_cov.sample();
    end
  end

  // start_i as seen at the last three rising edges
  logic start_seen_q = 1'b0;
  logic start_seen_1_q = 1'b0;
  logic start_seen_2_q = 1'b0;

  always @(negedge clk_i) begin
    start_seen_q   <= start_i;
    start_seen_1_q <= start_seen_q;
    start_seen_2_q <= start_seen_1_q;
  end

  // Requests that meet at one edge
  // A START whose setup phase ends at the edge that sees start_i rise, and
  // one that ends at the edge at which the start_i run would start, both count
  // as a START and start_i at the same edge.
  always @(posedge clk_i) begin
    logic key_start;
    key_start = run_start_i && !apb_start_i;
    if (bist_rst_ni) begin
      if (apb_start_i && start_seen_q && !start_seen_1_q) meet_seen(MeetStartPairSeen);
      if (apb_start_i && start_seen_1_q && !start_seen_2_q) meet_seen(MeetStartPairDue);
      if (apb_start_i && ctrl_write_i && ctrl_data_i[CtrlStart] && ctrl_data_i[CtrlAbort]) begin
        meet_seen(MeetStartAbortIdle);
      end
      if (apb_abort_i && run_errors_i.ack_drop) meet_seen(MeetAbortAckDrop);
      if (run_step_i == StepAnalysis && (apb_abort_i || run_errors_i.ack_drop)) begin
        meet_seen(MeetAbortAtVerdict);
      end
      if (done_event_i && start_seen_q && !start_seen_1_q) meet_seen(MeetStartAtDone);
      if (key_start && write_en_i && config_write_i) meet_seen(MeetKeyonConfigWrite);
      if (key_start && write_en_i && repair_write_i) meet_seen(MeetKeyonRepairWrite);
    end
  end

  // Track the repair loads and the busy flags at the falling edge
  // Every value read here belongs to the cycle that the edge splits, and a
  // reset pin that falls later in the cycle still finds it.
  logic             [RefNumMems-1:0] sel_before_q = '0;
  logic             [RefNumMems-1:0] taken_before_q = '0;
  kl_mbist_repair_t [RefNumMems-1:0] repair_before_q = '0;
  logic                              load_pending_q = 1'b0;
  int unsigned                       commit_age_q = AgeLimit;
  logic                              run_busy_q = 1'b0;

  always @(negedge clk_i) begin
    logic [RefNumMems-1:0] sel;
    logic [RefNumMems-1:0] taken;
    sel   = bist_sel_i[RefNumMems-1:0];
    taken = ce_i & ~busy_i;

    // Functional accesses at the edges of the BIST ownership
    for (int m = 0; m < RefNumMems; m++) begin
      if (por_ni && ce_i[m] && sel[m] && !sel_before_q[m]) meet_seen(MeetFuncBusyRise);
      if (por_ni && ce_i[m] && !sel[m] && sel_before_q[m]) meet_seen(MeetFuncBusyFall);
      if (!busy_i[m] && repair_i[m] != repair_before_q[m] && (taken[m] || taken_before_q[m])) begin
        meet_seen(MeetFuncRepairWrite);
      end
    end
    sel_before_q    <= sel;
    taken_before_q  <= taken;
    repair_before_q <= repair_i[RefNumMems-1:0];

    // Loads between the staging and the repair register change
    if (!rst_ni || !por_ni) begin
      load_pending_q <= 1'b0;
    end else if (stage_we_i != '0) begin
      load_pending_q <= 1'b1;
    end
    if (commit_i != '0) begin
      load_pending_q <= 1'b0;
      commit_age_q   <= 0;
    end else if (commit_age_q < AgeLimit) begin
      commit_age_q <= commit_age_q + 1;
    end
    run_busy_q <= run_busy_i;
  end

  // Each reset pin alone
  always @(negedge rst_ni) begin
    if (por_ni) begin
      if (run_busy_q) reset_seen(ResetRstInRun);
      if (load_pending_q || stage_we_i != '0 || commit_age_q == 0) begin
        meet_seen(MeetResetCutsCommit);
      end else if (commit_age_q <= CommitToRepair) begin
        meet_seen(MeetResetAfterCommit);
      end
    end
  end

  always @(negedge por_ni) begin
    if (rst_ni) reset_seen(ResetPor);
  end

endmodule

// Watch the reference configuration from inside
bind kl_mbist_top kl_mbist_cover u_cover (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .por_ni             (por_ni),
    .bist_rst_ni        (bist_rst_n),
    .start_i            (start_i),
    .ce_i               ({mem2_ce_i, mem1_ce_i, mem0_ce_i}),
    .busy_i             ({mem2_busy_o, mem1_busy_o, mem0_busy_o}),
    .run_cfg_i          (run_cfg),
    .run_busy_i         (run_busy),
    .run_step_i         (run_step),
    .run_start_i        (run_start),
    .done_event_i       (done_event),
    .apb_start_i        (apb_start),
    .apb_abort_i        (apb_abort),
    .run_errors_i       (run_errors),
    .result_mem_i       (result_mem),
    .result_i           (result),
    .result_verdict_we_i(result_verdict_we),
    .op_i               (op),
    .early_stop_i       (early_stop),
    .bist_sel_i         (bist_sel),
    .stage_we_i         (stage_we),
    .commit_i           (commit),
    .repair_i           (repair),
    .results_i          (u_regs.result_q),
    .config_error_i     (u_regs.config_error),
    .ctrl_write_i       (u_regs.ctrl_write),
    .ctrl_data_i        (u_regs.pwdata_q[1:0]),
    .write_en_i         (u_regs.write_en),
    .config_write_i     (u_regs.named_config | u_regs.in_prog),
    .repair_write_i     (u_regs.window_repair),
    .chosen_i           (u_bira.chosen)
);
