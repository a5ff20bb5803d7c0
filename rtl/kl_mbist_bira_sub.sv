// Redundancy sub-analyzer

`include "kl_assert.svh"

module kl_mbist_bira_sub
  import kl_mbist_pkg::*;
#(
    localparam int unsigned NumDecisions = 4,
    localparam int unsigned StepWidth = 3,
    // Bit k is 1 when decision k is a column decision
    parameter logic [NumDecisions-1:0] Order = 4'b1100
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             clear_i,
    input  logic                                             take_i,
    // Only the address, the count and the columns are analyzed.
    /* verilator lint_off UNUSEDSIGNAL */
    input  kl_mbist_fail_t                                   record_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [  SpareWidth-1:0]                spare_rows_i,
    input  logic           [  SpareWidth-1:0]                spare_ios_i,
    output logic                                             alive_o,
    output logic           [MaxSpareRows-1:0][AddrWidth-1:0] rows_o,
    output logic           [  SpareWidth-1:0]                row_count_o,
    output logic           [ MaxSpareIos-1:0][ ColWidth-1:0] cols_o,
    output logic           [  SpareWidth-1:0]                col_count_o
);

  typedef logic [MaxSpareRows-1:0][AddrWidth-1:0] row_list_t;
  typedef logic [MaxSpareIos-1:0][ColWidth-1:0] col_list_t;

  logic                       alive_q;
  logic                       alive_d;
  row_list_t                  rows_q;
  row_list_t                  rows_d;
  logic      [SpareWidth-1:0] row_count_q;
  logic      [SpareWidth-1:0] row_count_d;
  col_list_t                  cols_q;
  col_list_t                  cols_d;
  logic      [SpareWidth-1:0] col_count_q;
  logic      [SpareWidth-1:0] col_count_d;
  logic      [ StepWidth-1:0] step_q;
  logic      [ StepWidth-1:0] step_d;

  logic                       covered;
  logic                       col0_held;
  logic                       col1_held;
  logic                       few_cols;
  logic                       add_col0;
  logic                       add_col1;
  logic      [  SpareWidth:0] col_count_new;
  logic                       rows_free;
  logic                       cols_fit;
  logic                       decision_left;
  logic                       column_decision;

  // Test whether a column is among the held ones
  function automatic logic holds_col(input col_list_t cols, input logic [SpareWidth-1:0] col_count,
                                     input logic [ColWidth-1:0] col);
    return ((col_count != '0) && (col == cols[0])) || ((col_count == 2'd2) && (col == cols[1]));
  endfunction

  // Test whether held rows and columns cover a record
  // The tag and the flags of the record play no part.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic covers(input kl_mbist_fail_t record, input row_list_t rows,
                                  input logic [SpareWidth-1:0] row_count, input col_list_t cols,
                                  input logic [SpareWidth-1:0] col_count);
    logic row_hit;
    logic col_hit;
    row_hit = ((row_count != '0) && (record.addr == rows[0])) ||
        ((row_count == 2'd2) && (record.addr == rows[1]));
    col_hit = (record.count != 2'd3) && holds_col(cols, col_count, record.col0) &&
        holds_col(cols, col_count, record.col1);
    return row_hit || col_hit;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Match the record
  assign covered = covers(record_i, rows_q, row_count_q, cols_q, col_count_q);
  assign col0_held = holds_col(cols_q, col_count_q, record_i.col0);
  assign col1_held = holds_col(cols_q, col_count_q, record_i.col1);
  assign few_cols = (record_i.count != 2'd3);

  // Size the next decision
  assign decision_left = (step_q != StepWidth'(NumDecisions));
  assign column_decision = Order[step_q[1:0]];
  assign rows_free = (row_count_q < spare_rows_i);
  assign add_col0 = !col0_held;
  assign add_col1 = !col1_held && (record_i.col1 != record_i.col0);
  // Widen the sum, because two new columns on a full set would wrap
  assign col_count_new = {1'b0, col_count_q} + (SpareWidth + 1)'(add_col0) +
      (SpareWidth + 1)'(add_col1);
  assign cols_fit = few_cols && (col_count_new <= {1'b0, spare_ios_i});

  // Take a decision on an uncovered record
  always_comb begin
    alive_d = alive_q;
    rows_d = rows_q;
    row_count_d = row_count_q;
    cols_d = cols_q;
    col_count_d = col_count_q;
    step_d = step_q;

    if (take_i && alive_q && !covered) begin
      if (!decision_left) begin
        alive_d = 1'b0;
      end else begin
        step_d = step_q + 1'b1;
        if (!column_decision) begin
          if (rows_free) begin
            rows_d[row_count_q[0]] = record_i.addr;
            row_count_d = row_count_q + 1'b1;
          end else begin
            alive_d = 1'b0;
          end
        end else if (cols_fit) begin
          // Two new columns can only land in an empty set, so col1 goes to
          // the slot after col0 in that case.
          if (add_col0) begin
            cols_d[col_count_q[0]] = record_i.col0;
          end
          if (add_col1) begin
            cols_d[col_count_q[0]|add_col0] = record_i.col1;
          end
          col_count_d = col_count_new[SpareWidth-1:0];
        end else begin
          alive_d = 1'b0;
        end
      end
    end

    if (clear_i) begin
      alive_d = 1'b1;
      rows_d = '0;
      row_count_d = '0;
      cols_d = '0;
      col_count_d = '0;
      step_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b1;
      rows_q <= '0;
      row_count_q <= '0;
      cols_q <= '0;
      col_count_q <= '0;
      step_q <= '0;
    end else begin
      alive_q <= alive_d;
      rows_q <= rows_d;
      row_count_q <= row_count_d;
      cols_q <= cols_d;
      col_count_q <= col_count_d;
      step_q <= step_d;
    end
  end

  // Drive the outputs
  assign alive_o = alive_q;
  assign rows_o = rows_q;
  assign row_count_o = row_count_q;
  assign cols_o = cols_q;
  assign col_count_o = col_count_q;

  // The assertions are disabled by the reset that also clears the flops.
  /* verilator lint_off SYNCASYNCNET */

  // Spare limits
  `KL_ASSERT(RowLimit_A, row_count_q <= spare_rows_i, clk_i, rst_ni)
  `KL_ASSERT(ColLimit_A, col_count_q <= spare_ios_i, clk_i, rst_ni)
  `KL_ASSERT(StepLimit_A, step_q <= StepWidth'(NumDecisions), clk_i, rst_ni)

  // Coverage of the records seen
  `KL_ASSERT(CoveredStays_A, $past(take_i && covered && !clear_i) |-> covers(
                             $past(record_i), rows_q, row_count_q, cols_q, col_count_q), clk_i,
             rst_ni)
  `KL_ASSERT(AliveCoversSeen_A, $past(take_i && !clear_i) && alive_q |-> covers(
                                $past(record_i), rows_q, row_count_q, cols_q, col_count_q), clk_i,
             rst_ni)

  `KL_COVER(ColumnPair_C,
            take_i && alive_q && !covered && column_decision && cols_fit && add_col0 && add_col1,
            clk_i, rst_ni)
  `KL_COVER(FourDecisions_C, step_q == StepWidth'(NumDecisions) && alive_q, clk_i, rst_ni)

  /* verilator lint_on SYNCASYNCNET */

endmodule
