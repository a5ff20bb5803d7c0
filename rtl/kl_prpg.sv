// PRPG, phase shifter and seed store

`include "kl_assert.svh"

module kl_prpg
  import kl_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             prpg_rst_ni,
    input  logic                             test_en_i,
    // Only the seed source and seed count are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  kl_cfg_t                          cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             start_i,
    input  logic                             abort_i,
    input  logic                             run_end_i,
    input  logic                             shift_i,
    // Only the reseed flag matters to the PRPG.
    /* verilator lint_off UNUSEDSIGNAL */
    input  kl_event_t                        event_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                             seed_ready_o,
    output logic        [     NumChains-1:0] scan_in_o,
    input  kl_tbl_req_t                      tbl_req_i,
    output kl_tbl_rsp_t                      tbl_rsp_o,
    input  logic                             seed_push_i,
    input  logic        [     PrpgWidth-1:0] seed_push_data_i,
    output logic                             seed_push_ack_o,
    output logic                             seed_push_drop_o,
    output logic        [FifoLevelWidth-1:0] fifo_level_o
);

  localparam int unsigned HalfWidth = 32;
  localparam int unsigned ByteWidth = 8;
  localparam int unsigned HalfBytes = HalfWidth / ByteWidth;
  localparam int unsigned WordBytes = PrpgWidth / ByteWidth;
  localparam int unsigned TableAddrBits = $clog2(2 * TableSeeds);
  localparam int unsigned TableIndexWidth = $clog2(TableSeeds);
  localparam int unsigned FifoPtrWidth = $clog2(FifoSeeds);
  localparam logic [SeedRamAddrWidth-1:0] FifoBase = SeedRamAddrWidth'(FifoBaseWord);
  localparam logic [FifoLevelWidth-1:0] FifoFull = FifoLevelWidth'(FifoSeeds);
  localparam logic [TableAddrWidth-1:0] TableWords = TableAddrWidth'(2 * TableSeeds);

  // PRPG and phase shifter
  logic [       PrpgWidth-1:0] prpg_q;
  logic [       PrpgWidth-1:0] prpg_d;
  logic [       PrpgWidth-1:0] prpg_step;
  logic [       NumChains-1:0] scan_in_q;
  logic [       NumChains-1:0] scan_in_d;
  logic                        reseed_load;
  logic                        prpg_reseed;
  logic                        prpg_shift;
  logic                        prpg_hold;

  // Shadow seed and prefetch
  logic [       PrpgWidth-1:0] shadow_q;
  logic                        shadow_clk;
  logic                        shadow_full_q;
  logic                        run_active_q;
  logic [        PatWidth-1:0] seed_index_q;
  logic                        fetch_pending_q;
  logic                        seeds_left;
  logic                        seed_available;
  logic                        fetch_go;
  logic                        from_fifo;

  // TAP seed FIFO
  logic [  FifoLevelWidth-1:0] fifo_read_ptr_q;
  logic [  FifoLevelWidth-1:0] fifo_write_ptr_q;
  logic [  FifoLevelWidth-1:0] fifo_level;
  logic                        fifo_flush;
  logic                        fifo_pop;
  logic                        fifo_full;
  logic                        push_wanted;
  logic                        push_go;
  logic                        push_drop;
  logic                        push_ack_q;
  logic                        push_drop_q;

  // Table window
  logic                        tbl_go;
  logic                        tbl_data_q;
  logic                        tbl_ack_q;
  logic                        tbl_half;
  logic [ TableIndexWidth-1:0] tbl_index;
  logic [       HalfWidth-1:0] tbl_rdata;
  logic [                 1:0] half_hot_q;
  logic [       WordBytes-1:0] byte_new_d;
  logic [       WordBytes-1:0] byte_new_q;
  logic [       WordBytes-1:0] byte_old_d;
  logic [       WordBytes-1:0] byte_old_q;

  // Seed macro port
  logic                        ram_req;
  logic                        ram_write;
  logic [SeedRamAddrWidth-1:0] ram_addr;
  logic [SeedRamDataWidth-1:0] ram_wdata;
  logic [SeedRamDataWidth-1:0] ram_rdata;

  // Step or reseed the PRPG
  assign reseed_load = event_i.valid & event_i.reseed;
  assign prpg_step = {^(prpg_q & kl_tables_pkg::PrpgFeedback), prpg_q[PrpgWidth-1:1]};

  // A reseed never comes with a shift, so the three sources are picked by
  // one-hot selects in a single AND-OR level. No seed is loaded while the
  // state is held in reset, because the rest of the core takes the reset two
  // edges later and scan_in_o must be 0 from the first edge.
  assign prpg_reseed = reseed_load && prpg_rst_ni;
  assign prpg_shift = shift_i;
  assign prpg_hold = !(reseed_load || shift_i);
  assign prpg_d = ({PrpgWidth{prpg_reseed}} & shadow_q) | ({PrpgWidth{prpg_shift}} & prpg_step)
                | ({PrpgWidth{prpg_hold}} & prpg_q);

  // Phase-shift the next state
  for (genvar c = 0; c < NumChains; c++) begin : gen_phase
    localparam logic [5:0] Tap0 = kl_tables_pkg::phase_tap(c, 0);
    localparam logic [5:0] Tap1 = kl_tables_pkg::phase_tap(c, 1);
    localparam logic [5:0] Tap2 = kl_tables_pkg::phase_tap(c, 2);
    assign scan_in_d[c] = prpg_d[Tap0] ^ prpg_d[Tap1] ^ prpg_d[Tap2];
  end

  // Hold the PRPG state
  // The reset is kept out of the next-state logic, because in test mode it
  // comes straight from the pin with a large fan-out. The state takes the
  // reset that asserts at once and then holds, so scan_in_o is 0 from the
  // first edge in reset.
  always_ff @(posedge clk_i or negedge prpg_rst_ni) begin
    if (!prpg_rst_ni) begin
      prpg_q <= '0;
    end else begin
      prpg_q <= prpg_d;
    end
  end

  // Follow the PRPG without a reset of its own
  always_ff @(posedge clk_i) begin
    scan_in_q <= scan_in_d;
  end

  assign scan_in_o = scan_in_q;

  // Decide whether the next seed can be fetched
  assign from_fifo = cfg_i.seed_source == SeedTap;
  assign seeds_left = seed_index_q < cfg_i.seed_count;
  assign seed_available = !from_fifo || (fifo_level != '0);
  assign seed_ready_o = shadow_full_q || (!seeds_left && !fetch_pending_q);

  // Grant the macro port: prefetch, table, push
  assign fifo_full = fifo_level == FifoFull;
  assign push_wanted = seed_push_i && !push_ack_q;
  assign fetch_go    = run_active_q && !shadow_full_q && !fetch_pending_q && seeds_left
                       && seed_available && !tbl_data_q;
  assign tbl_go = tbl_req_i.req && !tbl_ack_q && !tbl_data_q && !fetch_go;
  assign push_go = push_wanted && !fifo_full && !tbl_data_q && !fetch_go && !tbl_go;
  assign push_drop = push_wanted && fifo_full;
  assign fifo_pop = fetch_go && from_fifo;
  assign fifo_flush = abort_i || run_end_i;

  // Split the table address
  assign tbl_half = tbl_req_i.addr[0];
  assign tbl_index = tbl_req_i.addr[TableAddrBits-1:1];

  // Answer a read straight from the macro output
  // No access is made in the data cycle of a read, so the macro still holds
  // the word in the acknowledge cycle and no holding register is needed.
  // The half is registered as two one-hot selects on every edge, which the
  // held request keeps valid through the acknowledge.
  always_ff @(posedge clk_i) begin
    half_hot_q <= {tbl_half, !tbl_half};
  end

  assign tbl_rdata = ({HalfWidth{half_hot_q[1]}} & ram_rdata[PrpgWidth-1:HalfWidth])
                   | ({HalfWidth{half_hot_q[0]}} & ram_rdata[HalfWidth-1:0]);

  // Decode the byte selects in the grant cycle
  // The request is held until the acknowledge, so the selects of the data
  // cycle can be registered one cycle early. Registered one-hot selects leave
  // a single AND-OR cell per write data bit.
  for (genvar k = 0; k < WordBytes; k++) begin : gen_select
    assign byte_new_d[k] = tbl_go && (tbl_half == 1'(k / HalfBytes)) && tbl_req_i.strb[k%HalfBytes];
    assign byte_old_d[k] = tbl_go && !byte_new_d[k];
  end

  always_ff @(posedge clk_i) begin
    byte_new_q <= byte_new_d;
    byte_old_q <= byte_old_d;
  end

  // Merge the table write into the word just read
  for (genvar k = 0; k < WordBytes; k++) begin : gen_merge
    assign ram_wdata[k*ByteWidth+:ByteWidth] =
        ({ByteWidth{byte_new_q[k]}} & tbl_req_i.wdata[(k%HalfBytes)*ByteWidth+:ByteWidth])
        | ({ByteWidth{byte_old_q[k]}} & ram_rdata[k*ByteWidth+:ByteWidth])
        | ({ByteWidth{!tbl_data_q}} & seed_push_data_i[k*ByteWidth+:ByteWidth]);
  end

  // Drive the macro port
  always_comb begin
    ram_req   = 1'b0;
    ram_write = 1'b0;
    ram_addr  = '0;
    if (tbl_data_q) begin
      ram_req   = tbl_req_i.write;
      ram_write = tbl_req_i.write;
      ram_addr  = SeedRamAddrWidth'(tbl_index);
    end else if (fetch_go) begin
      ram_req = 1'b1;
      ram_addr = from_fifo ? (FifoBase + SeedRamAddrWidth'(fifo_read_ptr_q[FifoPtrWidth-1:0]))
                           : SeedRamAddrWidth'(seed_index_q[TableIndexWidth-1:0]);
    end else if (tbl_go) begin
      ram_req  = 1'b1;
      ram_addr = SeedRamAddrWidth'(tbl_index);
    end else if (push_go) begin
      ram_req   = 1'b1;
      ram_write = 1'b1;
      ram_addr  = FifoBase + SeedRamAddrWidth'(fifo_write_ptr_q[FifoPtrWidth-1:0]);
    end
  end

  // The write data is merged from flops through one AND-OR cell, a path
  // short enough to fail the macro's hold time at BC after routing, so the
  // macro takes it from a falling-edge register. Every source of ram_wdata
  // is rising-edge logic or is held through the write cycle.
  kl_ram_sp #(
      .Words    (SeedRamWords),
      .DataWidth(SeedRamDataWidth),
      .FallWdata(1'b1)
  ) u_seed_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .write_i(ram_write),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // Track the run and the seeds fetched
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_active_q    <= 1'b0;
      seed_index_q    <= '0;
      fetch_pending_q <= 1'b0;
      shadow_full_q   <= 1'b0;
    end else if (start_i) begin
      run_active_q    <= 1'b1;
      seed_index_q    <= '0;
      fetch_pending_q <= 1'b0;
      shadow_full_q   <= 1'b0;
    end else if (fifo_flush) begin
      run_active_q    <= 1'b0;
      fetch_pending_q <= 1'b0;
      shadow_full_q   <= 1'b0;
    end else begin
      fetch_pending_q <= fetch_go;
      if (fetch_go) begin
        seed_index_q <= seed_index_q + 1'b1;
      end
      if (fetch_pending_q) begin
        shadow_full_q <= 1'b1;
      end else if (reseed_load) begin
        shadow_full_q <= 1'b0;
      end
    end
  end

  // Catch the prefetched seed
  // The shadow sits on its own gated clock instead of 64 enable multiplexers.
  kl_clock_gate u_shadow_gate (
      .clk_i    (clk_i),
      .en_i     (fetch_pending_q),
      .test_en_i(test_en_i),
      .clk_o    (shadow_clk)
  );

  always_ff @(posedge shadow_clk) begin
    shadow_q <= ram_rdata;
  end

  // Move the FIFO pointers
  // Each pointer carries one bit above the macro address, so their
  // difference is the level and no level counter is kept.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_read_ptr_q  <= '0;
      fifo_write_ptr_q <= '0;
    end else if (fifo_flush) begin
      fifo_read_ptr_q  <= '0;
      fifo_write_ptr_q <= '0;
    end else begin
      if (fifo_pop) begin
        fifo_read_ptr_q <= fifo_read_ptr_q + 1'b1;
      end
      if (push_go) begin
        fifo_write_ptr_q <= fifo_write_ptr_q + 1'b1;
      end
    end
  end

  assign fifo_level = fifo_write_ptr_q - fifo_read_ptr_q;

  // Answer pushes and table accesses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_ack_q  <= 1'b0;
      push_drop_q <= 1'b0;
      tbl_data_q  <= 1'b0;
      tbl_ack_q   <= 1'b0;
    end else begin
      push_ack_q  <= push_go || push_drop;
      push_drop_q <= push_drop;
      tbl_data_q  <= tbl_go;
      tbl_ack_q   <= tbl_data_q;
    end
  end


  assign seed_push_ack_o  = push_ack_q;
  assign seed_push_drop_o = push_drop_q;
  assign fifo_level_o     = fifo_level;
  assign tbl_rsp_o.ack    = tbl_ack_q;
  assign tbl_rsp_o.rdata  = tbl_rdata;

  // The assertions are disabled by the reset that also clears the flops.
  /* verilator lint_off SYNCASYNCNET */

  // Check the FIFO, handshakes and reseeds
  `KL_ASSERT(FifoLevelInRange_A, fifo_level <= FifoFull, clk_i, rst_ni)
  `KL_ASSERT(FifoNoUnderflow_A, fifo_pop |-> fifo_level != '0, clk_i, rst_ni)
  `KL_ASSERT(FifoPopOrPush_A, !(fifo_pop && push_go), clk_i, rst_ni)
  `KL_ASSERT(FifoNoOverflow_A, push_go |-> !fifo_full, clk_i, rst_ni)
  `KL_ASSERT(PushAckWithRequest_A, seed_push_ack_o |-> seed_push_i, clk_i, rst_ni)
  `KL_ASSERT(PushAckIsPulse_A, seed_push_ack_o |=> !seed_push_ack_o, clk_i, rst_ni)
  `KL_ASSERT(TblAckWithRequest_A, tbl_rsp_o.ack |-> tbl_req_i.req, clk_i, rst_ni)
  `KL_ASSERT(TblAckIsPulse_A, tbl_rsp_o.ack |=> !tbl_rsp_o.ack, clk_i, rst_ni)
  `KL_ASSERT(TblHeldDuringAccess_A, tbl_data_q |-> tbl_req_i.req && $stable(tbl_req_i), clk_i,
             rst_ni)
  `KL_ASSERT(TblAddrInWindow_A, tbl_req_i.req |-> tbl_req_i.addr < TableWords, clk_i, rst_ni)
  `KL_ASSERT(ReseedFromFullShadow_A, reseed_load |-> shadow_full_q, clk_i, rst_ni)
  `KL_ASSERT(ReseedWithoutShift_A, reseed_load |-> !shift_i, clk_i, rst_ni)
  `KL_ASSERT(ReseedInRun_A, reseed_load |-> run_active_q, clk_i, rst_ni)

  // Select bytes only in the data cycle, so a push is written unchanged
  `KL_ASSERT(ByteSelectInData_A, (byte_new_q | byte_old_q) != '0 |-> tbl_data_q, clk_i, rst_ni)
  `KL_ASSERT(ByteSelectOneHot_A, tbl_data_q |-> (byte_new_q ^ byte_old_q) == '1, clk_i, rst_ni)

  // Keep the read word on the macro output until the acknowledge
  `KL_ASSERT(TblReadHeld_A, tbl_data_q && !tbl_req_i.write |-> !ram_req, clk_i, rst_ni)
  `KL_ASSERT(TblHalfTracks_A, tbl_rsp_o.ack |-> half_hot_q == {tbl_half, !tbl_half}, clk_i, rst_ni)

  // Check the registers without a reset
  `KL_ASSERT(ScanInKnown_A, !$isunknown(scan_in_q), clk_i, rst_ni)
  `KL_ASSERT(StateKnown_A, !$isunknown(prpg_q), clk_i, rst_ni)
  `KL_ASSERT(TblReadDataKnown_A,
             tbl_rsp_o.ack && !tbl_req_i.write |-> !$isunknown(tbl_rsp_o.rdata), clk_i, rst_ni)

  /* verilator lint_on SYNCASYNCNET */

endmodule
