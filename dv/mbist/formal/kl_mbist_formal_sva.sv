// Concurrent copies of the memory BIST formal properties

`include "kl_assert.svh"

// Sub-analyzer limits and coverage
// The formal proof watches a record of free choice. Here a record is taken
// into watch when none is watched or when a pseudo-random bit is set, so
// that the watched record is spread over the pass.
module kl_mbist_bira_sub_sva
  import kl_mbist_pkg::*;
(
    input logic                                             clk_i,
    input logic                                             rst_ni,
    input logic                                             clear_i,
    input logic                                             take_i,
    input kl_mbist_fail_t                                   record_i,
    input logic           [  SpareWidth-1:0]                spare_rows_i,
    input logic           [  SpareWidth-1:0]                spare_ios_i,
    input logic                                             alive_o,
    input logic           [MaxSpareRows-1:0][AddrWidth-1:0] rows_o,
    input logic           [  SpareWidth-1:0]                row_count_o,
    input logic           [ MaxSpareIos-1:0][ ColWidth-1:0] cols_o,
    input logic           [  SpareWidth-1:0]                col_count_o
);

  typedef logic [MaxSpareRows-1:0][AddrWidth-1:0] row_list_t;
  typedef logic [MaxSpareIos-1:0][ColWidth-1:0] col_list_t;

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

  logic [15:0] lfsr_q;
  logic pick;
  logic seen_q;
  logic covered;
  logic covered_q;
  kl_mbist_fail_t watch_q;

  assign pick = take_i && !clear_i && (!seen_q || lfsr_q[0]);
  assign covered = covers(watch_q, rows_o, row_count_o, cols_o, col_count_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lfsr_q    <= 16'hACE1;
      seen_q    <= 1'b0;
      covered_q <= 1'b0;
      watch_q   <= '0;
    end else begin
      lfsr_q    <= {lfsr_q[14:0], lfsr_q[15] ^ lfsr_q[13] ^ lfsr_q[12] ^ lfsr_q[10]};
      covered_q <= covered && !clear_i && !pick;
      if (clear_i) begin
        seen_q <= 1'b0;
      end else if (pick) begin
        seen_q  <= 1'b1;
        watch_q <= record_i;
      end
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  `KL_ASSERT(SubRowLimit_A, row_count_o <= spare_rows_i, clk_i, rst_ni)
  `KL_ASSERT(SubColLimit_A, col_count_o <= spare_ios_i, clk_i, rst_ni)
  `KL_ASSERT(SubCoveredStays_A, covered_q |-> covered, clk_i, rst_ni)
  `KL_ASSERT(SubAliveCoversSeen_A, seen_q && alive_o |-> covered, clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule

// Verdict and solution of the analysis
module kl_mbist_bira_sva
  import kl_mbist_pkg::*;
(
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               pass_start_i,
    input logic                               pass_repaired_i,
    input kl_mbist_geom_t                     geom_i,
    input kl_mbist_fail_t                     record_i,
    input logic                               stop_o,
    input logic                               valid_o,
    input kl_mbist_verdict_e                  verdict_o,
    input kl_mbist_repair_t                   solution_o,
    input logic              [SpareWidth-1:0] rows_used_o,
    input logic              [SpareWidth-1:0] ios_used_o,
    input logic                               raw_q,
    input logic              [SpareWidth-1:0] spare_rows_q,
    input logic              [SpareWidth-1:0] spare_ios_q,
    input logic              [  ColWidth-1:0] last_col_q,
    input logic                               pass_fail_q
);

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

  logic [15:0] lfsr_q;
  logic pick;
  logic open_q;
  logic raw_pass_q;
  logic seen_q;
  logic failed_q;
  kl_mbist_geom_t geom_q;
  kl_mbist_fail_t watch_q;
  logic [MaxSpareRows-1:0] row_valid;
  logic latched;
  logic columns_ok;

  assign pick = record_i.valid && raw_pass_q && !pass_start_i && (!seen_q || lfsr_q[0]);

  // Compare the latched pass with the analysis, and the solution columns with C
  assign latched = raw_q == raw_pass_q && spare_rows_q == geom_q.spare_rows &&
      spare_ios_q == geom_q.spare_ios && last_col_q == geom_q.last_col &&
      pass_fail_q == failed_q;

  always_comb begin
    if (geom_q.spare_ios == 2'd0) begin
      columns_ok = solution_o.cols == '0;
    end else if (geom_q.spare_ios == 2'd1) begin
      columns_ok = solution_o.cols[0] <= geom_q.last_col && solution_o.cols[1] == '0;
    end else begin
      columns_ok = solution_o.cols[0] < solution_o.cols[1] && solution_o.cols[1] <= geom_q.last_col;
    end
  end

  for (genvar r = 0; r < MaxSpareRows; r++) begin : gen_row_valid
    assign row_valid[r] = solution_o.rows[r].valid;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lfsr_q     <= 16'h1D2B;
      open_q     <= 1'b0;
      raw_pass_q <= 1'b0;
      seen_q     <= 1'b0;
      failed_q   <= 1'b0;
      geom_q     <= '0;
      watch_q    <= '0;
    end else begin
      lfsr_q <= {lfsr_q[14:0], lfsr_q[15] ^ lfsr_q[13] ^ lfsr_q[12] ^ lfsr_q[10]};
      if (pass_start_i) begin
        open_q     <= 1'b1;
        raw_pass_q <= !pass_repaired_i;
        seen_q     <= 1'b0;
        failed_q   <= 1'b0;
        geom_q     <= geom_i;
      end else begin
        if (record_i.last) open_q <= 1'b0;
        if (record_i.valid) failed_q <= 1'b1;
        if (pick) begin
          seen_q  <= 1'b1;
          watch_q <= record_i;
        end
      end
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  `KL_ASSERT(PassLatched_A, open_q |-> latched, clk_i, rst_ni)
  `KL_ASSERT(VerdictNone_A, valid_o && !raw_pass_q |-> verdict_o == VerdictNone, clk_i, rst_ni)
  `KL_ASSERT(VerdictNoFail_A, valid_o && raw_pass_q |-> (verdict_o == VerdictNoFail) == !failed_q,
             clk_i, rst_ni)
  `KL_ASSERT(
      VerdictFail_A,
      valid_o && raw_pass_q && failed_q |-> verdict_o != VerdictNone && verdict_o != VerdictNoFail,
      clk_i, rst_ni)
  `KL_ASSERT(SolutionCoversSeen_A, valid_o && seen_q && verdict_o == VerdictRepairable |-> repairs(
                                   watch_q, solution_o, geom_q.spare_ios), clk_i, rst_ni)
  `KL_ASSERT(SolutionRows_A, valid_o |-> (row_valid >> geom_q.spare_rows) == '0, clk_i, rst_ni)
  `KL_ASSERT(SolutionRowsUsed_A,
             valid_o |-> rows_used_o == SpareWidth'(row_valid[0]) + SpareWidth'(row_valid[1]),
             clk_i, rst_ni)
  `KL_ASSERT(SolutionColumns_A, valid_o && verdict_o == VerdictRepairable |-> columns_ok, clk_i,
             rst_ni)
  `KL_ASSERT(SolutionIosUsed_A, valid_o |-> ios_used_o <= geom_q.spare_ios, clk_i, rst_ni)
  `KL_ASSERT(StopUnrepairable_A,
             stop_o && valid_o && raw_pass_q |-> verdict_o == VerdictUnrepairable, clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule

// Slot order of the March engine
// A reference walks the pass in the order of the specification, and the bus
// must carry its slot in every cycle. One operation of each pass, picked
// from a pseudo-random sequence, is counted as well.
module kl_mbist_march_sva
  import kl_mbist_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input kl_mbist_cfg_t                    cfg_i,
    input kl_mbist_elem_t [MaxElements-1:0] program_i,
    input logic                             pass_start_i,
    input logic           [MemIdxWidth-1:0] pass_mem_i,
    input logic                             pass_repaired_i,
    input logic           [  AddrWidth-1:0] last_addr_i,
    input logic                             abort_i,
    input logic                             stop_i,
    input kl_mbist_op_t                     op_o
);

  typedef enum logic [1:0] {
    RefIdle   = 2'd0,
    RefSlot   = 2'd1,
    RefPause  = 2'd2,
    RefMarker = 2'd3
  } ref_e;

  function automatic kl_mbist_elem_t element(input logic [ElemIdxWidth-1:0] index);
    kl_mbist_elem_t elem;
    if (cfg_i.prog == ProgUser) begin
      elem = program_i[index];
    end else begin
      elem = builtin_element(cfg_i.prog, index);
    end
    return elem;
  endfunction

  ref_e                              ref_q;
  ref_e                              ref_d;
  kl_mbist_bg_e                      bg_q;
  kl_mbist_bg_e                      bg_d;
  logic           [ElemIdxWidth-1:0] elem_q;
  logic           [ElemIdxWidth-1:0] elem_d;
  logic           [   AddrWidth-1:0] step_q;
  logic           [   AddrWidth-1:0] step_d;
  logic           [  OpIdxWidth-1:0] op_index_q;
  logic           [  OpIdxWidth-1:0] op_index_d;
  logic           [  PauseWidth-1:0] pause_q;
  logic           [  PauseWidth-1:0] pause_d;
  logic           [ MemIdxWidth-1:0] mem_q;
  logic                              repaired_q;
  logic                              open_q;
  logic                              cut;
  logic                              cut_q;
  logic           [             1:0] hits_q;
  logic                              hit;
  logic                              tracked;
  logic           [            15:0] lfsr_q;
  kl_mbist_bg_e                      track_bg_q;
  logic           [ElemIdxWidth-1:0] track_elem_q;
  logic           [   AddrWidth-1:0] track_word_q;
  logic           [  OpIdxWidth-1:0] track_op_q;
  logic           [ProgLenWidth-1:0] length;
  kl_mbist_elem_t                    current;
  kl_mbist_elem_t                    following;
  kl_mbist_op_t                      expected;
  logic                              last_element;
  logic                              higher_bg;
  kl_mbist_bg_e                      higher;
  logic                              advance;

  assign length = (cfg_i.prog == ProgUser) ? cfg_i.prog_length : ProgLenWidth'(builtin_length(
      cfg_i.prog
  ));
  assign current = element(elem_q);
  assign last_element = ProgLenWidth'(elem_q) + ProgLenWidth'(1) == length;

  always_comb begin
    higher_bg = 1'b0;
    higher = BgSolid;
    for (int b = NumBackgrounds - 1; b >= 0; b--) begin
      if (b > int'(bg_q) && cfg_i.bg_mask[b]) begin
        higher_bg = 1'b1;
        higher = kl_mbist_bg_e'(b);
      end
    end
  end

  always_comb begin
    expected = '0;
    if (ref_q == RefSlot) begin
      expected.valid = 1'b1;
      expected.mem = mem_q;
      expected.repaired = repaired_q;
      expected.write = current.ops[op_index_q].write;
      expected.data = current.ops[op_index_q].data;
      expected.addr = current.down ? last_addr_i - step_q : step_q;
      expected.tag.bg = bg_q;
      expected.tag.element = elem_q;
      expected.tag.op = op_index_q;
    end else if (ref_q == RefMarker) begin
      expected.last = 1'b1;
      expected.mem  = mem_q;
    end
  end

  assign cut = (pass_start_i && abort_i) ||
      (!pass_start_i && ref_q inside {RefSlot, RefPause} && (abort_i || stop_i));

  always_comb begin
    ref_d = ref_q;
    bg_d = bg_q;
    elem_d = elem_q;
    step_d = step_q;
    op_index_d = op_index_q;
    pause_d = pause_q;
    advance = 1'b0;
    following = '0;

    if (pass_start_i) begin
      bg_d = BgColumn;
      for (int b = NumBackgrounds - 1; b >= 0; b--) begin
        if (cfg_i.bg_mask[b]) bg_d = kl_mbist_bg_e'(b);
      end
      elem_d = '0;
      advance = 1'b1;
      following = element('0);
    end else if (cut) begin
      ref_d = RefMarker;
    end else if (ref_q == RefSlot) begin
      if (OpCountWidth'(op_index_q) + OpCountWidth'(1) < current.count) begin
        op_index_d = op_index_q + 1'b1;
      end else if (step_q < last_addr_i) begin
        step_d = step_q + 1'b1;
        op_index_d = '0;
      end else begin
        ref_d = RefMarker;
      end
    end else if (ref_q == RefPause) begin
      if (pause_q > PauseWidth'(1)) begin
        pause_d = pause_q - 1'b1;
      end else begin
        ref_d = RefMarker;
      end
    end else begin
      ref_d = RefIdle;
    end

    if (!pass_start_i && !cut && ref_q inside {RefSlot, RefPause} && ref_d == RefMarker) begin
      if (!last_element) begin
        elem_d = elem_q + 1'b1;
        advance = 1'b1;
        following = element(elem_q + 1'b1);
      end else if (higher_bg) begin
        bg_d = higher;
        elem_d = '0;
        advance = 1'b1;
        following = element('0);
      end
    end

    if (advance) begin
      step_d = '0;
      op_index_d = '0;
      if (following.pause) begin
        ref_d   = RefPause;
        pause_d = cfg_i.pause_cycles;
      end else begin
        ref_d = RefSlot;
      end
    end

    if (pass_start_i && abort_i) begin
      ref_d = RefMarker;
    end
  end

  assign tracked = cfg_i.bg_mask[track_bg_q] && ProgLenWidth'(track_elem_q) < length && !element(
      track_elem_q
  ).pause && track_word_q <= last_addr_i && OpCountWidth'(track_op_q) < element(
      track_elem_q
  ).count;
  assign hit = op_o.valid && op_o.tag.bg == track_bg_q && op_o.tag.element == track_elem_q &&
      op_o.addr == track_word_q && op_o.tag.op == track_op_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_q        <= RefIdle;
      bg_q         <= BgSolid;
      elem_q       <= '0;
      step_q       <= '0;
      op_index_q   <= '0;
      pause_q      <= '0;
      mem_q        <= '0;
      repaired_q   <= 1'b0;
      open_q       <= 1'b0;
      cut_q        <= 1'b0;
      hits_q       <= '0;
      lfsr_q       <= 16'h5EED;
      track_bg_q   <= BgSolid;
      track_elem_q <= '0;
      track_word_q <= '0;
      track_op_q   <= '0;
    end else begin
      ref_q      <= ref_d;
      bg_q       <= bg_d;
      elem_q     <= elem_d;
      step_q     <= step_d;
      op_index_q <= op_index_d;
      pause_q    <= pause_d;
      cut_q      <= cut;
      lfsr_q     <= {lfsr_q[14:0], lfsr_q[15] ^ lfsr_q[13] ^ lfsr_q[12] ^ lfsr_q[10]};
      if (pass_start_i) begin
        mem_q        <= pass_mem_i;
        repaired_q   <= pass_repaired_i;
        open_q       <= 1'b1;
        hits_q       <= '0;
        track_bg_q   <= kl_mbist_bg_e'(lfsr_q[1:0]);
        track_elem_q <= ElemIdxWidth'(ProgLenWidth'(lfsr_q[5:2]) % length);
        track_word_q <= AddrWidth'(lfsr_q[15:6]) & last_addr_i;
        track_op_q   <= OpIdxWidth'(lfsr_q[9:7]);
      end else begin
        if (op_o.last) open_q <= 1'b0;
        if (hit && hits_q != '1) hits_q <= hits_q + 1'b1;
      end
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  `KL_ASSERT(SlotSequence_A, op_o == expected, clk_i, rst_ni)
  `KL_ASSERT(TrackedOnce_A, hit |-> tracked && hits_q == '0, clk_i, rst_ni)
  `KL_ASSERT(TrackedApplied_A, op_o.last && !cut_q && tracked |-> hits_q == 2'd1, clk_i, rst_ni)
  `KL_ASSERT(MarkerOnce_A, op_o.last |-> open_q && !op_o.valid, clk_i, rst_ni)
  `KL_ASSERT(MarkerAfterCut_A, cut_q |-> op_o.last, clk_i, rst_ni)
  `KL_ASSERT(IdleBus_A, !open_q |-> op_o == '0, clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule

// Functional port of a collar, macro ownership and repair loads
// The proof tracks one word of an ideal macro. Here every word is tracked
// while its macro model holds no fault.
module kl_mbist_collar_sva
  import kl_mbist_pkg::*;
#(
    parameter int unsigned MemIndex = 0,
    parameter int unsigned Words = 256,
    parameter int unsigned DataBits = 32,
    parameter int unsigned SpareRows = 2,
    parameter int unsigned SpareIos = 2,
    localparam int unsigned WordAddrWidth = $clog2(Words)
) (
    input logic                                 clk_i,
    input logic                                 por_ni,
    input logic                                 bist_sel_i,
    input logic                                 stage_we_i,
    input kl_mbist_repair_t                     stage_data_i,
    input kl_mbist_repair_t                     repair_o,
    input kl_mbist_repair_t                     reset_repair,
    input logic                                 func_ce_q,
    input logic                                 func_we_q,
    input logic             [WordAddrWidth-1:0] func_addr_q,
    input logic             [     DataBits-1:0] func_wdata_q,
    input logic             [     DataBits-1:0] func_rdata_o,
    input logic                                 busy_o,
    input kl_mbist_op_t                         op_q,
    input logic                                 macro_req,
    input logic                                 macro_write,
    input logic             [WordAddrWidth-1:0] macro_addr
);

  function automatic kl_mbist_repair_t present(input kl_mbist_repair_t value);
    kl_mbist_repair_t kept;
    kept = '0;
    for (int r = 0; r < int'(SpareRows); r++) kept.rows[r] = value.rows[r];
    for (int k = 0; k < int'(SpareIos); k++) kept.cols[k] = value.cols[k];
    return kept;
  endfunction

  logic taken;
  logic ideal_q;
  logic changed;
  logic bist_write;
  logic read_taken_q;
  logic check_q;
  logic [WordAddrWidth-1:0] check_addr_q;
  logic [Words-1:0] known_q;
  logic [DataBits-1:0] shadow_q[Words];
  kl_mbist_repair_t repair_q;
  kl_mbist_repair_t old_q;
  kl_mbist_repair_t new_q;

  assign taken = func_ce_q && !busy_o;
  assign changed = repair_o != repair_q;
  assign bist_write = op_q.valid && op_q.write && bist_sel_i;

  // Track every functional write while the macro is ideal and the repair holds
  // The fault list is read at every edge, because tests change it between
  // runs. The package may set up its state on the first call, so this is a
  // plain always block rather than always_ff.
  always @(posedge clk_i or negedge por_ni) begin
    if (!por_ni) begin
      ideal_q      <= 1'b0;
      repair_q     <= reset_repair;
      read_taken_q <= 1'b0;
      check_q      <= 1'b0;
      check_addr_q <= '0;
      known_q      <= '0;
    end else begin
      ideal_q      <= kl_mbist_fault_pkg::fault_count(MemIndex) == 0;
      repair_q     <= repair_o;
      read_taken_q <= taken && !func_we_q;
      check_q      <= taken && !func_we_q && known_q[func_addr_q] && !changed && ideal_q;
      check_addr_q <= func_addr_q;
      if (changed || kl_mbist_fault_pkg::fault_count(MemIndex) != 0) begin
        known_q <= '0;
      end else begin
        if (bist_write) known_q[op_q.addr[WordAddrWidth-1:0]] <= 1'b0;
        if (taken && func_we_q) known_q[func_addr_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (taken && func_we_q) shadow_q[func_addr_q] <= func_wdata_q;
  end

  // Note the value before each staging and the value staged
  always_ff @(posedge clk_i or negedge por_ni) begin
    if (!por_ni) begin
      old_q <= reset_repair;
      new_q <= reset_repair;
    end else if (stage_we_i) begin
      old_q <= repair_o;
      new_q <= present(stage_data_i);
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  `KL_ASSERT(ReadLastWrite_A,
             check_q && !changed && ideal_q |-> func_rdata_o == shadow_q[check_addr_q], clk_i,
             por_ni)
  `KL_ASSERT(ReadDataZero_A, !read_taken_q |-> func_rdata_o == '0, clk_i, por_ni)
  `KL_ASSERT(MacroOneSide_A, !(taken && op_q.valid && bist_sel_i), clk_i, por_ni)
  `KL_ASSERT(MacroFunctional_A,
             taken |-> macro_req && macro_write == func_we_q && macro_addr == func_addr_q, clk_i,
             por_ni)
  `KL_ASSERT(BusyCoversBist_A, macro_req |-> taken || busy_o, clk_i, por_ni)
  `KL_ASSERT(RepairOldOrNew_A, repair_o == old_q || repair_o == new_q, clk_i, por_ni)
  `KL_ASSERT(BusyInReset_A, !por_ni |-> busy_o, clk_i, 1'b1)
  /* verilator lint_on SYNCASYNCNET */

endmodule

// Handshake, memory selection and abort bound of the controller
module kl_mbist_ctrl_sva
  import kl_mbist_pkg::*;
#(
    parameter logic [MaxMems-1:0] Present = '1
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        ack_q,
    input kl_mbist_cfg_t               cfg_i,
    input logic                        apb_start_i,
    input logic                        apb_abort_i,
    input logic                        analysis_valid_i,
    input logic                        mem_req_o,
    input logic                        done_o,
    input logic                        busy_o,
    input logic                        run_start_o,
    input logic                        result_status_we_o,
    input logic                        pass_start_o,
    input logic          [MaxMems-1:0] bist_sel_o,
    input logic          [MaxMems-1:0] commit_o
);

  localparam int unsigned AbortEdges = 5;
  localparam int unsigned CountWidth = TimeoutWidth + 2;

  typedef logic [CountWidth-1:0] count_t;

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
  logic [MemIdxWidth:0] selected_count;
  logic [MemIdxWidth:0] finished_q;
  logic [1:0] commit_age_q;
  count_t abort_edges_q;
  count_t request_edges_q;
  count_t release_edges_q;
  logic drained;
  logic timed_out;
  logic completed;
  logic fall_timed_out;
  count_t done_bound;

  assign released = risen_q && !mem_req_o;
  assign acquire = mem_req_o && ack_q && !acquired_q &&
      (!req_q || request_edges_q < count_t'(timeout_q) || aborted_q);
  assign ack_drop = acquired_q && mem_req_o && !ack_q;
  assign abort = busy_o && !released && !aborted_q && (apb_abort_i || ack_drop);
  assign selected_count = (MemIdxWidth + 1)'($countones(selected_q));

  // Release cases: the abort drain, the acknowledge timeout, the last memory
  assign drained = aborted_q && abort_edges_q == count_t'(AbortEdges);
  assign timed_out = !acquired_q && request_edges_q == count_t'(timeout_q) + count_t'(1);
  assign completed = finished_q == selected_count && !pass_open_q && commit_age_q == '0 &&
      commit_o == '0;
  assign fall_timed_out = release_edges_q == count_t'(timeout_q) + count_t'(1);
  assign done_bound = count_t'(AbortEdges) + count_t'(timeout_q) + count_t'(1);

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
      ack_seen_q   <= ack_q;
      acquire_q    <= acquire;
      waiting_q    <= released && !done_o && busy_o && !ack_q;
      done_q       <= done_o;
      req_q        <= mem_req_o;
      sel_q        <= bist_sel_o != '0;
      commit_age_q <= {commit_age_q[0], commit_o != '0};
      if (pass_start_o) pass_open_q <= 1'b1;
      else if (analysis_valid_i) pass_open_q <= 1'b0;
      if (run_start_o) begin
        risen_q       <= 1'b0;
        acquired_q    <= 1'b0;
        aborted_q     <= 1'b0;
        timeout_q     <= apb_start_i ? cfg_i.timeout : KeyOnCfg.timeout;
        selected_q    <= (apb_start_i ? cfg_i.mem_select : KeyOnCfg.mem_select) & Present;
        finished_q    <= '0;
        abort_edges_q <= '0;
      end else begin
        if (mem_req_o && !req_q) risen_q <= 1'b1;
        if (acquire) acquired_q <= 1'b1;
        if (abort) aborted_q <= 1'b1;
        if (result_status_we_o) finished_q <= finished_q + 1'b1;
        if (abort) abort_edges_q <= '0;
        else if (aborted_q && abort_edges_q != '1) abort_edges_q <= abort_edges_q + 1'b1;
      end
      if (mem_req_o && !req_q) request_edges_q <= count_t'(1);
      else if (request_edges_q != '1) request_edges_q <= request_edges_q + 1'b1;
      if (!mem_req_o && req_q) release_edges_q <= count_t'(1);
      else if (release_edges_q != '1) release_edges_q <= release_edges_q + 1'b1;
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  `KL_ASSERT(ReqRiseAckLow_A, mem_req_o && !req_q |-> !ack_seen_q, clk_i, rst_ni)
  `KL_ASSERT(ReqOncePerRun_A, mem_req_o && !req_q |-> !risen_q && busy_o, clk_i, rst_ni)
  `KL_ASSERT(ReqHeldUntilRelease_A, req_q && !mem_req_o |-> drained || timed_out || completed,
             clk_i, rst_ni)
  `KL_ASSERT(DoneAtAckLow_A, waiting_q |-> done_o, clk_i, rst_ni)
  `KL_ASSERT(DoneAfterRelease_A,
             done_o && !done_q && risen_q |-> released && (!ack_seen_q || fall_timed_out), clk_i,
             rst_ni)
  `KL_ASSERT(FallTimeout_A, released && busy_o && !req_q |-> release_edges_q <= count_t'(timeout_q),
             clk_i, rst_ni)
  `KL_ASSERT(SelAfterAcquire_A, bist_sel_o != '0 |-> acquired_q && mem_req_o, clk_i, rst_ni)
  `KL_ASSERT(SelRiseAtAcquire_A, acquire_q && mem_req_o |-> bist_sel_o == selected_q, clk_i, rst_ni)
  `KL_ASSERT(SelFallWithReq_A, sel_q && bist_sel_o == '0 |-> !mem_req_o, clk_i, rst_ni)
  `KL_ASSERT(AbortReleases_A, aborted_q && abort_edges_q >= count_t'(AbortEdges) |-> !mem_req_o,
             clk_i, rst_ni)
  `KL_ASSERT(AbortDone_A, aborted_q && abort_edges_q >= done_bound |-> done_o, clk_i, rst_ni)
  `KL_ASSERT(AbortStopsPasses_A, aborted_q |-> !pass_start_o, clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule

// Bind the copies into the RTL, never into a netlist
`ifndef KL_GATE_LEVEL
bind kl_mbist_bira_sub kl_mbist_bira_sub_sva u_formal_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .clear_i     (clear_i),
    .take_i      (take_i),
    .record_i    (record_i),
    .spare_rows_i(spare_rows_i),
    .spare_ios_i (spare_ios_i),
    .alive_o     (alive_o),
    .rows_o      (rows_o),
    .row_count_o (row_count_o),
    .cols_o      (cols_o),
    .col_count_o (col_count_o)
);

bind kl_mbist_bira kl_mbist_bira_sva u_formal_sva (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .pass_start_i   (pass_start_i),
    .pass_repaired_i(pass_repaired_i),
    .geom_i         (geom_i),
    .record_i       (record_i),
    .stop_o         (stop_o),
    .valid_o        (valid_o),
    .verdict_o      (verdict_o),
    .solution_o     (solution_o),
    .rows_used_o    (rows_used_o),
    .ios_used_o     (ios_used_o),
    .raw_q          (raw_q),
    .spare_rows_q   (spare_rows_q),
    .spare_ios_q    (spare_ios_q),
    .last_col_q     (last_col_q),
    .pass_fail_q    (pass_fail_q)
);

bind kl_mbist_march kl_mbist_march_sva u_formal_sva (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cfg_i          (cfg_i),
    .program_i      (program_i),
    .pass_start_i   (pass_start_i),
    .pass_mem_i     (pass_mem_i),
    .pass_repaired_i(pass_repaired_i),
    .last_addr_i    (last_addr_i),
    .abort_i        (abort_i),
    .stop_i         (stop_i),
    .op_o           (op_o)
);

bind kl_mbist_collar kl_mbist_collar_sva #(
    .MemIndex (MemIndex),
    .Words    (Words),
    .DataBits (DataBits),
    .SpareRows(SpareRows),
    .SpareIos (SpareIos)
) u_formal_sva (
    .clk_i       (clk_i),
    .por_ni      (por_ni),
    .bist_sel_i  (bist_sel_i),
    .stage_we_i  (stage_we_i),
    .stage_data_i(stage_data_i),
    .repair_o    (repair_o),
    .reset_repair(RepairReset),
    .func_ce_q   (func_ce_q),
    .func_we_q   (func_we_q),
    .func_addr_q (func_addr_q),
    .func_wdata_q(func_wdata_q),
    .func_rdata_o(func_rdata_o),
    .busy_o      (busy_o),
    .op_q        (op_q),
    .macro_req   (macro_req),
    .macro_write (macro_write),
    .macro_addr  (macro_addr)
);

bind kl_mbist_ctrl kl_mbist_ctrl_sva #(
    .Present(PresentMask)
) u_formal_sva (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .ack_q             (ack_q),
    .cfg_i             (cfg_i),
    .apb_start_i       (apb_start_i),
    .apb_abort_i       (apb_abort_i),
    .analysis_valid_i  (analysis_valid_i),
    .mem_req_o         (mem_req_o),
    .done_o            (done_o),
    .busy_o            (busy_o),
    .run_start_o       (run_start_o),
    .result_status_we_o(result_status_we_o),
    .pass_start_o      (pass_start_o),
    .bist_sel_o        (bist_sel_o),
    .commit_o          (commit_o)
);
`endif
