// Repair commit under a BIST reset proof

module kl_fv_mbist_commit
  import kl_mbist_pkg::*;
(
    input logic              clk_i,
    input logic              cut_i,
    input logic              hold_i,
    input logic              glitch_stage_i,
    input logic              glitch_commit_i,
    input kl_mbist_repair_t  glitch_data_i,
    input logic              start_i,
    input logic              mem_ack_i,
    input kl_mbist_cfg_t     cfg_i,
    input logic              apb_start_i,
    input logic              apb_abort_i,
    input logic              repair_req_i,
    input kl_mbist_repair_t  repair_data_i,
    input logic              analysis_valid_i,
    input kl_mbist_verdict_e verdict_i,
    input kl_mbist_repair_t  solution_i,
    input logic              pass_fail_i
);

  // One memory of four words and eight columns
  localparam int unsigned Words = 4;
  localparam int unsigned DataBits = 6;
  localparam int unsigned SpareRows = 2;
  localparam int unsigned SpareIos = 2;
  localparam int unsigned Columns = DataBits + SpareIos;
  localparam int unsigned NumMems = 1;
  localparam kl_mbist_geom_t [MaxMems-1:0] Geometry = '{
      0: '{
          last_addr: AddrWidth'(Words - 1),
          last_col: ColWidth'(Columns - 1),
          spare_rows: SpareWidth'(SpareRows),
          spare_ios: SpareWidth'(SpareIos)
      },
      default: '0
  };

  // Keep the entries that the memory has
  function automatic kl_mbist_repair_t present(input kl_mbist_repair_t value);
    kl_mbist_repair_t kept;
    kept = '0;
    for (int r = 0; r < int'(SpareRows); r++) kept.rows[r] = value.rows[r];
    for (int k = 0; k < int'(SpareIos); k++) kept.cols[k] = value.cols[k];
    return kept;
  endfunction

  // Repair after por_ni: no row, the spare IOs removed
  function automatic kl_mbist_repair_t reset_repair();
    kl_mbist_repair_t value;
    value = '0;
    for (int k = 0; k < int'(SpareIos); k++) value.cols[k] = ColWidth'(DataBits + k);
    return value;
  endfunction

  logic init_q = 1'b1;
  logic reset_q;
  logic rst_n;
  logic cut;
  kl_mbist_cfg_t cfg_q;

  // Model the BIST reset
  // The reset pin may fall anywhere inside a cycle of cut_i. The BIST flops
  // then fall to their reset values part way through the cycle, so the
  // functional side may take any mix at the next edge: a stage enable or
  // commit that was high may be seen low, and staged data may be any value.
  // The synchronized reset then holds for at least one more cycle, as
  // kl_rst_sync keeps it low for two edges after the pin rises. por_ni only
  // clears the first cycle.
  assign rst_n = !init_q && !reset_q;
  assign cut   = cut_i && rst_n;

  always_ff @(posedge clk_i) begin
    init_q  <= 1'b0;
    reset_q <= cut || (reset_q && hold_i);
    cfg_q   <= cfg_i;
  end

  logic busy;
  logic repair_done;
  logic pass_start;
  logic [MaxMems-1:0] bist_sel;
  logic [MaxMems-1:0] stage_we;
  logic [MaxMems-1:0] commit;
  kl_mbist_repair_t stage_data;
  logic stage_seen;
  logic commit_seen;
  kl_mbist_repair_t stage_data_seen;
  kl_mbist_repair_t repair;

  kl_mbist_ctrl #(
      .NumMems (NumMems),
      .Geometry(Geometry)
  ) u_ctrl (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .start_i            (start_i),
      .mem_ack_i          (mem_ack_i),
      .mem_req_o          (),
      .done_o             (),
      .pass_o             (),
      .cfg_i              (cfg_i),
      .apb_start_i        (apb_start_i),
      .apb_abort_i        (apb_abort_i),
      .repair_req_i       (repair_req_i),
      .repair_mem_i       ('0),
      .repair_data_i      (repair_data_i),
      .repair_done_o      (repair_done),
      .busy_o             (busy),
      .mem_o              (),
      .step_o             (),
      .run_start_o        (),
      .done_event_o       (),
      .errors_o           (),
      .result_mem_o       (),
      .result_o           (),
      .result_verdict_we_o(),
      .result_status_we_o (),
      .run_cfg_o          (),
      .pass_start_o       (pass_start),
      .pass_mem_o         (),
      .pass_repaired_o    (),
      .pass_geom_o        (),
      .march_abort_o      (),
      .analysis_valid_i   (analysis_valid_i),
      .verdict_i          (verdict_i),
      .solution_i         (solution_i),
      .rows_used_i        (2'd0),
      .ios_used_i         (2'd0),
      .pass_fail_i        (pass_fail_i),
      .bist_sel_o         (bist_sel),
      .stage_we_o         (stage_we),
      .stage_data_o       (stage_data),
      .commit_o           (commit)
  );

  // Pass the staging and the commit to the collar, mixed in a cut cycle
  assign stage_seen = stage_we[0] && (!cut || glitch_stage_i);
  assign commit_seen = commit[0] && (!cut || glitch_commit_i);
  assign stage_data_seen = cut ? glitch_data_i : stage_data;

  kl_mbist_collar #(
      .MemIndex (0),
      .Words    (Words),
      .DataBits (DataBits),
      .SpareRows(SpareRows),
      .SpareIos (SpareIos)
  ) u_collar (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .por_ni      (!init_q),
      .test_en_i   (1'b0),
      .op_i        ('0),
      .record_o    (),
      .bist_sel_i  (bist_sel[0]),
      .stage_we_i  (stage_seen),
      .stage_data_i(stage_data_seen),
      .commit_i    (commit_seen),
      .repair_o    (repair),
      .func_ce_i   (1'b0),
      .func_we_i   (1'b0),
      .func_addr_i ('0),
      .func_wdata_i('0),
      .func_rdata_o(),
      .busy_o      ()
  );

  // Keep to the register and analysis protocols
  // A START or a repair write comes only while idle, one repair write at a
  // time, and the analysis of a pass only while the pass is open. The
  // analysis comes at the earliest five edges after the pass start, after
  // slot 0, the marker and its record, and before the run ends.
  localparam int unsigned AnalysisEdges = 5;

  logic pass_open_q;
  logic [2:0] pass_age_q;
  logic writing_q;

  always_comb begin
    if (apb_start_i) assume (!busy && cfg_i.timeout != '0 && cfg_i.mem_select[0]);
    if (busy && rst_n) assume (cfg_i == cfg_q);
    if (repair_req_i) assume (!busy && !writing_q && rst_n);
    if (analysis_valid_i) assume (pass_open_q && pass_age_q >= 3'(AnalysisEdges));
    if (pass_open_q) assume (busy);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      pass_open_q <= 1'b0;
      pass_age_q  <= '0;
      writing_q   <= 1'b0;
    end else begin
      if (pass_start) pass_open_q <= 1'b1;
      else if (analysis_valid_i) pass_open_q <= 1'b0;
      if (pass_start) pass_age_q <= 3'd1;
      else if (pass_age_q != '1) pass_age_q <= pass_age_q + 1'b1;
      if (repair_req_i) writing_q <= 1'b1;
      else if (repair_done) writing_q <= 1'b0;
    end
  end

  // Note the value before each staging and the value staged
  // A staging cut by the reset may leave any value in the stage, and no
  // commit may follow it.
  kl_mbist_repair_t old_q;
  kl_mbist_repair_t new_q;
  logic new_ok_q;

  always_ff @(posedge clk_i) begin
    if (init_q) begin
      old_q    <= reset_repair();
      new_q    <= reset_repair();
      new_ok_q <= 1'b0;
    end else if (stage_we[0]) begin
      old_q    <= repair;
      new_q    <= present(stage_data);
      new_ok_q <= !cut;
    end
  end

  // Hold the old or the new value in every cycle
  RepairOldOrNew_A :
  assert property (@(posedge clk_i) init_q || repair == old_q || (new_ok_q && repair == new_q));

endmodule
