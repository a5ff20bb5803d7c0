// TDR engine port proof

`ifdef KL_FV_STEP

// Hold every input for one solver step
// read_slang has no global clocking, so the edge task reads this module with
// read_verilog and the harness below instantiates it.
module kl_fv_ssn_step (
    input      [15:0] d_i,
    output reg [15:0] q_o,
    output reg        first_o
);

  initial first_o = 1'b1;

  always @($global_clock) begin
    q_o     <= d_i;
    first_o <= 1'b0;
  end

endmodule

`else

module kl_fv_ssn_tdr
  import kl_ssn_pkg::*;
(
    input logic                                  tck_i,
    input logic                                  rst_ni,
    input logic                                  ssn_en_i,
    input logic                                  job_valid_i,
    input kl_ssn_job_t                           job_i,
    input logic                                  rsp_ready_i,
    input logic                                  hold_i,
    input logic             [WaitLimitWidth-1:0] wait_limit_i,
    input logic             [      GapWidth-1:0] gap_i,
    input kl_ssn_tdr_port_t                      chip_i,
    input logic                                  inst_tdo_i
);

  localparam int unsigned ShiftWidth = TdrIdxWidth;
  localparam logic [ShiftWidth-1:0] LastShift = ShiftWidth'(TdrWidth);
  localparam logic [GapWidth-1:0] SeedDecide = GapWidth'(53);
  localparam logic [GapWidth-1:0] AccessDecide = GapWidth'(52);

  // Status bits the engine must check
  localparam int unsigned SeedPendingBit = 0;
  localparam int unsigned SeedLevelMsb = FifoLevelWidth + 2;
  localparam int unsigned AccessPendingBit = 32;

  // Engine phases
  localparam logic [1:0] PhaseIdle = 2'd0;
  localparam logic [1:0] PhaseCapture = 2'd1;
  localparam logic [1:0] PhaseShift = 2'd2;
  localparam logic [1:0] PhaseUpdate = 2'd3;

  logic                    init_q = 1'b1;
  logic                    rst_n;
  logic                    tdr_rst_sync_n;
  logic                    seed_update;
  logic                    seed_free;
  logic                    cmd_start;
  logic                    idle;
  kl_ssn_tdr_port_t        inst;

  // Start in reset
  always_ff @(posedge tck_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_ni);
  end

  // Make the resets as kl_ssn_top does, with test_en_i low
  kl_rst_sync u_rst_sync (
      .clk_i    (tck_i),
      .rst_ni   (rst_ni),
      .test_en_i(1'b0),
      .rst_no   (rst_n)
  );

  kl_sync #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_tdr_rst_sync (
      .clk_i (tck_i),
      .rst_ni(1'b1),
      .d_i   (rst_ni),
      .q_o   (tdr_rst_sync_n)
  );

  kl_ssn_tdr dut (
      .tck_i        (tck_i),
      .rst_ni       (rst_n),
      .tdr_rst_ni   (tdr_rst_sync_n),
      .ssn_en_i     (ssn_en_i),
      .job_valid_i  (job_valid_i),
      .job_i        (job_i),
      .seed_update_o(seed_update),
      .seed_free_o  (seed_free),
      .cmd_start_o  (cmd_start),
      .cmd_done_o   (),
      .rsp_valid_o  (),
      .rsp_o        (),
      .rsp_ready_i  (rsp_ready_i),
      .hold_i       (hold_i),
      .idle_o       (idle),
      .wait_limit_i (wait_limit_i),
      .gap_i        (gap_i),
      .chip_i       (chip_i),
      .inst_o       (inst),
      .inst_tdo_i   (inst_tdo_i)
  );

  // Keep the reset synchronizers in step with each other
  always_comb begin
    if (!init_q) begin
      assert (!u_rst_sync.sync_q || u_rst_sync.meta_q);
      assert (!u_rst_sync.meta_q || u_tdr_rst_sync.meta_q);
      assert (!u_rst_sync.sync_q || u_tdr_rst_sync.sync_q);
    end
  end

`ifdef KL_FV_EDGES

  // Port timing against the solver's own steps
  // tck_i and rst_ni are free at every step, so the network reset can fall
  // anywhere between two edges.
  logic             first_step;
  logic [     15:0] step_in;
  logic [     15:0] step_q;
  logic             tck_step_q;
  kl_ssn_tdr_port_t inst_step_q;
  kl_ssn_tdr_port_t chip_step_q;
  logic             tck_rose;
  logic             reset_edge_q = 1'b0;

  assign step_in = {3'b000, tck_i, inst, chip_i};
  assign {tck_step_q, inst_step_q, chip_step_q} = step_q[12:0];
  assign tck_rose = tck_i && !tck_step_q;

  kl_fv_ssn_step u_step (
      .d_i    (step_in),
      .q_o    (step_q),
      .first_o(first_step)
  );

  // Note an edge that sampled the network reset
  always_ff @(posedge tck_i) reset_edge_q <= !rst_n;

  always_comb begin
    if (!first_step && !init_q) begin
      // Change the port only at rising edges of tck_i, apart from following chip_i
      if (!tck_rose) begin
        assert (inst == inst_step_q || (inst == chip_i && inst_step_q == chip_step_q));
      end

      // Go idle on the first edge in the reset and stay idle through it
      if (reset_edge_q) begin
        assert (inst == chip_i);
        assert (dut.port_q == '0 && !dut.own_q);
      end
    end
  end

`else

  // Node side: present a job until it is taken, change it only under hold_i
  // while idle. A seed_free_o while a seed is updated only confirms that
  // seed, so the presented job stays, as in kl_ssn_node.
  logic                   prev_valid_q = 1'b0;
  logic                   prev_taken_q;
  logic                   prev_idle_q;
  logic                   prev_hold_q;
  logic                   prev_rst_q;
  kl_ssn_job_t            prev_job_q;
  logic                   updated_q = 1'b0;

  always_ff @(posedge tck_i) begin
    prev_valid_q <= job_valid_i;
    prev_taken_q <= seed_update || (seed_free && !updated_q) || cmd_start;
    prev_idle_q  <= idle;
    prev_hold_q  <= hold_i;
    prev_rst_q   <= rst_n;
    prev_job_q   <= job_i;
    updated_q    <= rst_n && (seed_update || (updated_q && !seed_free));
  end

  always_comb begin
    if (!init_q && prev_rst_q && rst_n && prev_valid_q && !prev_taken_q
        && !(prev_hold_q && prev_idle_q)) begin
      assume (job_valid_i && job_i == prev_job_q);
    end
  end

  // Follow the transfers as the instance sees them
  // Status bit b shows on inst_tdo_i in the cycle that ends at shift edge
  // b + 1, and the value bit b on inst_o.tdi in the same cycle.
  logic                    own;
  logic                    open_q = 1'b0;
  logic                    seed_q;
  logic [  ShiftWidth-1:0] shifts_q;
  logic                    pending_q;
  logic                    full_q;
  logic [    TdrWidth-1:0] shifted_q;
  logic [    TdrWidth-1:0] load_q;
  logic                    ended_q = 1'b0;
  logic [    GapWidth-1:0] gap_q;
  logic [      GapWidth:0] since_q;
  logic                    due_q = 1'b0;
  logic                    due_seed_q;
  logic                    own_q;
  logic                    port_rst_q;
  kl_ssn_tdr_port_t        engine_port_q;
  logic                    shift_edge;
  logic                    end_edge;
  logic [      GapWidth:0] gap_min;
  kl_ssn_access_cmd_t      access_cmd;

  assign own = dut.own_q;
  assign shift_edge = open_q && shifts_q < LastShift;
  assign end_edge = open_q && shifts_q == LastShift;
  assign gap_min = gap_q == '0 ? (GapWidth + 1)'(1) : {1'b0, gap_q};
  assign access_cmd = kl_ssn_access_cmd_t'(shifted_q);

  always_ff @(posedge tck_i) begin
    own_q         <= own;
    engine_port_q <= dut.port_q;
    port_rst_q    <= rst_n;
    if (since_q <= (GapWidth + 1)'(255)) since_q <= since_q + 1'b1;

    if (init_q || !rst_n) begin
      open_q  <= 1'b0;
      ended_q <= 1'b0;
      since_q <= '0;
      due_q   <= 1'b0;
    end else if (own) begin
      if (inst.capture_dr) begin
        open_q    <= 1'b1;
        seed_q    <= inst.sel_seed;
        shifts_q  <= '0;
        pending_q <= 1'b0;
        full_q    <= 1'b0;
        shifted_q <= '0;
        load_q    <= dut.load_word;
      end
      if (shift_edge) begin
        shifts_q            <= shifts_q + 1'b1;
        shifted_q[shifts_q] <= inst.tdi;
        if (seed_q && shifts_q == ShiftWidth'(SeedPendingBit)) pending_q <= inst_tdo_i;
        if (seed_q && shifts_q == ShiftWidth'(SeedLevelMsb)) full_q <= inst_tdo_i;
        if (!seed_q && shifts_q == ShiftWidth'(AccessPendingBit)) pending_q <= inst_tdo_i;
        if (shifts_q == ShiftWidth'(seed_q ? SeedPendingBit : AccessPendingBit) && !inst_tdo_i) begin
          due_q <= 1'b0;
        end
      end
      if (dut.decide && dut.give_up && dut.old_q) due_q <= 1'b0;
      if (end_edge) begin
        open_q  <= 1'b0;
        ended_q <= 1'b1;
        gap_q   <= gap_i;
        since_q <= '0;
        if (inst.update_dr) begin
          due_q      <= 1'b1;
          due_seed_q <= seed_q;
        end
      end
    end
  end

  // Check the transfers
  always_comb begin
    if (!init_q && own) begin
      // Drive one TAP state and one select at a time
      assert (2'(inst.capture_dr) + 2'(inst.shift_dr) + 2'(inst.update_dr) <= 2'd1);
      assert (!(inst.sel_seed && inst.sel_access));

      // Capture only between transfers, after the gap, one select, and
      // the same TDR again after an update until a capture of it shows
      // PENDING 0 or the engine gives the item up
      if (inst.capture_dr) begin
        assert (!open_q);
        assert (inst.sel_seed || inst.sel_access);
        assert (!ended_q || since_q + 1'b1 >= gap_min);
        assert (!due_q || inst.sel_seed == due_seed_q);
      end

      // Shift 64 bits of the captured TDR without a break
      if (shift_edge) begin
        assert (inst.shift_dr && inst.sel_seed == seed_q && inst.sel_access == !seed_q);
      end

      // End with an update of the same TDR or with none
      if (end_edge) begin
        assert (!inst.capture_dr && !inst.shift_dr);
        assert (inst.sel_seed == seed_q && inst.sel_access == !seed_q);
      end

      // Drive no TAP state outside a transfer
      if (!open_q) assert (!inst.shift_dr && !inst.update_dr);

      // Update only after a capture that showed PENDING 0, and room in the
      // FIFO for a seed, with the value of the job presented up to the
      // update. The job of the cycle before is used, because a network
      // reset in the update cycle clears the node but not the update.
      if (inst.update_dr) begin
        assert (end_edge);
        assert (!pending_q);
        assert (prev_valid_q && (prev_job_q.kind == JobSeed) == seed_q);
        if (seed_q) begin
          assert (!full_q);
          assert (shifted_q == prev_job_q.data);
        end else begin
          assert (access_cmd.valid);
          assert (access_cmd.write == (prev_job_q.kind == JobWrite));
          if (prev_job_q.kind == JobCollect) begin
            assert (access_cmd.addr[RegAddrWidth-1:9] == LbistGoldenBase[RegAddrWidth-1:9]);
            assert (access_cmd.addr[1:0] == 2'b00);
          end else begin
            assert (access_cmd.addr == prev_job_q.tag[RegAddrWidth-1:0]);
          end
          if (prev_job_q.kind == JobWrite) assert (access_cmd.wdata == prev_job_q.data[31:0]);
        end
      end
    end

    // Hand the port over only between whole accesses, with the port idle
    if (!init_q && port_rst_q && own != own_q) begin
      assert (!open_q && !due_q);
      assert (dut.port_q == '0 && engine_port_q == '0);
    end
    if (!init_q && rst_n && !own) begin
      assert (!open_q);
      assert (dut.port_q == '0);
    end
  end

  // Hand each response over unchanged, in the order made
  logic                    rsp_valid;
  kl_ssn_rsp_t             rsp;
  logic                    wait_q = 1'b0;
  kl_ssn_rsp_t             wait_rsp_q;

  assign rsp_valid = dut.rsp_valid_o;
  assign rsp = dut.rsp_o;

  always_ff @(posedge tck_i) begin
    wait_q     <= !init_q && rst_n && rsp_valid && !rsp_ready_i;
    wait_rsp_q <= rsp;
  end

  always_comb begin
    if (!init_q && rst_n && wait_q) assert (rsp_valid && rsp == wait_rsp_q);
  end

  // Tie the follower to the engine
  logic [GapWidth-1:0] decide_step;
  logic [GapWidth-1:0] status_step;
  logic [TdrWidth-1:0] shift_mask;
  kl_ssn_access_cmd_t  load_access;
  logic [6:0]          collect_last;

  assign collect_last = {prev_job_q.tag[11:6], 1'b1};

  assign load_access = kl_ssn_access_cmd_t'(load_q);

  assign decide_step = dut.xfer_seed_q ? SeedDecide : AccessDecide;
  assign status_step = dut.step_q > decide_step ? decide_step : dut.step_q;
  assign shift_mask = {TdrWidth{1'b1}} >> dut.step_q;

  always_comb begin
    if (!init_q && rst_n) begin
      assert (u_tdr_rst_sync.sync_q);
      assert (!(dut.seed_out_q && dut.acc_out_q));
      if (!dut.own_q) assert (dut.phase_q == PhaseIdle);

      // Phase and step against the edges seen
      if (open_q) begin
        assert (own);
        assert (dut.xfer_seed_q == seed_q);
        if (shifts_q < LastShift) begin
          assert (dut.phase_q == PhaseShift && dut.step_q == GapWidth'(shifts_q));
        end else begin
          assert (dut.phase_q == PhaseUpdate && shifts_q == LastShift);
        end
      end else begin
        assert (dut.phase_q == PhaseIdle || dut.phase_q == PhaseCapture);
      end

      // Port flops against the phase
      case (dut.phase_q)
        PhaseIdle: assert (dut.port_q == '0);
        PhaseCapture: begin
          assert (dut.port_q.capture_dr && !dut.port_q.shift_dr && !dut.port_q.update_dr);
          assert (dut.port_q.sel_seed == dut.xfer_seed_q);
          assert (dut.port_q.sel_access == !dut.xfer_seed_q);
        end
        PhaseShift: begin
          assert (dut.port_q.shift_dr && !dut.port_q.capture_dr && !dut.port_q.update_dr);
          assert (dut.port_q.sel_seed == dut.xfer_seed_q);
          assert (dut.port_q.sel_access == !dut.xfer_seed_q);
          if (dut.new_q) assert (dut.port_q.tdi == load_q[dut.step_q]);
        end
        default: begin
          assert (!dut.port_q.shift_dr && !dut.port_q.capture_dr);
          assert (dut.port_q.update_dr == dut.go_q);
          assert (dut.port_q.sel_seed == dut.xfer_seed_q);
          assert (dut.port_q.sel_access == !dut.xfer_seed_q);
        end
      endcase
      if (dut.phase_q == PhaseShift && dut.step_q <= decide_step) assert (!dut.go_q);
      if (dut.phase_q == PhaseShift) assert (dut.step_q < GapWidth'(TdrWidth));
      if (dut.phase_q == PhaseUpdate) assert (dut.step_q == GapWidth'(TdrWidth));

      // Captured status bits against the engine's shift register
      if (open_q && seed_q && dut.step_q > GapWidth'(SeedPendingBit)) begin
        assert (pending_q == dut.shift_q[TdrWidth-status_step+SeedPendingBit]);
      end
      if (open_q && seed_q && dut.step_q > GapWidth'(SeedLevelMsb)) begin
        assert (full_q == dut.shift_q[TdrWidth-status_step+SeedLevelMsb]);
      end
      if (open_q && !seed_q && dut.step_q > GapWidth'(AccessPendingBit)) begin
        assert (pending_q == dut.shift_q[TdrWidth-status_step+AccessPendingBit]);
      end
      if (open_q && dut.go_q) begin
        assert (dut.new_q && !pending_q && !(seed_q && full_q));
        assert (seed_q ? dut.seed_out_q : dut.acc_out_q);
      end

      // Shifted bits against the loaded word
      if (open_q && dut.new_q) begin
        assert (((shifted_q ^ load_q) & ~({TdrWidth{1'b1}} << shifts_q)) == '0);
        if (dut.phase_q == PhaseShift) begin
          assert (((dut.shift_q ^ (load_q >> dut.step_q)) & shift_mask) == '0);
        end
      end

      // Gap countdown against the edges since the last transfer ended
      assert (since_q <= (GapWidth + 1)'(256));
      if (dut.phase_q == PhaseIdle) begin
        if (!ended_q) begin
          assert (dut.step_q == '0);
        end else begin
          assert (dut.step_q == (since_q >= {1'b0, gap_q} ? '0 : gap_q - GapWidth'(since_q)));
        end
      end
      if (dut.phase_q == PhaseCapture && ended_q) assert (since_q + 1'b1 >= gap_min);

      // Presented job against the word loaded at the capture, until the
      // decision gives the new item up
      if (open_q && dut.new_q && (dut.go_q || dut.step_q <= decide_step)) begin
        assert (prev_rst_q && prev_valid_q && !prev_taken_q && !(prev_hold_q && prev_idle_q));
        if (seed_q) begin
          assert (prev_job_q.kind == JobSeed && load_q == prev_job_q.data);
        end else begin
          assert (prev_job_q.kind != JobSeed);
          assert (load_access.valid && load_access.write == (prev_job_q.kind == JobWrite));
          if (prev_job_q.kind == JobCollect) begin
            assert (load_access.addr[RegAddrWidth-1:9] == LbistGoldenBase[RegAddrWidth-1:9]);
            assert (load_access.addr[1:0] == 2'b00);
          end else begin
            assert (load_access.addr == prev_job_q.tag[RegAddrWidth-1:0]);
          end
          if (prev_job_q.kind == JobWrite) assert (load_access.wdata == prev_job_q.data[31:0]);
        end
      end
      if (dut.read_q != '0 || dut.acc_out_q || dut.sent_all_q) begin
        assert (!dut.seed_out_q);
        assert (prev_rst_q && prev_valid_q && prev_job_q.kind != JobSeed && !prev_idle_q);
        if (prev_job_q.kind != JobCollect) begin
          assert (dut.read_q == 7'd1 && dut.sent_all_q);
        end else if (dut.sent_all_q) begin
          assert (dut.read_q == collect_last + 7'd1);
        end else begin
          assert (dut.read_q <= collect_last);
        end
      end
      if (dut.acc_out_q) assert (dut.read_q != '0 || dut.sent_all_q);
      if (dut.sent_all_q && !dut.acc_out_q) assert (dut.rsp_valid_q && dut.rsp_last_q);
      if (dut.phase_q == PhaseShift && dut.step_q <= decide_step && !dut.xfer_seed_q && dut.new_q) begin
        assert (!dut.sent_all_q);
      end

      if (dut.second_q) begin
        assert (!dut.seed_out_q && !(dut.read_q != '0 || dut.acc_out_q || dut.sent_all_q));
        assert (prev_rst_q && prev_valid_q && prev_job_q.kind == JobSeed && !prev_idle_q);
      end

      // Items in flight against the kind of transfer
      if (dut.phase_q != PhaseIdle) begin
        assert (dut.xfer_seed_q ? !dut.acc_out_q : !dut.seed_out_q);
        if (dut.phase_q == PhaseCapture || (dut.phase_q == PhaseShift && dut.step_q <= decide_step)) begin
          assert (dut.old_q == (dut.xfer_seed_q ? dut.seed_out_q : dut.acc_out_q));
        end
      end

      // Responses wait only after the decision that made them
      if (dut.rsp_valid_q || dut.second_q) begin
        assert (dut.phase_q != PhaseCapture);
        assert (dut.phase_q != PhaseShift || dut.step_q > decide_step);
      end
      if (dut.rsp_valid_q && dut.rsp_kind_q == 2'd1) begin
        assert (dut.rsp_last_q && prev_job_q.kind inside {JobWrite, JobRead});
      end
      if (dut.rsp_valid_q && dut.rsp_kind_q[1]) begin
        assert (prev_job_q.kind == JobCollect);
        assert (dut.read_q != '0 || dut.acc_out_q || dut.sent_all_q);
      end
      if (dut.rsp_valid_q && dut.rsp_kind_q == 2'd0) begin
        assert (!(dut.read_q != '0 || dut.acc_out_q || dut.sent_all_q));
      end
      if (dut.rsp_valid_q && dut.rsp_last_q) begin
        assert (!dut.acc_out_q && dut.sent_all_q);
      end
      if (dut.cmd_start_q || dut.cmd_done_q) begin
        assert (!dut.rsp_valid_q && !dut.second_q && !dut.seed_out_q);
        assert (!dut.acc_out_q && dut.read_q == '0 && !dut.sent_all_q);
      end

      // Updated seed as the node sees it
      if (dut.seed_free_q && dut.phase_q == PhaseShift && dut.step_q == SeedDecide + 1'b1
          && dut.xfer_seed_q && dut.old_q) begin
        assert (updated_q);
      end else if (dut.xfer_seed_q && dut.go_q
                   && (dut.phase_q == PhaseShift || dut.phase_q == PhaseUpdate)) begin
        assert (!updated_q);
      end else begin
        assert (updated_q == dut.seed_out_q);
      end

      // An updated item keeps the engine on its TDR
      if (due_q) begin
        assert (due_seed_q ? dut.seed_out_q : dut.acc_out_q);
        if (dut.phase_q != PhaseIdle) assert (dut.xfer_seed_q == due_seed_q);
        if (open_q) begin
          assert (seed_q == due_seed_q);
          if (shifts_q > ShiftWidth'(seed_q ? SeedPendingBit : AccessPendingBit)) begin
            assert (pending_q);
          end
        end
      end
    end
  end

  // Reach every kind of update and a confirmation
  always_comb begin
    if (!init_q && own) begin
      cover (inst.update_dr && seed_q);
      cover (inst.update_dr && !seed_q && job_i.kind == JobWrite);
      cover (inst.update_dr && !seed_q && job_i.kind == JobCollect);
      cover (inst.capture_dr && due_q && due_seed_q);
    end
  end

`endif

endmodule

`endif
