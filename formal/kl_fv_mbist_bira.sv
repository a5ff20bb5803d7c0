// Redundancy analysis proof

module kl_fv_mbist_bira
  import kl_mbist_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Free sub-analyzer stimulus
    input logic                            sub_clear_i,
    input logic                            sub_take_i,
    input kl_mbist_fail_t                  sub_record_i,
    input logic           [SpareWidth-1:0] sub_rows_i,
    input logic           [SpareWidth-1:0] sub_ios_i,

    // Analysis stimulus
    input logic                                run_start_i,
    input logic           [FailCountWidth-1:0] fail_index_i,
    input logic                                early_stop_en_i,
    input logic                                pass_start_i,
    input logic                                pass_repaired_i,
    input kl_mbist_geom_t                      geom_i,
    input kl_mbist_fail_t                      record_i
);

  localparam int unsigned NumSubs = 6;
  localparam int unsigned NumDecisions = 4;
  localparam logic [NumSubs-1:0][NumDecisions-1:0] Orders = {
    4'b0011, 4'b0101, 4'b1001, 4'b0110, 4'b1010, 4'b1100
  };

  typedef logic [MaxSpareRows-1:0][AddrWidth-1:0] row_list_t;
  typedef logic [MaxSpareIos-1:0][ColWidth-1:0] col_list_t;

  // Test whether held rows and columns cover a record
  function automatic logic covers(input kl_mbist_fail_t record, input row_list_t rows,
                                  input logic [SpareWidth-1:0] row_count, input col_list_t cols,
                                  input logic [SpareWidth-1:0] col_count);
    logic row_hit;
    logic col0_hit;
    logic col1_hit;
    row_hit  = 1'b0;
    col0_hit = 1'b0;
    col1_hit = 1'b0;
    for (int k = 0; k < MaxSpareRows; k++) begin
      if (k < int'(row_count) && rows[k] == record.addr) row_hit = 1'b1;
    end
    for (int k = 0; k < MaxSpareIos; k++) begin
      if (k < int'(col_count) && cols[k] == record.col0) col0_hit = 1'b1;
      if (k < int'(col_count) && cols[k] == record.col1) col1_hit = 1'b1;
    end
    return row_hit || (record.count != 2'd3 && col0_hit && col1_hit);
  endfunction

  // Test whether a solution repairs a record
  function automatic logic repairs(input kl_mbist_fail_t record, input kl_mbist_repair_t solution,
                                   input logic [SpareWidth-1:0] spare_ios);
    logic row_hit;
    logic col0_hit;
    logic col1_hit;
    row_hit  = 1'b0;
    col0_hit = 1'b0;
    col1_hit = 1'b0;
    for (int k = 0; k < MaxSpareRows; k++) begin
      if (solution.rows[k].valid && solution.rows[k].addr == record.addr) row_hit = 1'b1;
    end
    for (int k = 0; k < MaxSpareIos; k++) begin
      if (k < int'(spare_ios) && solution.cols[k] == record.col0) col0_hit = 1'b1;
      if (k < int'(spare_ios) && solution.cols[k] == record.col1) col1_hit = 1'b1;
    end
    return row_hit || (record.count != 2'd3 && col0_hit && col1_hit);
  endfunction

  // Compare the analyzed fields of two records
  function automatic logic same_record(input kl_mbist_fail_t left, input kl_mbist_fail_t right);
    return left.addr == right.addr && left.count == right.count && left.col0 == right.col0 &&
        left.col1 == right.col1;
  endfunction

  // Keep to the records that a collar can send
  function automatic logic legal_record(input kl_mbist_fail_t record,
                                        input logic [ColWidth-1:0] last_col);
    return record.count != 2'd0 && record.col1 <= last_col &&
        (record.count == 2'd1 ? record.col1 == record.col0 : record.col0 < record.col1);
  endfunction

  logic init_q = 1'b1;
  kl_mbist_fail_t watch;

  // Start in reset and hold a free watched record
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    watch  <= watch;
  end

  // Free sub-analyzers, one of every order
  logic [SpareWidth-1:0] sub_rows_q;
  logic [SpareWidth-1:0] sub_ios_q;
  logic sub_seen_q;
  logic [NumSubs-1:0] sub_alive;
  row_list_t [NumSubs-1:0] sub_rows;
  logic [NumSubs-1:0][SpareWidth-1:0] sub_row_count;
  col_list_t [NumSubs-1:0] sub_cols;
  logic [NumSubs-1:0][SpareWidth-1:0] sub_col_count;
  logic [NumSubs-1:0] sub_covered;
  logic [NumSubs-1:0] sub_covered_q;

  always_comb begin
    if (init_q) assume (!rst_ni);
    assume (sub_rows_i <= SpareWidth'(MaxSpareRows));
    assume (sub_ios_i <= SpareWidth'(MaxSpareIos));
  end

  // Take the spare counts with the clear, as kl_mbist_bira does
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sub_rows_q <= '0;
      sub_ios_q  <= '0;
      sub_seen_q <= 1'b0;
    end else if (sub_clear_i) begin
      sub_rows_q <= sub_rows_i;
      sub_ios_q  <= sub_ios_i;
      sub_seen_q <= 1'b0;
    end else if (sub_take_i && same_record(sub_record_i, watch)) begin
      sub_seen_q <= 1'b1;
    end
  end

  // Keep the spare counts in range
  SubSparesInRange_A :
  assert property (@(posedge clk_i)
      !rst_ni ||
      (sub_rows_q <= SpareWidth'(MaxSpareRows) && sub_ios_q <= SpareWidth'(MaxSpareIos)));

  for (genvar i = 0; i < NumSubs; i++) begin : gen_sub
    kl_mbist_bira_sub #(
        .Order(Orders[i])
    ) u_sub (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (sub_clear_i),
        .take_i      (sub_take_i),
        .record_i    (sub_record_i),
        .spare_rows_i(sub_rows_q),
        .spare_ios_i (sub_ios_q),
        .alive_o     (sub_alive[i]),
        .rows_o      (sub_rows[i]),
        .row_count_o (sub_row_count[i]),
        .cols_o      (sub_cols[i]),
        .col_count_o (sub_col_count[i])
    );

    assign sub_covered[i] = covers(
        watch, sub_rows[i], sub_row_count[i], sub_cols[i], sub_col_count[i]
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sub_covered_q[i] <= 1'b0;
      end else begin
        sub_covered_q[i] <= sub_covered[i] && !sub_clear_i;
      end
    end

    // Hold at most R rows and C columns
    SubRowLimit_A :
    assert property (@(posedge clk_i) !rst_ni || sub_row_count[i] <= sub_rows_q);

    SubColLimit_A :
    assert property (@(posedge clk_i) !rst_ni || sub_col_count[i] <= sub_ios_q);

    // Keep a covered record covered until the next clear
    SubCoveredStays_A :
    assert property (@(posedge clk_i) !rst_ni || !sub_covered_q[i] || sub_covered[i]);

    // Cover every record of the pass while alive
    SubAliveCoversSeen_A :
    assert property (@(posedge clk_i) !rst_ni || !(sub_seen_q && sub_alive[i]) || sub_covered[i]);
  end

  // Analysis of whole passes
  kl_mbist_geom_t geom_q;
  logic open_q;
  logic raw_q;
  logic seen_q;
  logic failed_q;
  logic stop;
  logic valid;
  kl_mbist_verdict_e verdict;
  kl_mbist_repair_t solution;
  logic [SpareWidth-1:0] rows_used;
  logic [SpareWidth-1:0] ios_used;
  logic [MaxSpareRows-1:0] row_valid;
  logic take;

  // Follow the pass protocol of the controller and the collars
  // Records and the pass-end marker arrive only in an open pass, and the
  // next pass starts after the marker.
  always_comb begin
    if (pass_start_i) assume (!open_q);
    if (record_i.valid || record_i.last) assume (open_q);
    assume (!(record_i.valid && record_i.last));
    assume (geom_i.spare_rows <= SpareWidth'(MaxSpareRows));
    assume (geom_i.spare_ios <= SpareWidth'(MaxSpareIos));
    assume (geom_i.last_col >= ColWidth'(MinColumns - 1));
    if (record_i.valid) assume (legal_record(record_i, geom_q.last_col));
  end

  assign take = record_i.valid && raw_q && !pass_start_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      geom_q   <= '0;
      open_q   <= 1'b0;
      raw_q    <= 1'b0;
      seen_q   <= 1'b0;
      failed_q <= 1'b0;
    end else if (pass_start_i) begin
      geom_q   <= geom_i;
      open_q   <= 1'b1;
      raw_q    <= !pass_repaired_i;
      seen_q   <= 1'b0;
      failed_q <= 1'b0;
    end else begin
      if (record_i.last) open_q <= 1'b0;
      if (take && same_record(record_i, watch)) seen_q <= 1'b1;
      if (record_i.valid) failed_q <= 1'b1;
    end
  end

  kl_mbist_bira dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .run_start_i    (run_start_i),
      .fail_index_i   (fail_index_i),
      .early_stop_en_i(early_stop_en_i),
      .pass_start_i   (pass_start_i),
      .pass_repaired_i(pass_repaired_i),
      .geom_i         (geom_i),
      .record_i       (record_i),
      .stop_o         (stop),
      .valid_o        (valid),
      .verdict_o      (verdict),
      .solution_o     (solution),
      .rows_used_o    (rows_used),
      .ios_used_o     (ios_used),
      .pass_fail_o    (),
      .fail_count_o   (),
      .capture_valid_o(),
      .capture_o      ()
  );

  for (genvar r = 0; r < MaxSpareRows; r++) begin : gen_row_valid
    assign row_valid[r] = solution.rows[r].valid;
  end

  // Latch the pass geometry and mode
  GeometryInRange_A :
  assert property (@(posedge clk_i)
      !rst_ni || !open_q || (geom_q.spare_rows <= SpareWidth'(MaxSpareRows) &&
                             geom_q.spare_ios <= SpareWidth'(MaxSpareIos) &&
                             geom_q.last_col >= ColWidth'(MinColumns - 1)));

  PassLatched_A :
  assert property (@(posedge clk_i)
      !rst_ni || !open_q || (dut.raw_q == raw_q && dut.spare_rows_q == geom_q.spare_rows &&
                             dut.spare_ios_q == geom_q.spare_ios &&
                             dut.last_col_q == geom_q.last_col && dut.pass_fail_q == failed_q));

  // Hold the sub-analyzer properties inside the analysis as well
  logic [NumSubs-1:0] covered;
  logic [NumSubs-1:0] covered_q;

  for (genvar i = 0; i < NumSubs; i++) begin : gen_inner
    assign covered[i] = covers(
        watch, dut.sub_rows[i], dut.sub_row_count[i], dut.sub_cols[i], dut.sub_col_count[i]
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        covered_q[i] <= 1'b0;
      end else begin
        covered_q[i] <= covered[i] && !pass_start_i;
      end
    end

    RowLimit_A :
    assert property (@(posedge clk_i) !rst_ni || dut.sub_row_count[i] <= dut.spare_rows_q);

    ColLimit_A :
    assert property (@(posedge clk_i) !rst_ni || dut.sub_col_count[i] <= dut.spare_ios_q);

    CoveredStays_A :
    assert property (@(posedge clk_i) !rst_ni || !covered_q[i] || covered[i]);

    AliveCoversSeen_A :
    assert property (@(posedge clk_i) !rst_ni || !(seen_q && dut.sub_alive[i]) || covered[i]);

    // Hold columns of the memory, each once
    ColumnsInRange_A :
    assert property (@(posedge clk_i)
        !rst_ni || !open_q ||
        ((dut.sub_col_count[i] == 2'd0 || dut.sub_cols[i][0] <= geom_q.last_col) &&
         (dut.sub_col_count[i] != 2'd2 ||
          (dut.sub_cols[i][1] <= geom_q.last_col && dut.sub_cols[i][1] != dut.sub_cols[i][0]))));

    // Fail only on a record
    AliveUntilFail_A :
    assert property (@(posedge clk_i) !rst_ni || dut.sub_alive[i] || dut.pass_fail_q);
  end

  // Give a verdict that matches the records of the pass
  VerdictNone_A :
  assert property (@(posedge clk_i) !rst_ni || !(valid && !raw_q) || verdict == VerdictNone);

  VerdictNoFail_A :
  assert property (@(posedge clk_i)
      !rst_ni || !(valid && raw_q) || ((verdict == VerdictNoFail) == !failed_q));

  VerdictFail_A :
  assert property (@(posedge clk_i)
      !rst_ni || !(valid && raw_q && failed_q) ||
      verdict inside {VerdictRepairable, VerdictUnrepairable});

  // Repair every record of the raw pass with at most R rows and exactly C columns
  SolutionCoversSeen_A :
  assert property (@(posedge clk_i)
      !rst_ni || !(valid && seen_q && verdict == VerdictRepairable) ||
      repairs(
      watch, solution, geom_q.spare_ios
  ));

  SolutionRows_A :
  assert property (@(posedge clk_i) !rst_ni || !valid || (row_valid >> geom_q.spare_rows) == '0);

  SolutionRowsUsed_A :
  assert property (@(posedge clk_i)
      !rst_ni || !valid || rows_used == SpareWidth'(row_valid[0]) + SpareWidth'(row_valid[1]));

  SolutionColumns_A :
  assert property (@(posedge clk_i)
      !rst_ni || !(valid && verdict == VerdictRepairable) ||
      (geom_q.spare_ios == 2'd0 && solution.cols == '0) ||
      (geom_q.spare_ios == 2'd1 && solution.cols[0] <= geom_q.last_col && solution.cols[1] == '0) ||
      (geom_q.spare_ios == 2'd2 && solution.cols[0] < solution.cols[1] &&
       solution.cols[1] <= geom_q.last_col));

  SolutionIosUsed_A :
  assert property (@(posedge clk_i) !rst_ni || !valid || ios_used <= geom_q.spare_ios);

  // Stop only when no sub-analyzer is left
  StopUnrepairable_A :
  assert property (@(posedge clk_i)
      !rst_ni || !(stop && valid && raw_q) || verdict == VerdictUnrepairable);

endmodule
