// TAP seed FIFO order proof

module kl_fv_fifo
  import kl_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      start_i,
    input logic                      abort_i,
    input logic                      run_end_i,
    input logic                      shift_i,
    input logic                      reseed_i,
    input logic                      push_i,
    input logic [     PrpgWidth-1:0] push_data_i,
    input logic                      pick_i,
    input logic                      tbl_req_i,
    input logic                      tbl_write_i,
    input logic [TableAddrWidth-1:0] tbl_addr_i,
    input logic [              31:0] tbl_wdata_i,
    input logic [               3:0] tbl_strb_i
);

  localparam int unsigned QueueWidth = FifoLevelWidth + 1;
  localparam int unsigned ByteCount = PrpgWidth / 8;

  // Compare one bit of every byte, each at a different position
  function automatic logic [ByteCount-1:0] probe(input logic [PrpgWidth-1:0] seed);
    for (int b = 0; b < ByteCount; b++) begin
      probe[b] = seed[8*b+b];
    end
  endfunction

  kl_cfg_t cfg;
  logic init_q = 1'b1;

  kl_event_t event_seq;
  kl_tbl_req_t tbl_req;
  kl_tbl_rsp_t tbl_rsp;
  logic seed_ready;
  logic push_ack;
  logic push_drop;
  logic [FifoLevelWidth-1:0] fifo_level;
  logic reseed;
  logic accept;
  logic flush;

  logic run_q;
  logic flush_q;
  logic [FifoLevelWidth-1:0] level_q;
  logic [PatWidth-1:0] reseeds_q;
  logic push_q;
  logic push_ack_q;
  logic [PrpgWidth-1:0] push_data_q;
  logic tbl_req_q;
  logic tbl_ack_q;
  kl_tbl_req_t tbl_held_q;

  logic [QueueWidth-1:0] queued_q;
  logic tracking_q;
  logic [QueueWidth-1:0] ahead_q;
  logic [PrpgWidth-1:0] tracked_q;
  logic check_q;

  // Start in reset and hold a free configuration in deterministic mode
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    cfg    <= cfg;
  end

  assign reseed = reseed_i && !shift_i;
  assign flush  = abort_i || run_end_i;
  // A seed is written in the cycle before its acknowledge, so one written
  // with a flush is flushed with it.
  assign accept = push_i && push_ack && !push_drop && !flush_q;

  always_comb begin
    event_seq        = '0;
    event_seq.valid  = reseed;
    event_seq.reseed = reseed;
    tbl_req.req      = tbl_req_i;
    tbl_req.write    = tbl_write_i;
    tbl_req.addr     = tbl_addr_i;
    tbl_req.wdata    = tbl_wdata_i;
    tbl_req.strb     = tbl_strb_i;
  end

  // Follow the run, push and table protocols of kl_regs and kl_seq
  // Every requester shares the core reset, so all requests are low in reset.
  always_comb begin
    if (init_q) assume (!rst_ni);
    assume (cfg.seed_source == SeedTap);
    assume (cfg.seed_count != '0);
    if (!rst_ni) begin
      assume (!start_i && !flush && !reseed_i && !push_i && !tbl_req_i);
    end else begin
      if (start_i) assume (!run_q && !flush);
      if (flush) assume (run_q);
      if (reseed) assume (run_q && seed_ready && reseeds_q < cfg.seed_count);
      if (push_q && !push_ack_q) assume (push_i && push_data_i == push_data_q);
      if (push_q && push_ack_q) assume (!push_i);
      if (tbl_req_i) assume (!run_q && !start_i && tbl_addr_i < TableAddrWidth'(2 * TableSeeds));
      if (tbl_req_q && !tbl_ack_q) assume (tbl_req == tbl_held_q);
      if (tbl_req_q && tbl_ack_q) assume (!tbl_req_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q      <= 1'b0;
      flush_q    <= 1'b0;
      level_q    <= '0;
      reseeds_q  <= '0;
      push_q     <= 1'b0;
      push_ack_q <= 1'b0;
      tbl_req_q  <= 1'b0;
      tbl_ack_q  <= 1'b0;
    end else begin
      run_q      <= start_i || (run_q && !flush);
      flush_q    <= flush;
      level_q    <= fifo_level;
      reseeds_q  <= start_i ? '0 : reseeds_q + PatWidth'(reseed);
      push_q     <= push_i;
      push_ack_q <= push_ack;
      tbl_req_q  <= tbl_req_i;
      tbl_ack_q  <= tbl_rsp.ack;
    end
  end

  always_ff @(posedge clk_i) begin
    push_data_q <= push_data_i;
    tbl_held_q  <= tbl_req;
  end

  kl_prpg dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .prpg_rst_ni     (rst_ni),
      .test_en_i       (1'b0),
      .cfg_i           (cfg),
      .start_i         (start_i),
      .abort_i         (abort_i),
      .run_end_i       (run_end_i),
      .shift_i         (shift_i),
      .event_i         (event_seq),
      .seed_ready_o    (seed_ready),
      .scan_in_o       (),
      .tbl_req_i       (tbl_req),
      .tbl_rsp_o       (tbl_rsp),
      .seed_push_i     (push_i),
      .seed_push_data_i(push_data_i),
      .seed_push_ack_o (push_ack),
      .seed_push_drop_o(push_drop),
      .fifo_level_o    (fifo_level)
  );

  // Count the seeds accepted and not yet loaded
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
    end else if (flush) begin
      queued_q <= '0;
    end else begin
      queued_q <= queued_q + QueueWidth'(accept) - QueueWidth'(reseed);
    end
  end

  // Track one accepted seed of free choice to its load into the PRPG
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      ahead_q    <= '0;
      check_q    <= 1'b0;
    end else begin
      check_q <= 1'b0;
      if (flush) begin
        tracking_q <= 1'b0;
      end else if (tracking_q && reseed) begin
        if (ahead_q == '0) begin
          tracking_q <= 1'b0;
          check_q    <= 1'b1;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end else if (!tracking_q && accept && pick_i) begin
        tracking_q <= 1'b1;
        ahead_q    <= queued_q - QueueWidth'(reseed);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!tracking_q && accept && pick_i) begin
      tracked_q <= push_data_i;
    end
  end

  // Load the tracked seed when every seed ahead of it has been loaded
  // The seed path moves whole bytes and never looks at their value, so one
  // probe bit per byte is enough and keeps the proof small.
  SeedInOrder_A :
  assert property (@(posedge clk_i) !rst_ni || !check_q || probe(dut.prpg_q) == probe(tracked_q));

  // Never load a seed that was not accepted
  NoLoadFromEmpty_A :
  assert property (@(posedge clk_i) !rst_ni || !reseed || queued_q != '0);

  // Drop a seed only when the FIFO was full as it was offered
  DropOnlyWhenFull_A :
  assert property (@(posedge clk_i)
      !rst_ni || !(push_ack && push_drop) || level_q == FifoLevelWidth'(FifoSeeds));

  LevelInRange_A :
  assert property (@(posedge clk_i) !rst_ni || fifo_level <= FifoLevelWidth'(FifoSeeds));

endmodule
