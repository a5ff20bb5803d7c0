// Memory BIST March engine

`include "kl_assert.svh"

module kl_mbist_march
  import kl_mbist_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Only the program, the backgrounds and the pause length are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  kl_mbist_cfg_t                    cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  kl_mbist_elem_t [MaxElements-1:0] program_i,
    input  logic                             pass_start_i,
    input  logic           [MemIdxWidth-1:0] pass_mem_i,
    input  logic                             pass_repaired_i,
    input  logic           [  AddrWidth-1:0] last_addr_i,
    input  logic                             abort_i,
    input  logic                             stop_i,
    output kl_mbist_op_t                     op_o
);

  typedef enum logic [1:0] {
    StIdle  = 2'd0,
    StMarch = 2'd1,
    StPause = 2'd2
  } state_e;

  // Element of the run's program
  // An illegal count is forced into 1 to 8, so that the engine always moves
  // on even when the configuration check was bypassed.
  function automatic kl_mbist_elem_t fetch_element(input kl_mbist_prog_e prog,
                                                   input kl_mbist_elem_t [MaxElements-1:0] user,
                                                   input logic [ElemIdxWidth-1:0] index);
    kl_mbist_elem_t element;
    if (prog == ProgUser) begin
      element = user[index];
    end else begin
      element = builtin_element(prog, index);
    end
    if (element.count == '0) begin
      element.count = OpCountWidth'(1);
    end else if (element.count > OpCountWidth'(MaxOps)) begin
      element.count = OpCountWidth'(MaxOps);
    end
    return element;
  endfunction

  // Lowest selected background
  function automatic logic [NumBackgrounds-1:0] lowest_bit(input logic [NumBackgrounds-1:0] mask);
    return mask & (~mask + NumBackgrounds'(1));
  endfunction

  function automatic kl_mbist_bg_e bg_index(input logic [NumBackgrounds-1:0] onehot);
    unique case (onehot)
      NumBackgrounds'(2): return BgChecker;
      NumBackgrounds'(4): return BgRow;
      NumBackgrounds'(8): return BgColumn;
      default: return BgSolid;
    endcase
  endfunction

  // Backgrounds above a given one
  function automatic logic [NumBackgrounds-1:0] bg_above(input logic [NumBackgrounds-1:0] mask,
                                                         input kl_mbist_bg_e bg);
    logic [NumBackgrounds-1:0] keep;
    keep = ~((NumBackgrounds'(2) << bg) - NumBackgrounds'(1));
    return mask & keep;
  endfunction

  state_e                              state_q;
  state_e                              state_d;
  kl_mbist_op_t                        op_q;
  kl_mbist_op_t                        op_d;

  // Current element
  logic                                cur_down_q;
  logic                                cur_down_d;
  logic           [    OpIdxWidth-1:0] cur_last_op_q;
  logic           [    OpIdxWidth-1:0] cur_last_op_d;
  kl_mbist_mop_t  [        MaxOps-1:0] cur_ops_q;
  kl_mbist_mop_t  [        MaxOps-1:0] cur_ops_d;
  logic           [     AddrWidth-1:0] addr_end_q;
  logic           [     AddrWidth-1:0] addr_end_d;
  logic           [    PauseWidth-1:0] pause_count_q;
  logic           [    PauseWidth-1:0] pause_count_d;
  logic           [  ElemIdxWidth-1:0] last_elem_q;
  logic           [  ElemIdxWidth-1:0] last_elem_d;

  // Element after the current one
  logic                                next_valid_q;
  logic                                next_valid_d;
  kl_mbist_bg_e                        next_bg_q;
  kl_mbist_bg_e                        next_bg_d;
  logic           [  ElemIdxWidth-1:0] next_index_q;
  logic           [  ElemIdxWidth-1:0] next_index_d;
  kl_mbist_elem_t                      next_elem_q;
  kl_mbist_elem_t                      next_elem_d;

  // Program shape
  logic                                prog_empty;
  logic           [  ElemIdxWidth-1:0] prog_last;

  // Pass start
  logic           [NumBackgrounds-1:0] start_bg_onehot;
  logic           [NumBackgrounds-1:0] start_bg2_onehot;
  kl_mbist_bg_e                        start_bg;
  kl_mbist_elem_t                      start_elem;
  logic                                start_next_valid;
  kl_mbist_bg_e                        start_next_bg;
  logic           [  ElemIdxWidth-1:0] start_next_index;
  kl_mbist_elem_t                      start_next_elem;

  // Successor of the next element
  logic           [NumBackgrounds-1:0] succ_bg_onehot;
  logic                                succ_valid;
  kl_mbist_bg_e                        succ_bg;
  logic           [  ElemIdxWidth-1:0] succ_index;
  kl_mbist_elem_t                      succ_elem;

  // Element that begins at the next edge
  kl_mbist_bg_e                        begin_bg;
  logic           [  ElemIdxWidth-1:0] begin_index;
  kl_mbist_elem_t                      begin_elem;

  // Steps inside an element
  logic                                op_more;
  logic                                word_more;
  logic                                pause_more;
  logic           [    OpIdxWidth-1:0] op_index_step;
  logic           [     AddrWidth-1:0] addr_step;
  logic                                enter;
  logic                                finish;

  // Decode the program length
  always_comb begin
    prog_empty = 1'b0;
    prog_last  = '0;
    if (cfg_i.prog == ProgUser) begin
      prog_empty = (cfg_i.prog_length == '0);
      if (cfg_i.prog_length > ProgLenWidth'(MaxElements)) begin
        prog_last = ElemIdxWidth'(MaxElements - 1);
      end else begin
        prog_last = ElemIdxWidth'(cfg_i.prog_length - ProgLenWidth'(1));
      end
    end else begin
      prog_empty = (builtin_length(cfg_i.prog) == 0);
      prog_last  = ElemIdxWidth'(builtin_length(cfg_i.prog) - 1);
    end
  end

  // Find the first two elements of a pass
  // Both sit at fixed indexes, so slot 0 needs no lookup of a variable index.
  assign start_bg_onehot  = lowest_bit(cfg_i.bg_mask);
  assign start_bg         = bg_index(start_bg_onehot);
  assign start_bg2_onehot = lowest_bit(bg_above(cfg_i.bg_mask, start_bg));
  assign start_elem       = fetch_element(cfg_i.prog, program_i, '0);

  always_comb begin
    if (prog_last != '0) begin
      start_next_valid = 1'b1;
      start_next_bg    = start_bg;
      start_next_index = ElemIdxWidth'(1);
      start_next_elem  = fetch_element(cfg_i.prog, program_i, ElemIdxWidth'(1));
    end else begin
      start_next_valid = |start_bg2_onehot;
      start_next_bg    = bg_index(start_bg2_onehot);
      start_next_index = '0;
      start_next_elem  = start_elem;
    end
  end

  // Look up the element after the next one
  // This depends on registers and the static configuration only, so it runs
  // beside the step decision instead of behind it.
  assign succ_bg_onehot = lowest_bit(bg_above(cfg_i.bg_mask, next_bg_q));

  always_comb begin
    if (next_index_q != last_elem_q) begin
      succ_valid = 1'b1;
      succ_bg    = next_bg_q;
      succ_index = next_index_q + ElemIdxWidth'(1);
    end else begin
      succ_valid = |succ_bg_onehot;
      succ_bg    = bg_index(succ_bg_onehot);
      succ_index = '0;
    end
  end

  assign succ_elem = fetch_element(cfg_i.prog, program_i, succ_index);

  // Select the element to begin
  assign begin_bg = pass_start_i ? start_bg : next_bg_q;
  assign begin_index = pass_start_i ? '0 : next_index_q;
  assign begin_elem = pass_start_i ? start_elem : next_elem_q;

  // Compare the position with the element's ends
  assign op_more = (op_q.tag.op != cur_last_op_q);
  assign word_more = (op_q.addr != addr_end_q);
  assign pause_more = |pause_count_q[PauseWidth-1:1];
  assign op_index_step = op_q.tag.op + OpIdxWidth'(1);
  assign addr_step = cur_down_q ? op_q.addr - AddrWidth'(1) : op_q.addr + AddrWidth'(1);

  // Step the engine
  always_comb begin
    state_d = state_q;
    op_d = '0;
    cur_down_d = cur_down_q;
    cur_last_op_d = cur_last_op_q;
    cur_ops_d = cur_ops_q;
    addr_end_d = addr_end_q;
    pause_count_d = pause_count_q;
    last_elem_d = last_elem_q;
    next_valid_d = next_valid_q;
    next_bg_d = next_bg_q;
    next_index_d = next_index_q;
    next_elem_d = next_elem_q;
    enter = 1'b0;
    finish = 1'b0;

    if (pass_start_i) begin
      last_elem_d = prog_last;
      next_valid_d = start_next_valid;
      next_bg_d = start_next_bg;
      next_index_d = start_next_index;
      next_elem_d = start_next_elem;
      // An abort in the start cycle ends the new pass at once, so that every
      // pass_start_i still gets its marker.
      if (prog_empty || start_bg_onehot == '0 || abort_i) begin
        finish = 1'b1;
      end else begin
        enter = 1'b1;
      end
    end else if (state_q != StIdle) begin
      if (abort_i || stop_i) begin
        finish = 1'b1;
      end else if (state_q == StMarch && op_more) begin
        op_d = op_q;
        op_d.tag.op = op_index_step;
        op_d.write = cur_ops_q[op_index_step].write;
        op_d.data = cur_ops_q[op_index_step].data;
      end else if (state_q == StMarch && word_more) begin
        op_d = op_q;
        op_d.addr = addr_step;
        op_d.tag.op = '0;
        op_d.write = cur_ops_q[0].write;
        op_d.data = cur_ops_q[0].data;
      end else if (state_q == StPause && pause_more) begin
        pause_count_d = pause_count_q - PauseWidth'(1);
      end else if (next_valid_q) begin
        enter = 1'b1;
        next_valid_d = succ_valid;
        next_bg_d = succ_bg;
        next_index_d = succ_index;
        next_elem_d = succ_elem;
      end else begin
        finish = 1'b1;
      end
    end

    // Begin an element with its first slot
    if (enter) begin
      cur_down_d = begin_elem.down;
      cur_last_op_d = OpIdxWidth'(begin_elem.count - OpCountWidth'(1));
      cur_ops_d = begin_elem.ops;
      addr_end_d = begin_elem.down ? '0 : last_addr_i;
      if (begin_elem.pause) begin
        state_d = StPause;
        pause_count_d = cfg_i.pause_cycles;
      end else begin
        state_d = StMarch;
        op_d.valid = 1'b1;
        op_d.mem = pass_mem_i;
        op_d.repaired = pass_repaired_i;
        op_d.write = begin_elem.ops[0].write;
        op_d.data = begin_elem.ops[0].data;
        op_d.addr = begin_elem.down ? last_addr_i : '0;
        op_d.tag.bg = begin_bg;
        op_d.tag.element = begin_index;
        op_d.tag.op = '0;
      end
    end

    // Send the pass-end marker
    if (finish) begin
      state_d   = StIdle;
      op_d.last = 1'b1;
      op_d.mem  = pass_mem_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      op_q <= '0;
      cur_down_q <= 1'b0;
      cur_last_op_q <= '0;
      cur_ops_q <= '0;
      addr_end_q <= '0;
      pause_count_q <= '0;
      last_elem_q <= '0;
      next_valid_q <= 1'b0;
      next_bg_q <= BgSolid;
      next_index_q <= '0;
      next_elem_q <= '0;
    end else begin
      state_q <= state_d;
      op_q <= op_d;
      cur_down_q <= cur_down_d;
      cur_last_op_q <= cur_last_op_d;
      cur_ops_q <= cur_ops_d;
      addr_end_q <= addr_end_d;
      pause_count_q <= pause_count_d;
      last_elem_q <= last_elem_d;
      next_valid_q <= next_valid_d;
      next_bg_q <= next_bg_d;
      next_index_q <= next_index_d;
      next_elem_q <= next_elem_d;
    end
  end

  assign op_o = op_q;

  // The assertions are disabled by the reset that also clears the flops.
  /* verilator lint_off SYNCASYNCNET */

  // One slot per cycle
  `KL_ASSERT(SlotEveryCycle_A, state_q == StMarch |-> op_o.valid && !op_o.last, clk_i, rst_ni)
  `KL_ASSERT(PauseEmpty_A, state_q == StPause |-> op_o == '0, clk_i, rst_ni)
  `KL_ASSERT(IdleNoSlot_A, state_q == StIdle |-> !op_o.valid, clk_i, rst_ni)
  `KL_ASSERT(SlotInRange_A, op_o.valid |-> op_o.addr <= last_addr_i && op_o.tag.op <= cur_last_op_q,
             clk_i, rst_ni)

  // One marker per pass
  `KL_ASSERT(StartWhenIdle_A, pass_start_i |-> state_q == StIdle, clk_i, rst_ni)
  `KL_ASSERT(StartLeavesIdle_A, state_q == StIdle && !pass_start_i |=> state_q == StIdle, clk_i,
             rst_ni)
  `KL_ASSERT(MarkerEndsPass_A, op_o.last |-> state_q == StIdle && !op_o.valid, clk_i, rst_ni)
  `KL_ASSERT(MarkerOnce_A, op_o.last |-> $past(state_q != StIdle || pass_start_i), clk_i, rst_ni)
  `KL_ASSERT(MarkerAlone_A, op_o.last |=> !op_o.last, clk_i, rst_ni)

  `KL_COVER(PauseToPause_C, state_q == StPause && !pause_more && next_valid_q && next_elem_q.pause,
            clk_i, rst_ni)
  `KL_COVER(StopInPause_C, state_q == StPause && stop_i, clk_i, rst_ni)
  `KL_COVER(AbortAtStart_C, pass_start_i && abort_i, clk_i, rst_ni)

  /* verilator lint_on SYNCASYNCNET */

endmodule
