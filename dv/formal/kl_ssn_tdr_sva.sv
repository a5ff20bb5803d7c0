// Concurrent copies of the TDR engine and response order proofs

`include "kl_assert.svh"

// TDR engine transfers and port timing
module kl_ssn_tdr_sva
  import kl_ssn_pkg::*;
(
    input logic                                  tck_i,
    input logic                                  rst_ni,
    input logic                                  job_valid_i,
    input kl_ssn_job_t                           job_i,
    input logic                                  hold_i,
    input logic                                  idle_o,
    input logic                                  seed_update_o,
    input logic                                  seed_free_o,
    input logic                                  cmd_start_o,
    input logic                                  rsp_valid_o,
    input kl_ssn_rsp_t                           rsp_o,
    input logic                                  rsp_ready_i,
    input logic             [      GapWidth-1:0] gap_i,
    input kl_ssn_tdr_port_t                      chip_i,
    input kl_ssn_tdr_port_t                      inst_o,
    input logic                                  inst_tdo_i,
    input logic                                  own_q,
    input kl_ssn_tdr_port_t                      port_q,
    input logic                                  decide,
    input logic                                  give_up,
    input logic                                  old_q
);

  localparam int unsigned ShiftWidth = TdrIdxWidth;
  localparam logic [ShiftWidth-1:0] LastShift = ShiftWidth'(TdrWidth);
  localparam logic [ShiftWidth-1:0] SeedPendingBit = ShiftWidth'(0);
  localparam logic [ShiftWidth-1:0] SeedLevelMsb = ShiftWidth'(FifoLevelWidth + 2);
  localparam logic [ShiftWidth-1:0] AccessPendingBit = ShiftWidth'(32);

  // Arm the checks at the first edge in reset, and the edge check one edge on
  // The flags start from their declared values, because a reset would
  // clear them.
  /* verilator lint_off PROCASSINIT */
  logic armed_q = 1'b0;
  logic edges_armed_q = 1'b0;
  logic tick = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge tck_i) begin
    if (!rst_ni) armed_q <= 1'b1;
    edges_armed_q <= armed_q;
  end

  // Note the presented job
  // A seed_free_o while a seed is updated only confirms that seed, so the
  // presented job stays.
  logic        updated_q;
  logic        taken;
  logic        prev_valid_q;
  logic        prev_taken_q;
  logic        prev_idle_q;
  logic        prev_hold_q;
  logic        prev_rst_q;
  kl_ssn_job_t prev_job_q;

  assign taken = seed_update_o || (seed_free_o && !updated_q) || cmd_start_o;

  always_ff @(posedge tck_i) begin
    updated_q    <= rst_ni && (seed_update_o || (updated_q && !seed_free_o));
    prev_valid_q <= job_valid_i;
    prev_taken_q <= taken;
    prev_idle_q  <= idle_o;
    prev_hold_q  <= hold_i;
    prev_rst_q   <= rst_ni;
    prev_job_q   <= job_i;
  end

  // Follow the transfers as the instance sees them
  logic                    open_q;
  logic                    seed_q;
  logic [  ShiftWidth-1:0] shifts_q;
  logic                    pending_q;
  logic                    full_q;
  logic [    TdrWidth-1:0] shifted_q;
  logic                    ended_q;
  logic [    GapWidth-1:0] gap_q;
  logic [      GapWidth:0] since_q;
  logic                    due_q;
  logic                    due_seed_q;
  logic                    shift_edge;
  logic                    end_edge;
  logic [      GapWidth:0] gap_min;
  logic [  ShiftWidth-1:0] pending_bit;
  // The reserved bits of the access command go unchecked
  /* verilator lint_off UNUSEDSIGNAL */
  kl_ssn_access_cmd_t      access_cmd;
  /* verilator lint_on UNUSEDSIGNAL */

  assign shift_edge = open_q && shifts_q < LastShift;
  assign end_edge = open_q && shifts_q == LastShift;
  assign gap_min = gap_q == '0 ? (GapWidth + 1)'(1) : {1'b0, gap_q};
  assign pending_bit = seed_q ? SeedPendingBit : AccessPendingBit;
  assign access_cmd = kl_ssn_access_cmd_t'(shifted_q);

  always_ff @(posedge tck_i) begin
    if (since_q <= (GapWidth + 1)'(255)) since_q <= since_q + 1'b1;

    if (!rst_ni) begin
      open_q  <= 1'b0;
      ended_q <= 1'b0;
      since_q <= '0;
      due_q   <= 1'b0;
    end else if (own_q) begin
      if (inst_o.capture_dr) begin
        open_q    <= 1'b1;
        seed_q    <= inst_o.sel_seed;
        shifts_q  <= '0;
        pending_q <= 1'b0;
        full_q    <= 1'b0;
        shifted_q <= '0;
      end
      if (shift_edge) begin
        shifts_q            <= shifts_q + 1'b1;
        shifted_q[shifts_q[5:0]] <= inst_o.tdi;
        if (shifts_q == pending_bit) pending_q <= inst_tdo_i;
        if (seed_q && shifts_q == SeedLevelMsb) full_q <= inst_tdo_i;
        if (shifts_q == pending_bit && !inst_tdo_i) due_q <= 1'b0;
      end
      if (decide && give_up && old_q) due_q <= 1'b0;
      if (end_edge) begin
        open_q  <= 1'b0;
        ended_q <= 1'b1;
        gap_q   <= gap_i;
        since_q <= '0;
        if (inst_o.update_dr) begin
          due_q      <= 1'b1;
          due_seed_q <= seed_q;
        end
      end
    end
  end

  // Check the presented job
  logic job_kept;
  logic update_seed;
  logic update_access;

  assign job_kept = prev_rst_q && prev_valid_q && !prev_taken_q && !(prev_hold_q && prev_idle_q);
  assign update_seed = own_q && inst_o.update_dr && seed_q;
  assign update_access = own_q && inst_o.update_dr && !seed_q;

  /* verilator lint_off SYNCASYNCNET */

  `KL_ASSERT(JobKept_A, rst_ni && job_kept |-> job_valid_i && job_i == prev_job_q, tck_i, armed_q)

  // Drive one TAP state and one select at a time
  `KL_ASSERT(OneState_A, own_q |-> $onehot0({inst_o.capture_dr, inst_o.shift_dr, inst_o.update_dr}),
             tck_i, armed_q)
  `KL_ASSERT(OneSelect_A, own_q |-> !(inst_o.sel_seed && inst_o.sel_access), tck_i, armed_q)

  // Capture between transfers after the gap, and the same TDR after an
  // update until a capture of it shows PENDING 0 or the item is given up
  `KL_ASSERT(CaptureBetween_A, own_q && inst_o.capture_dr |-> !open_q
             && (inst_o.sel_seed || inst_o.sel_access), tck_i, armed_q)
  `KL_ASSERT(CaptureGap_A, own_q && inst_o.capture_dr && ended_q |-> since_q + 1'b1 >= gap_min,
             tck_i, armed_q)
  `KL_ASSERT(CaptureDue_A, own_q && inst_o.capture_dr && due_q |-> inst_o.sel_seed == due_seed_q,
             tck_i, armed_q)

  // Shift 64 bits of the captured TDR without a break, then end
  `KL_ASSERT(ShiftRun_A, own_q && shift_edge |-> inst_o.shift_dr && inst_o.sel_seed == seed_q
             && inst_o.sel_access == !seed_q, tck_i, armed_q)
  `KL_ASSERT(TransferEnd_A, own_q && end_edge |-> !inst_o.capture_dr && !inst_o.shift_dr
             && inst_o.sel_seed == seed_q && inst_o.sel_access == !seed_q, tck_i, armed_q)
  `KL_ASSERT(NoStateBetween_A, own_q && !open_q |-> !inst_o.shift_dr && !inst_o.update_dr, tck_i,
             armed_q)

  // Update only after a capture that showed PENDING 0, and room in the FIFO
  // for a seed, with the value of the job presented up to the update
  `KL_ASSERT(UpdateClear_A, own_q && inst_o.update_dr |-> end_edge && !pending_q
             && !(seed_q && full_q), tck_i, armed_q)
  `KL_ASSERT(UpdateSeed_A, update_seed |-> prev_valid_q && prev_job_q.kind == JobSeed
             && shifted_q == prev_job_q.data, tck_i, armed_q)
  `KL_ASSERT(UpdateAccess_A, update_access |-> prev_valid_q && prev_job_q.kind != JobSeed
             && access_cmd.valid && access_cmd.write == (prev_job_q.kind == JobWrite), tck_i,
             armed_q)
  `KL_ASSERT(UpdateAddress_A, update_access && prev_job_q.kind != JobCollect |->
             access_cmd.addr == prev_job_q.tag[RegAddrWidth-1:0], tck_i, armed_q)
  `KL_ASSERT(UpdateWriteData_A, update_access && prev_job_q.kind == JobWrite |->
             access_cmd.wdata == prev_job_q.data[31:0], tck_i, armed_q)
  `KL_ASSERT(UpdateGolden_A, update_access && prev_job_q.kind == JobCollect |->
             access_cmd.addr[RegAddrWidth-1:9] == LbistGoldenBase[RegAddrWidth-1:9]
             && access_cmd.addr[1:0] == 2'b00, tck_i, armed_q)

  // Hand the port over only between whole accesses, with the port idle
  `KL_ASSERT(HandOverBetween_A, rst_ni && $changed(own_q) |-> !open_q && !due_q && port_q == '0
             && $past(port_q) == '0, tck_i, armed_q)
  `KL_ASSERT(ChipPortIdle_A, rst_ni && !own_q |-> !open_q && port_q == '0, tck_i, armed_q)

  // Hand each response over unchanged, in the order made
  `KL_ASSERT(RspKept_A, rst_ni && rsp_valid_o && !rsp_ready_i |=> !rst_ni
             || (rsp_valid_o && rsp_o == $past(rsp_o)), tck_i, armed_q)

  // Go idle on the first edge in the network reset and stay idle through it
  `KL_ASSERT(ResetIdle_A, !rst_ni |=> inst_o == chip_i && port_q == '0 && !own_q, tck_i, armed_q)

  // Change the port only at rising edges of tck_i, apart from following
  // chip_i. The check is clocked by every edge of tck_i and every fall of
  // rst_ni, so a change between two of them shows as one.
  always @(posedge tck_i or negedge tck_i or negedge rst_ni) tick <= !tick;

  PortOnEdges_A :
  assert property (@(edge tick) disable iff (!edges_armed_q) !$rose(tck_i) |-> $stable(inst_o)
                   || (inst_o == chip_i && $past(inst_o == chip_i)))
  else $error("assertion %m failed");

  /* verilator lint_on SYNCASYNCNET */

endmodule

// Response order of a node
/* verilator lint_off DECLFILENAME */
module kl_ssn_order_sva
  import kl_ssn_pkg::*;
#(
    parameter int unsigned NodeIndex = 0
) (
    input logic         tck_i,
    input logic         rst_ni,
    input kl_ssn_word_t ring_i,
    input kl_ssn_word_t ring_o,
    input logic         rsp_take,
    input logic         config_write,
    input logic         flush_write,
    input kl_ssn_rsp_t  rsp,
    input kl_ssn_rsp_t  rsp_d
);

  localparam logic [AddrWidth-1:0] NodeAddr = AddrWidth'(NodeIndex);
  localparam logic [MaxNodes-1:0] OtherBits = ~(MaxNodes'(1) << NodeIndex);
  localparam logic [2:0] LastWord = 3'd5;

  kl_ssn_header_t header_in;
  kl_ssn_header_t header_out;
  logic take;
  kl_ssn_rsp_t taken;
  logic ours;
  logic offered;
  logic free_now;
  logic [1:0] data_idx;
  logic [WordWidth-1:0] expect_word;

  // Follow every response the node takes into its response register
  // The engine's ERROR leaves labelled with the node's index.
  logic held_q;
  kl_ssn_rsp_t expect_q;
  logic out_q;
  logic [2:0] out_word_q;
  logic must_q;
  logic [1:0] taken_count_q;
  logic [1:0] sent_count_q;
  logic [MaxNodes-1:0] credit_in_q;

  assign header_in = kl_ssn_header_t'(ring_i.data);
  assign header_out = kl_ssn_header_t'(ring_o.data);
  assign take = rsp_take || config_write || flush_write;

  always_comb begin
    taken = rsp_d;
    if (rsp_take) begin
      taken = rsp;
      if (rsp.kind == KindError) taken.tag[AddrWidth-1:0] = NodeAddr;
    end
  end

  assign ours = ring_o.first && kl_ssn_is_response(header_out.kind) && header_out.addr == NodeAddr;
  assign free_now = !held_q || (out_q && out_word_q == LastWord);
  assign offered = ring_i.first && (header_in.addr == NodeAddr ? header_in.kind == KindEmpty
                   || kl_ssn_is_request(header_in.kind) : header_in.kind == KindEmpty
                   && header_in.addr == AddrHost);
  assign data_idx = 2'(out_word_q - 3'd2);
  assign expect_word = out_word_q == 3'd1 ? expect_q.tag :
      expect_q.data[WordWidth*data_idx+:WordWidth];

  always_ff @(posedge tck_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q        <= 1'b0;
      out_q         <= 1'b0;
      must_q        <= 1'b0;
      taken_count_q <= '0;
      sent_count_q  <= '0;
      out_word_q    <= '0;
      credit_in_q   <= '0;
    end else begin
      credit_in_q <= header_in.credit;
      must_q      <= held_q && !out_q && offered;
      if (out_q) begin
        out_word_q <= out_word_q + 3'd1;
        if (out_word_q == LastWord) begin
          out_q  <= 1'b0;
          held_q <= 1'b0;
        end
      end
      if (ours) begin
        out_q        <= 1'b1;
        out_word_q   <= 3'd1;
        sent_count_q <= sent_count_q + 1'b1;
      end
      if (take) begin
        held_q        <= 1'b1;
        taken_count_q <= taken_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge tck_i) begin
    if (take) expect_q <= taken;
  end

  /* verilator lint_off SYNCASYNCNET */

  // Take a response only once the last one has left, so none is lost
  `KL_ASSERT(TakeWhenFree_A, take |-> free_now, tck_i, rst_ni)

  // Send each response once, in a whole slot, in the order taken
  `KL_ASSERT(SendHeld_A, ours |-> held_q && !out_q && sent_count_q + 1'b1 == taken_count_q,
             tck_i, rst_ni)
  `KL_ASSERT(SendKind_A, ours |-> header_out.kind == expect_q.kind
             && (header_out.credit & OtherBits) == (credit_in_q & OtherBits), tck_i, rst_ni)
  `KL_ASSERT(SendWords_A, out_q |-> !ring_o.first && ring_o.data == expect_word, tck_i, rst_ni)

  // Fill the first slot that the node may use
  `KL_ASSERT(SendFirstSlot_A, must_q |-> ours, tck_i, rst_ni)

  /* verilator lint_on SYNCASYNCNET */

endmodule
/* verilator lint_on DECLFILENAME */
