// Memory BIST redundancy analysis

`include "kl_assert.svh"

module kl_mbist_bira
  import kl_mbist_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   run_start_i,
    input  logic              [FailCountWidth-1:0] fail_index_i,
    input  logic                                   early_stop_en_i,
    input  logic                                   pass_start_i,
    input  logic                                   pass_repaired_i,
    // The analysis needs no word count.
    /* verilator lint_off UNUSEDSIGNAL */
    input  kl_mbist_geom_t                         geom_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  kl_mbist_fail_t                         record_i,
    output logic                                   stop_o,
    output logic                                   valid_o,
    output kl_mbist_verdict_e                      verdict_o,
    output kl_mbist_repair_t                       solution_o,
    output logic              [    SpareWidth-1:0] rows_used_o,
    output logic              [    SpareWidth-1:0] ios_used_o,
    output logic                                   pass_fail_o,
    output logic              [FailCountWidth-1:0] fail_count_o,
    output logic                                   capture_valid_o,
    output kl_mbist_fail_t                         capture_o
);

  localparam int unsigned NumSubs = 6;
  localparam int unsigned SubIdxWidth = 3;
  localparam int unsigned UsedWidth = 3;
  localparam int unsigned NumDecisions = 4;

  // Decision orders, bit k set when decision k is a column decision
  localparam logic [NumDecisions-1:0] OrderRrcc = 4'b1100;
  localparam logic [NumDecisions-1:0] OrderRcrc = 4'b1010;
  localparam logic [NumDecisions-1:0] OrderRccr = 4'b0110;
  localparam logic [NumDecisions-1:0] OrderCrrc = 4'b1001;
  localparam logic [NumDecisions-1:0] OrderCrcr = 4'b0101;
  localparam logic [NumDecisions-1:0] OrderCcrr = 4'b0011;
  localparam logic [NumSubs-1:0][NumDecisions-1:0] Orders = {
    OrderCcrr, OrderCrcr, OrderCrrc, OrderRccr, OrderRcrc, OrderRrcc
  };

  typedef logic [MaxSpareRows-1:0][AddrWidth-1:0] row_list_t;
  typedef logic [MaxSpareIos-1:0][ColWidth-1:0] col_list_t;

  // Pass state
  logic                                                   raw_q;
  logic              [    SpareWidth-1:0]                 spare_rows_q;
  logic              [    SpareWidth-1:0]                 spare_ios_q;
  logic              [      ColWidth-1:0]                 last_col_q;
  logic                                                   pass_fail_q;
  logic                                                   take;

  // Sub-analyzers
  logic              [       NumSubs-1:0]                 sub_alive;
  row_list_t         [       NumSubs-1:0]                 sub_rows;
  logic              [       NumSubs-1:0][SpareWidth-1:0] sub_row_count;
  col_list_t         [       NumSubs-1:0]                 sub_cols;
  logic              [       NumSubs-1:0][SpareWidth-1:0] sub_col_count;
  logic              [       NumSubs-1:0][ UsedWidth-1:0] sub_used;

  // End of the pass
  logic                                                   marker;
  logic                                                   any_alive;
  logic              [   SubIdxWidth-1:0]                 chosen;
  logic              [     UsedWidth-1:0]                 chosen_used;
  row_list_t                                              chosen_rows;
  logic              [    SpareWidth-1:0]                 chosen_row_count;
  col_list_t                                              chosen_cols;
  logic              [    SpareWidth-1:0]                 chosen_col_count;
  logic              [      ColWidth-1:0]                 below_last_col;
  col_list_t                                              filled_cols;
  kl_mbist_verdict_e                                      verdict;
  kl_mbist_repair_t                                       solution;

  // Results
  logic                                                   valid_q;
  kl_mbist_verdict_e                                      verdict_q;
  kl_mbist_repair_t                                       solution_q;
  logic              [    SpareWidth-1:0]                 rows_used_q;
  logic              [    SpareWidth-1:0]                 ios_used_q;
  logic                                                   pass_fail_out_q;

  // Fail count and capture
  logic                                                   counted;
  logic              [FailCountWidth-1:0]                 fail_count_q;
  logic              [FailCountWidth-1:0]                 fail_count_next;
  logic                                                   count_full;
  logic                                                   capture_hit;
  logic                                                   capture_valid_q;
  kl_mbist_fail_t                                         capture_q;

  // Latch the pass geometry and mode
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_q <= 1'b1;
      spare_rows_q <= '0;
      spare_ios_q <= '0;
      last_col_q <= '0;
    end else if (pass_start_i) begin
      raw_q <= !pass_repaired_i;
      spare_rows_q <= geom_i.spare_rows;
      spare_ios_q <= geom_i.spare_ios;
      last_col_q <= geom_i.last_col;
    end
  end

  // Stop a raw pass once every sub-analyzer has failed
  assign any_alive = |sub_alive;
  assign stop_o = early_stop_en_i && raw_q && !any_alive;
  assign counted = record_i.valid && !stop_o;
  assign take = record_i.valid && raw_q;

  // Run the sub-analyzers
  for (genvar i = 0; i < NumSubs; i++) begin : gen_sub
    kl_mbist_bira_sub #(
        .Order(Orders[i])
    ) u_sub (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (pass_start_i),
        .take_i      (take),
        .record_i    (record_i),
        .spare_rows_i(spare_rows_q),
        .spare_ios_i (spare_ios_q),
        .alive_o     (sub_alive[i]),
        .rows_o      (sub_rows[i]),
        .row_count_o (sub_row_count[i]),
        .cols_o      (sub_cols[i]),
        .col_count_o (sub_col_count[i])
    );

    assign sub_used[i] = UsedWidth'(sub_row_count[i]) + UsedWidth'(sub_col_count[i]);
  end

  // Flag any fail of the pass
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_fail_q <= 1'b0;
    end else if (pass_start_i) begin
      pass_fail_q <= 1'b0;
    end else if (record_i.valid) begin
      pass_fail_q <= 1'b1;
    end
  end

  // Choose the alive sub-analyzer with the fewest spares
  always_comb begin
    chosen = '0;
    chosen_used = '1;
    for (int i = 0; i < NumSubs; i++) begin
      if (sub_alive[i] && (sub_used[i] < chosen_used)) begin
        chosen = SubIdxWidth'(i);
        chosen_used = sub_used[i];
      end
    end
  end

  assign chosen_rows = sub_rows[chosen];
  assign chosen_row_count = sub_row_count[chosen];
  assign chosen_cols = sub_cols[chosen];
  assign chosen_col_count = sub_col_count[chosen];

  // Fill the columns with the highest free ones, in ascending order
  assign below_last_col = last_col_q - 1'b1;

  always_comb begin
    filled_cols = '0;
    unique case (spare_ios_q)
      2'd1: begin
        filled_cols[0] = (chosen_col_count != '0) ? chosen_cols[0] : last_col_q;
      end
      2'd2: begin
        unique case (chosen_col_count)
          2'd0: begin
            filled_cols[0] = below_last_col;
            filled_cols[1] = last_col_q;
          end
          2'd1: begin
            filled_cols[0] = (chosen_cols[0] == last_col_q) ? below_last_col : chosen_cols[0];
            filled_cols[1] = last_col_q;
          end
          default: begin
            if (chosen_cols[0] < chosen_cols[1]) begin
              filled_cols = chosen_cols;
            end else begin
              filled_cols[0] = chosen_cols[1];
              filled_cols[1] = chosen_cols[0];
            end
          end
        endcase
      end
      default: begin
        filled_cols = '0;
      end
    endcase
  end

  // Form the verdict and the solution
  always_comb begin
    solution = '0;
    if (!raw_q) begin
      verdict = VerdictNone;
    end else if (!pass_fail_q) begin
      verdict = VerdictNoFail;
    end else if (any_alive) begin
      verdict = VerdictRepairable;
      for (int r = 0; r < MaxSpareRows; r++) begin
        solution.rows[r].valid = (chosen_row_count > SpareWidth'(r));
        solution.rows[r].addr  = solution.rows[r].valid ? chosen_rows[r] : '0;
      end
      solution.cols = filled_cols;
    end else begin
      verdict = VerdictUnrepairable;
    end
  end

  // Register the results at the pass-end marker
  assign marker = record_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      verdict_q <= VerdictNone;
      solution_q <= '0;
      rows_used_q <= '0;
      ios_used_q <= '0;
      pass_fail_out_q <= 1'b0;
    end else begin
      valid_q <= marker && !pass_start_i;
      if (pass_start_i) begin
        verdict_q <= VerdictNone;
        solution_q <= '0;
        rows_used_q <= '0;
        ios_used_q <= '0;
        pass_fail_out_q <= 1'b0;
      end else if (marker) begin
        verdict_q <= verdict;
        solution_q <= solution;
        rows_used_q <= (verdict == VerdictRepairable) ? chosen_row_count : '0;
        ios_used_q <= (verdict == VerdictRepairable) ? chosen_col_count : '0;
        pass_fail_out_q <= pass_fail_q;
      end
    end
  end

  // Count and capture the fail records of the run
  assign count_full = (fail_count_q == '1);
  assign fail_count_next = fail_count_q + 1'b1;
  assign capture_hit = counted && !count_full && (fail_count_next == fail_index_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_count_q <= '0;
      capture_valid_q <= 1'b0;
      capture_q <= '0;
    end else if (run_start_i) begin
      fail_count_q <= '0;
      capture_valid_q <= 1'b0;
      capture_q <= '0;
    end else begin
      if (counted && !count_full) begin
        fail_count_q <= fail_count_next;
      end
      if (capture_hit) begin
        capture_valid_q <= 1'b1;
        capture_q <= record_i;
      end
    end
  end

  // Drive the outputs
  assign valid_o = valid_q;
  assign verdict_o = verdict_q;
  assign solution_o = solution_q;
  assign rows_used_o = rows_used_q;
  assign ios_used_o = ios_used_q;
  assign pass_fail_o = pass_fail_out_q;
  assign fail_count_o = fail_count_q;
  assign capture_valid_o = capture_valid_q;
  assign capture_o = capture_q;

  // The assertions are disabled by the reset that also clears the flops.
  /* verilator lint_off SYNCASYNCNET */

  // Record stream
  `KL_ASSERT(RecordOrMarker_A, !(record_i.valid && record_i.last), clk_i, rst_ni)

  // Results
  `KL_ASSERT(ValidAfterMarker_A, valid_o |-> $past(record_i.last), clk_i, rst_ni)
  `KL_ASSERT(SolutionRepairable_A, verdict_o != VerdictRepairable |-> solution_o == '0, clk_i,
             rst_ni)

  // Fail count
  `KL_ASSERT(CountStep_A, !$past(run_start_i) |-> fail_count_q - $past(fail_count_q) <= 1, clk_i,
             rst_ni)
  `KL_ASSERT(CaptureHolds_A, capture_valid_q && !run_start_i |=> capture_valid_q, clk_i, rst_ni)

  `KL_COVER(EarlyStop_C, stop_o && record_i.valid, clk_i, rst_ni)
  `KL_COVER(CountFull_C, count_full && record_i.valid, clk_i, rst_ni)
  `KL_COVER(CaptureHit_C, capture_hit, clk_i, rst_ni)
  `KL_COVER(Repairable_C, marker && verdict == VerdictRepairable, clk_i, rst_ni)

  /* verilator lint_on SYNCASYNCNET */

endmodule
