// March engine slot order proof

module kl_fv_mbist_march
  import kl_mbist_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   pass_start_i,
    input logic [MemIdxWidth-1:0] pass_mem_i,
    input logic                   pass_repaired_i,
    input logic                   abort_i,
    input logic                   stop_i
);

  kl_mbist_cfg_t cfg;
  kl_mbist_elem_t [MaxElements-1:0] user_program;
  logic [AddrWidth-1:0] last_addr;
  kl_mbist_bg_e track_bg;
  logic [ElemIdxWidth-1:0] track_elem;
  logic [AddrWidth-1:0] track_word;
  logic [OpIdxWidth-1:0] track_op;
  logic init_q = 1'b1;

  // Start in reset and hold a free configuration, program and tracked slot
  always_ff @(posedge clk_i) begin
    init_q       <= 1'b0;
    cfg          <= cfg;
    user_program <= user_program;
    last_addr    <= last_addr;
    track_bg     <= track_bg;
    track_elem   <= track_elem;
    track_word   <= track_word;
    track_op     <= track_op;
  end

  // Element k of the program and the number of elements
  function automatic kl_mbist_elem_t element(input logic [ElemIdxWidth-1:0] index);
    kl_mbist_elem_t elem;
    if (cfg.prog == ProgUser) begin
      elem = user_program[index];
    end else begin
      elem = builtin_element(cfg.prog, index);
    end
    return elem;
  endfunction

  logic [ProgLenWidth-1:0] length;

  assign length = (cfg.prog == ProgUser) ? cfg.prog_length : ProgLenWidth'(builtin_length(
      cfg.prog
  ));

  // Keep to a legal configuration, as the START check does
  always_comb begin
    if (init_q) assume (!rst_ni);
    assume (cfg.prog <= ProgUser);
    assume (cfg.bg_mask != '0);
    assume (cfg.pause_cycles != '0);
    assume (last_addr != '0);
    if (cfg.prog == ProgUser) begin
      assume (cfg.prog_length != '0 && cfg.prog_length <= ProgLenWidth'(MaxElements));
      for (int k = 0; k < MaxElements; k++) begin
        if (k < int'(cfg.prog_length) && !user_program[k].pause) begin
          assume (user_program[k].count != '0 && user_program[k].count <= OpCountWidth'(MaxOps));
        end
      end
    end
  end

  kl_mbist_op_t op;

  kl_mbist_march dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg),
      .program_i      (user_program),
      .pass_start_i   (pass_start_i),
      .pass_mem_i     (pass_mem_i),
      .pass_repaired_i(pass_repaired_i),
      .last_addr_i    (last_addr),
      .abort_i        (abort_i),
      .stop_i         (stop_i),
      .op_o           (op)
  );

  // Reference sequence of a pass
  // Each cycle of a pass is a slot of one operation, a pause slot, or the
  // marker. Backgrounds run in ascending order, elements in program order,
  // words in the element's order and operations in element order.
  typedef enum logic [1:0] {
    RefIdle   = 2'd0,
    RefSlot   = 2'd1,
    RefPause  = 2'd2,
    RefMarker = 2'd3
  } ref_e;

  ref_e ref_q;
  ref_e ref_d;
  kl_mbist_bg_e bg_q;
  kl_mbist_bg_e bg_d;
  logic [ElemIdxWidth-1:0] elem_q;
  logic [ElemIdxWidth-1:0] elem_d;
  logic [AddrWidth-1:0] step_q;
  logic [AddrWidth-1:0] step_d;
  logic [OpIdxWidth-1:0] op_index_q;
  logic [OpIdxWidth-1:0] op_index_d;
  logic [PauseWidth-1:0] pause_q;
  logic [PauseWidth-1:0] pause_d;
  logic [MemIdxWidth-1:0] mem_q;
  logic repaired_q;
  logic open_q;
  logic cut;
  logic cut_q;
  logic [1:0] hits_q;
  logic hit;
  logic tracked;
  kl_mbist_elem_t current;
  kl_mbist_elem_t following;
  kl_mbist_op_t expected;
  logic last_element;
  logic higher_bg;
  kl_mbist_bg_e higher;
  logic advance;

  // Follow the pass protocol of the controller
  // A pass starts only after the marker of the one before, and its memory
  // and mode hold until its marker.
  always_comb begin
    if (pass_start_i) assume (!open_q);
    if (open_q) assume (pass_mem_i == mem_q && pass_repaired_i == repaired_q);
  end

  assign current = element(elem_q);
  assign last_element = ProgLenWidth'(elem_q) + ProgLenWidth'(1) == length;

  // Find the next selected background
  always_comb begin
    higher_bg = 1'b0;
    higher = BgSolid;
    for (int b = NumBackgrounds - 1; b >= 0; b--) begin
      if (b > int'(bg_q) && cfg.bg_mask[b]) begin
        higher_bg = 1'b1;
        higher = kl_mbist_bg_e'(b);
      end
    end
  end

  // Expect the slot of the reference position
  always_comb begin
    expected = '0;
    if (ref_q == RefSlot) begin
      expected.valid = 1'b1;
      expected.mem = mem_q;
      expected.repaired = repaired_q;
      expected.write = current.ops[op_index_q].write;
      expected.data = current.ops[op_index_q].data;
      expected.addr = current.down ? last_addr - step_q : step_q;
      expected.tag.bg = bg_q;
      expected.tag.element = elem_q;
      expected.tag.op = op_index_q;
    end else if (ref_q == RefMarker) begin
      expected.last = 1'b1;
      expected.mem  = mem_q;
    end
  end

  // An abort ends a pass at its start, and an abort or stop ends a running
  // pass, unless its marker is on the bus already.
  assign cut = (pass_start_i && abort_i) ||
      (!pass_start_i && ref_q inside {RefSlot, RefPause} && (abort_i || stop_i));

  // Step the reference position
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
        if (cfg.bg_mask[b]) bg_d = kl_mbist_bg_e'(b);
      end
      elem_d = '0;
      advance = 1'b1;
      following = element('0);
    end else if (cut) begin
      ref_d = RefMarker;
    end else if (ref_q == RefSlot) begin
      if (OpCountWidth'(op_index_q) + OpCountWidth'(1) < current.count) begin
        op_index_d = op_index_q + 1'b1;
      end else if (step_q < last_addr) begin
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

    // Move to the next element, or the first one of the next background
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
        pause_d = cfg.pause_cycles;
      end else begin
        ref_d = RefSlot;
      end
    end

    if (pass_start_i && abort_i) begin
      ref_d = RefMarker;
    end
  end

  assign tracked = cfg.bg_mask[track_bg] && ProgLenWidth'(track_elem) < length && !element(
      track_elem
  ).pause && track_word <= last_addr && OpCountWidth'(track_op) < element(
      track_elem
  ).count;
  assign hit = op.valid && op.tag.bg == track_bg && op.tag.element == track_elem &&
      op.addr == track_word && op.tag.op == track_op;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_q      <= RefIdle;
      bg_q       <= BgSolid;
      elem_q     <= '0;
      step_q     <= '0;
      op_index_q <= '0;
      pause_q    <= '0;
      mem_q      <= '0;
      repaired_q <= 1'b0;
      open_q     <= 1'b0;
      cut_q      <= 1'b0;
      hits_q     <= '0;
    end else begin
      ref_q      <= ref_d;
      bg_q       <= bg_d;
      elem_q     <= elem_d;
      step_q     <= step_d;
      op_index_q <= op_index_d;
      pause_q    <= pause_d;
      cut_q      <= cut;
      if (pass_start_i) begin
        mem_q      <= pass_mem_i;
        repaired_q <= pass_repaired_i;
        open_q     <= 1'b1;
        hits_q     <= '0;
      end else begin
        if (op.last) open_q <= 1'b0;
        if (hit && hits_q != '1) hits_q <= hits_q + 1'b1;
      end
    end
  end

  // Place the tracked operation against the reference position
  // An operation lies before the position when its background, element, word
  // step and operation index compare lower in that order.
  logic [AddrWidth-1:0] track_step;
  logic track_before;

  assign track_step = element(track_elem).down ? last_addr - track_word : track_word;

  always_comb begin
    track_before = 1'b0;
    if (track_bg != bg_q) begin
      track_before = track_bg < bg_q;
    end else if (track_elem != elem_q) begin
      track_before = track_elem < elem_q;
    end else if (ref_q == RefSlot) begin
      track_before = track_step < step_q || (track_step == step_q && track_op < op_index_q);
    end
  end

  // Keep the engine registers in step with the reference
  // These hold the induction, so that the proof is unbounded.
  localparam logic [1:0] EngineIdle = 2'd0;
  localparam logic [1:0] EngineMarch = 2'd1;
  localparam logic [1:0] EnginePause = 2'd2;

  logic [ElemIdxWidth-1:0] next_index;
  kl_mbist_elem_t next_elem;

  assign next_index = last_element ? '0 : elem_q + 1'b1;
  assign next_elem  = element(next_index);

  OpenWithReference_A :
  assert property (@(posedge clk_i) !rst_ni || open_q == (ref_q != RefIdle));

  EngineState_A :
  assert property (@(posedge clk_i)
      !rst_ni || (dut.state_q == (ref_q == RefSlot ? EngineMarch :
                                  ref_q == RefPause ? EnginePause : EngineIdle)));

  EngineElement_A :
  assert property (@(posedge clk_i)
      !rst_ni || ref_q != RefSlot ||
      (dut.cur_ops_q == current.ops && dut.cur_down_q == current.down &&
       dut.cur_last_op_q == OpIdxWidth'(current.count - 1'b1) &&
       dut.addr_end_q == (current.down ? '0 : last_addr)));

  EnginePause_A :
  assert property (@(posedge clk_i) !rst_ni || ref_q != RefPause || dut.pause_count_q == pause_q);

  EngineNext_A :
  assert property (@(posedge clk_i)
      !rst_ni || !(ref_q inside {RefSlot, RefPause}) ||
      (ProgLenWidth'(dut.last_elem_q) + ProgLenWidth'(1) == length &&
       dut.next_valid_q == (!last_element || higher_bg) &&
       (!dut.next_valid_q ||
        (dut.next_index_q == next_index && dut.next_bg_q == (last_element ? higher : bg_q) &&
         dut.next_elem_q.pause == next_elem.pause && dut.next_elem_q.down == next_elem.down &&
         dut.next_elem_q.ops == next_elem.ops &&
         (next_elem.pause || dut.next_elem_q.count == next_elem.count)))));

  ReferenceInRange_A :
  assert property (@(posedge clk_i)
      !rst_ni || !(ref_q inside {RefSlot, RefPause}) ||
      (cfg.bg_mask[bg_q] && ProgLenWidth'(elem_q) < length &&
       (ref_q == RefPause) == current.pause &&
       (ref_q == RefPause ? pause_q != '0 :
                            step_q <= last_addr && OpCountWidth'(op_index_q) < current.count)));

  TrackedCount_A :
  assert property (@(posedge clk_i)
      !rst_ni || (ref_q inside {RefSlot, RefPause} && hits_q == 2'(tracked && track_before)) ||
      (ref_q == RefMarker && !cut_q && hits_q == 2'(tracked)) ||
      (ref_q inside {RefMarker, RefIdle} && cut_q && hits_q <= 2'd1) ||
      (ref_q == RefIdle && hits_q <= 2'd1));

  // Issue the slots of the reference sequence, one per cycle outside the pauses
  SlotSequence_A :
  assert property (@(posedge clk_i) !rst_ni || op == expected);

  // Apply the tracked operation once in a pass, and before the marker of a whole pass
  TrackedOnce_A :
  assert property (@(posedge clk_i) !rst_ni || !hit || (tracked && hits_q == '0));

  TrackedApplied_A :
  assert property (@(posedge clk_i) !rst_ni || !(op.last && !cut_q && tracked) || hits_q == 2'd1);

  // Send one marker per pass, in the cycle after an abort or stop
  MarkerOnce_A :
  assert property (@(posedge clk_i) !rst_ni || !op.last || (open_q && !op.valid));

  MarkerAfterCut_A :
  assert property (@(posedge clk_i) !rst_ni || !cut_q || op.last);

  IdleBus_A :
  assert property (@(posedge clk_i) !rst_ni || open_q || op == '0);

endmodule
