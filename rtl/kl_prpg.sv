// PRPG, phase shifter and seed store

`include "kl_assert.svh"

module kl_prpg
  import kl_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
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

  // Shadow seed and prefetch
  logic [       PrpgWidth-1:0] shadow_q;
  logic                        shadow_full_q;
  logic                        run_active_q;
  logic [        PatWidth-1:0] seed_index_q;
  logic                        fetch_pending_q;
  logic                        seeds_left;
  logic                        seed_available;
  logic                        fetch_go;
  logic                        from_fifo;

  // TAP seed FIFO
  logic [    FifoPtrWidth-1:0] fifo_read_ptr_q;
  logic [    FifoPtrWidth-1:0] fifo_write_ptr_q;
  logic [  FifoLevelWidth-1:0] fifo_level_q;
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
  logic [       HalfWidth-1:0] tbl_rdata_q;
  logic                        tbl_half;
  logic [ TableIndexWidth-1:0] tbl_index;
  logic [       HalfWidth-1:0] tbl_half_old;
  logic [       HalfWidth-1:0] tbl_half_new;
  logic [       PrpgWidth-1:0] tbl_merged;

  // Seed macro port
  logic                        ram_req;
  logic                        ram_write;
  logic [SeedRamAddrWidth-1:0] ram_addr;
  logic [SeedRamDataWidth-1:0] ram_wdata;
  logic [SeedRamDataWidth-1:0] ram_rdata;

  // Step or reseed the PRPG
  assign reseed_load = event_i.valid & event_i.reseed;
  assign prpg_step   = {^(prpg_q & kl_tables_pkg::PrpgFeedback), prpg_q[PrpgWidth-1:1]};

  always_comb begin
    prpg_d = prpg_q;
    if (reseed_load) begin
      prpg_d = shadow_q;
    end else if (shift_i) begin
      prpg_d = prpg_step;
    end
  end

  // Phase-shift the next state
  for (genvar c = 0; c < NumChains; c++) begin : gen_phase
    assign scan_in_d[c] = prpg_d[kl_tables_pkg::phase_tap(c, 0)]
                        ^ prpg_d[kl_tables_pkg::phase_tap(c, 1)]
                        ^ prpg_d[kl_tables_pkg::phase_tap(c, 2)];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prpg_q    <= '0;
      scan_in_q <= '0;
    end else begin
      prpg_q    <= prpg_d;
      scan_in_q <= scan_in_d;
    end
  end

  assign scan_in_o = scan_in_q;

  // Decide whether the next seed can be fetched
  assign from_fifo = cfg_i.seed_source == SeedTap;
  assign seeds_left = seed_index_q < cfg_i.seed_count;
  assign seed_available = !from_fifo || (fifo_level_q != '0);
  assign seed_ready_o = shadow_full_q || (!seeds_left && !fetch_pending_q);

  // Grant the macro port: prefetch, table, push
  assign fifo_full = fifo_level_q == FifoFull;
  assign push_wanted = seed_push_i && !push_ack_q;
  assign fetch_go    = run_active_q && !shadow_full_q && !fetch_pending_q && seeds_left
                       && seed_available && !tbl_data_q;
  assign tbl_go = tbl_req_i.req && !tbl_ack_q && !tbl_data_q && !fetch_go;
  assign push_go = push_wanted && !fifo_full && !tbl_data_q && !fetch_go && !tbl_go;
  assign push_drop = push_wanted && fifo_full;
  assign fifo_pop = fetch_go && from_fifo;
  assign fifo_flush = abort_i || run_end_i;

  // Merge the table write into the word just read
  assign tbl_half = tbl_req_i.addr[0];
  assign tbl_index = tbl_req_i.addr[TableAddrBits-1:1];

  always_comb begin
    tbl_half_old = tbl_half ? ram_rdata[PrpgWidth-1:HalfWidth] : ram_rdata[HalfWidth-1:0];
    for (int b = 0; b < HalfBytes; b++) begin
      tbl_half_new[b*ByteWidth+:ByteWidth] = tbl_req_i.strb[b]
                                             ? tbl_req_i.wdata[b*ByteWidth+:ByteWidth]
                                             : tbl_half_old[b*ByteWidth+:ByteWidth];
    end
    tbl_merged = tbl_half ? {tbl_half_new, ram_rdata[HalfWidth-1:0]}
                          : {ram_rdata[PrpgWidth-1:HalfWidth], tbl_half_new};
  end

  // Drive the macro port
  always_comb begin
    ram_req   = 1'b0;
    ram_write = 1'b0;
    ram_addr  = '0;
    ram_wdata = seed_push_data_i;
    if (tbl_data_q) begin
      ram_req   = tbl_req_i.write;
      ram_write = tbl_req_i.write;
      ram_addr  = SeedRamAddrWidth'(tbl_index);
      ram_wdata = tbl_merged;
    end else if (fetch_go) begin
      ram_req = 1'b1;
      ram_addr = from_fifo ? (FifoBase + SeedRamAddrWidth'(fifo_read_ptr_q))
                           : SeedRamAddrWidth'(seed_index_q[TableIndexWidth-1:0]);
    end else if (tbl_go) begin
      ram_req  = 1'b1;
      ram_addr = SeedRamAddrWidth'(tbl_index);
    end else if (push_go) begin
      ram_req   = 1'b1;
      ram_write = 1'b1;
      ram_addr  = FifoBase + SeedRamAddrWidth'(fifo_write_ptr_q);
    end
  end

  kl_ram_sp #(
      .Words    (SeedRamWords),
      .DataWidth(SeedRamDataWidth)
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
  always_ff @(posedge clk_i) begin
    if (fetch_pending_q) begin
      shadow_q <= ram_rdata;
    end
  end

  // Move the FIFO pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_read_ptr_q  <= '0;
      fifo_write_ptr_q <= '0;
      fifo_level_q     <= '0;
    end else if (fifo_flush) begin
      fifo_read_ptr_q  <= '0;
      fifo_write_ptr_q <= '0;
      fifo_level_q     <= '0;
    end else begin
      if (fifo_pop) begin
        fifo_read_ptr_q <= fifo_read_ptr_q + 1'b1;
        fifo_level_q    <= fifo_level_q - 1'b1;
      end
      if (push_go) begin
        fifo_write_ptr_q <= fifo_write_ptr_q + 1'b1;
        fifo_level_q     <= fifo_level_q + 1'b1;
      end
    end
  end

  // Answer pushes and table accesses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_ack_q  <= 1'b0;
      push_drop_q <= 1'b0;
      tbl_data_q  <= 1'b0;
      tbl_ack_q   <= 1'b0;
      tbl_rdata_q <= '0;
    end else begin
      push_ack_q  <= push_go || push_drop;
      push_drop_q <= push_drop;
      tbl_data_q  <= tbl_go;
      tbl_ack_q   <= tbl_data_q;
      tbl_rdata_q <= (tbl_data_q && !tbl_req_i.write) ? tbl_half_old : '0;
    end
  end

  assign seed_push_ack_o  = push_ack_q;
  assign seed_push_drop_o = push_drop_q;
  assign fifo_level_o     = fifo_level_q;
  assign tbl_rsp_o.ack    = tbl_ack_q;
  assign tbl_rsp_o.rdata  = tbl_rdata_q;

  // The assertions are disabled by the reset that also clears the flops.
  /* verilator lint_off SYNCASYNCNET */

  // Check the FIFO, handshakes and reseeds
  `KL_ASSERT(FifoLevelInRange_A, fifo_level_q <= FifoFull, clk_i, rst_ni)
  `KL_ASSERT(FifoNoUnderflow_A, fifo_pop |-> fifo_level_q != '0, clk_i, rst_ni)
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

  /* verilator lint_on SYNCASYNCNET */

endmodule
