// Controller handshake and abort proof

module kl_fv_mbist_ctrl
  import kl_mbist_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    start_i,
    input logic                    mem_ack_i,
    input kl_mbist_cfg_t           cfg_i,
    input logic                    apb_start_i,
    input logic                    apb_abort_i,
    input logic                    analysis_valid_i,
    input kl_mbist_verdict_e       verdict_i,
    input kl_mbist_repair_t        solution_i,
    input logic              [1:0] rows_used_i,
    input logic              [1:0] ios_used_i,
    input logic                    pass_fail_i
);

  // Two memories of four words
  localparam int unsigned NumMems = 2;
  localparam kl_mbist_geom_t [MaxMems-1:0] Geometry = '{
      0: '{
          last_addr: AddrWidth'(3),
          last_col: ColWidth'(7),
          spare_rows: 2'd2,
          spare_ios: 2'd2
      },
      1: '{
          last_addr: AddrWidth'(3),
          last_col: ColWidth'(8),
          spare_rows: 2'd1,
          spare_ios: 2'd1
      },
      default: '0
  };
  localparam logic [MaxMems-1:0] Present = MaxMems'((1 << NumMems) - 1);

  // Edges from an abort to the fall of mem_req_o
  localparam int unsigned AbortEdges = 5;
  localparam int unsigned CountWidth = TimeoutWidth + 2;

  typedef logic [CountWidth-1:0] count_t;

  logic init_q = 1'b1;
  kl_mbist_cfg_t cfg_q;

  logic mem_req;
  logic done;
  logic busy;
  logic run_start;
  logic status_we;
  logic pass_start;
  logic [MaxMems-1:0] bist_sel;
  logic [MaxMems-1:0] commit;

  // Start in reset and hold the configuration through a run
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    cfg_q  <= cfg_i;
  end

  kl_mbist_ctrl #(
      .NumMems (NumMems),
      .Geometry(Geometry)
  ) dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .start_i            (start_i),
      .mem_ack_i          (mem_ack_i),
      .mem_req_o          (mem_req),
      .done_o             (done),
      .pass_o             (),
      .cfg_i              (cfg_i),
      .apb_start_i        (apb_start_i),
      .apb_abort_i        (apb_abort_i),
      .repair_req_i       (1'b0),
      .repair_mem_i       ('0),
      .repair_data_i      ('0),
      .repair_done_o      (),
      .busy_o             (busy),
      .mem_o              (),
      .step_o             (),
      .run_start_o        (run_start),
      .done_event_o       (),
      .errors_o           (),
      .result_mem_o       (),
      .result_o           (),
      .result_verdict_we_o(),
      .result_status_we_o (status_we),
      .run_cfg_o          (),
      .pass_start_o       (pass_start),
      .pass_mem_o         (),
      .pass_repaired_o    (),
      .pass_geom_o        (),
      .march_abort_o      (),
      .analysis_valid_i   (analysis_valid_i),
      .verdict_i          (verdict_i),
      .solution_i         (solution_i),
      .rows_used_i        (rows_used_i),
      .ios_used_i         (ios_used_i),
      .pass_fail_i        (pass_fail_i),
      .bist_sel_o         (bist_sel),
      .stage_we_o         (),
      .stage_data_o       (),
      .commit_o           (commit)
  );

  // Phases of the run, from the inputs as seen at the rising edges
  // The memories are taken at the first edge after R at which mem_ack_i is
  // seen high, within TIMEOUT edges unless the run was aborted.
  logic ack_seen;
  logic ack_seen_q;
  logic acquire_q;
  logic waiting_q;
  logic done_q;
  logic req_q;
  logic sel_q;
  logic risen_q;
  logic acquired_q;
  logic released;
  logic acquire;
  logic ack_drop;
  logic abort;
  logic aborted_q;
  logic pass_open_q;
  logic [TimeoutWidth-1:0] timeout_q;
  logic [MaxMems-1:0] selected_q;
  logic [SpareWidth-1:0] selected_count;
  logic [SpareWidth-1:0] finished_q;
  logic [1:0] commit_age_q;
  count_t abort_edges_q;
  count_t request_edges_q;
  count_t release_edges_q;
  logic [MaxMems-1:0] selection;

  assign ack_seen = dut.ack_q;
  assign released = risen_q && !mem_req;
  assign acquire = mem_req && ack_seen && !acquired_q &&
      (!req_q || request_edges_q < count_t'(timeout_q) || aborted_q);
  assign ack_drop = acquired_q && mem_req && !ack_seen;
  assign abort = busy && !released && !aborted_q && (apb_abort_i || ack_drop);
  assign selection = (apb_start_i ? cfg_i.mem_select : KeyOnCfg.mem_select) & Present;
  assign selected_count = SpareWidth'(selected_q[0]) + SpareWidth'(selected_q[1]);

  // Keep to the register and analysis protocols
  // A START comes only while idle with a legal configuration, which holds
  // through the run. The analysis of a pass comes only while the pass is
  // open, and that of a stopped pass by the fifth edge after the abort.
  always_comb begin
    if (init_q) assume (!rst_ni);
    if (apb_start_i) assume (!busy && cfg_i.timeout != '0 && (cfg_i.mem_select & Present) != '0);
    if (busy && !init_q) assume (cfg_i == cfg_q);
    if (analysis_valid_i) assume (pass_open_q);
    if (pass_open_q && aborted_q && abort_edges_q == count_t'(AbortEdges)) begin
      assume (analysis_valid_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_seen_q      <= 1'b0;
      acquire_q       <= 1'b0;
      waiting_q       <= 1'b0;
      done_q          <= 1'b0;
      req_q           <= 1'b0;
      sel_q           <= 1'b0;
      risen_q         <= 1'b0;
      acquired_q      <= 1'b0;
      aborted_q       <= 1'b0;
      pass_open_q     <= 1'b0;
      timeout_q       <= '0;
      selected_q      <= '0;
      finished_q      <= '0;
      commit_age_q    <= '0;
      abort_edges_q   <= '0;
      request_edges_q <= '0;
      release_edges_q <= '0;
    end else begin
      ack_seen_q   <= ack_seen;
      acquire_q    <= acquire;
      waiting_q    <= released && !done && busy && !ack_seen;
      done_q       <= done;
      req_q        <= mem_req;
      sel_q        <= bist_sel != '0;
      commit_age_q <= {commit_age_q[0], commit != '0};
      if (pass_start) pass_open_q <= 1'b1;
      else if (analysis_valid_i) pass_open_q <= 1'b0;
      if (run_start) begin
        risen_q       <= 1'b0;
        acquired_q    <= 1'b0;
        aborted_q     <= 1'b0;
        timeout_q     <= apb_start_i ? cfg_i.timeout : KeyOnCfg.timeout;
        selected_q    <= selection;
        finished_q    <= '0;
        abort_edges_q <= '0;
      end else begin
        if (mem_req && !req_q) risen_q <= 1'b1;
        if (acquire) acquired_q <= 1'b1;
        if (abort) aborted_q <= 1'b1;
        if (status_we) finished_q <= finished_q + 1'b1;
        if (abort) abort_edges_q <= '0;
        else if (aborted_q && abort_edges_q != '1) abort_edges_q <= abort_edges_q + 1'b1;
      end
      if (mem_req && !req_q) request_edges_q <= count_t'(1);
      else if (request_edges_q != '1) request_edges_q <= request_edges_q + 1'b1;
      if (!mem_req && req_q) release_edges_q <= count_t'(1);
      else if (release_edges_q != '1) release_edges_q <= release_edges_q + 1'b1;
    end
  end

  // Raise mem_req_o once per run, only while mem_ack_i is seen low
  ReqRiseAckLow_A :
  assert property (@(posedge clk_i) !rst_ni || !(mem_req && !req_q) || !ack_seen_q);

  ReqOncePerRun_A :
  assert property (@(posedge clk_i) !rst_ni || !(mem_req && !req_q) || (!risen_q && busy));

  // Hold mem_req_o until the release: an abort, the acknowledge timeout, or
  // the end of every selected memory with its repair loaded
  ReqHeldUntilRelease_A :
  assert property (@(posedge clk_i)
      !rst_ni || !(req_q && !mem_req) ||
      (aborted_q && abort_edges_q == count_t'(AbortEdges)) ||
      (!acquired_q && request_edges_q == count_t'(timeout_q) + count_t'(1)) ||
      (finished_q == selected_count && !pass_open_q && commit_age_q == '0 && commit == '0));

  // Raise done_o at the first edge after the release at which mem_ack_i is
  // seen low, or at the fall timeout
  DoneAtAckLow_A :
  assert property (@(posedge clk_i) !rst_ni || !waiting_q || done);

  DoneAfterRelease_A :
  assert property (@(posedge clk_i)
      !rst_ni || !(done && !done_q) || !risen_q ||
      (released && (!ack_seen_q || release_edges_q == count_t'(timeout_q) + count_t'(1))));

  FallTimeout_A :
  assert property (@(posedge clk_i)
      !rst_ni || !(released && busy && !req_q) || release_edges_q <= count_t'(timeout_q));

  // Select the memories only from E to F
  SelAfterAcquire_A :
  assert property (@(posedge clk_i) !rst_ni || bist_sel == '0 || (acquired_q && mem_req));

  SelRiseAtAcquire_A :
  assert property (@(posedge clk_i) !rst_ni || !acquire_q || !mem_req || bist_sel == selected_q);

  SelFallWithReq_A :
  assert property (@(posedge clk_i) !rst_ni || !(sel_q && bist_sel == '0) || !mem_req);

  // Reach the release within 5 edges of an abort and done_o within 5 + TIMEOUT + 1
  AbortReleases_A :
  assert property (@(posedge clk_i)
      !rst_ni || !(aborted_q && abort_edges_q >= count_t'(AbortEdges)) || !mem_req);

  AbortDone_A :
  assert property (@(posedge clk_i)
      !rst_ni || !(aborted_q && abort_edges_q >= count_t'(AbortEdges) + count_t'(timeout_q) +
                   count_t'(1)) || done);

  AbortStopsPasses_A :
  assert property (@(posedge clk_i) !rst_ni || !(aborted_q && pass_start));

endmodule
