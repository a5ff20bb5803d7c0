// Interval diagnosis

`include "kl_assert.svh"

module kl_diag
  import kl_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            test_en_i,
    // Only the diagnosis mode is used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  kl_cfg_t         cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            start_i,
    input  logic            abort_i,
    input  logic            run_end_i,
    input  kl_sig_t         sig_i,
    output logic            ready_o,
    output logic            done_o,
    output logic            fail_o,
    output kl_diag_status_t status_o,
    // The golden window is 128 words, so the top address bits are always 0.
    /* verilator lint_off UNUSEDSIGNAL */
    input  kl_tbl_req_t     tbl_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output kl_tbl_rsp_t     tbl_rsp_o
);

  localparam int unsigned HalfWidth = GoldenRamDataWidth / 2;
  localparam int unsigned ByteWidth = 8;
  localparam int unsigned HalfBytes = HalfWidth / ByteWidth;
  localparam int unsigned WordBytes = GoldenRamDataWidth / ByteWidth;


  // Run state
  logic                          run_q;
  logic                          run_d;
  logic                          compare;
  logic                          accept;

  // Signature stage
  logic                          stage_q;
  logic                          stage_d;
  logic                          stage_last_q;
  logic                          stage_last_d;
  logic [         IntvWidth-1:0] stage_intv_q;
  logic [         IntvWidth-1:0] stage_intv_d;
  logic [          SigWidth-1:0] last_sig_q;
  logic                          last_sig_clk;
  logic                          mismatch;
  logic                          dump_write;

  // Golden prefetch
  logic                          fetch_q;
  logic                          fetch_d;
  logic [GoldenRamAddrWidth-1:0] fetch_word_q;
  logic [GoldenRamAddrWidth-1:0] fetch_word_d;
  logic                          land_q;
  logic                          land_d;
  logic                          ready_q;
  logic                          ready_d;

  // Results
  logic [      MaxIntervals-1:0] fail_map_q;
  logic [      MaxIntervals-1:0] fail_map_d;
  logic                          first_fail_valid_q;
  logic                          first_fail_valid_d;
  logic [         IntvWidth-1:0] first_fail_q;
  logic [         IntvWidth-1:0] first_fail_d;
  logic                          fail_q;
  logic                          fail_d;
  logic                          done_q;
  logic                          done_d;
  logic                          done_seen_q;
  logic                          done_seen_d;

  // Table window
  logic                          tbl_idle;
  logic                          tbl_data;
  logic                          tbl_ack;
  logic [                   1:0] half_hot_q;
  logic [         WordBytes-1:0] byte_new_d;
  logic [         WordBytes-1:0] byte_new_q;
  logic [         WordBytes-1:0] byte_old_d;
  logic [         WordBytes-1:0] byte_old_q;
  logic                          tbl_start;
  logic                          tbl_req;
  logic                          tbl_write;
  logic                          tbl_half;
  logic [         HalfBytes-1:0] tbl_strb;
  logic [         HalfWidth-1:0] tbl_wdata;
  logic [GoldenRamAddrWidth-1:0] tbl_word;

  // Macro port
  logic                          run_req;
  logic                          ram_req;
  logic                          ram_write;
  logic [GoldenRamAddrWidth-1:0] ram_addr;
  logic [GoldenRamDataWidth-1:0] ram_wdata;
  logic [GoldenRamDataWidth-1:0] ram_rdata;

  assign compare = (cfg_i.diag_mode == DiagCompare);
  assign accept = sig_i.valid && run_q && !abort_i;

  // Compare one cycle after the signature arrives
  // The macro output still holds the prefetched golden value, because the
  // next prefetch is issued in this cycle and the tables are not accessed
  // through the window during a run. No golden register is needed.
  assign mismatch = stage_q && compare && (last_sig_q != ram_rdata);
  assign dump_write = stage_q && !compare;

  // Track the run
  always_comb begin
    run_d = run_q;
    stage_d = accept;
    stage_last_d = stage_last_q;
    stage_intv_d = stage_intv_q;
    fetch_d = 1'b0;
    fetch_word_d = fetch_word_q;
    land_d = fetch_q && !abort_i;
    ready_d = ready_q;
    fail_map_d = fail_map_q;
    first_fail_valid_d = first_fail_valid_q;
    first_fail_d = first_fail_q;
    fail_d = 1'b0;
    done_d = 1'b0;
    done_seen_d = done_seen_q | done_q;

    // Take the signature
    if (accept) begin
      stage_last_d = sig_i.run_last;
      stage_intv_d = sig_i.interval;
      if (compare) begin
        fetch_d = 1'b1;
        fetch_word_d = GoldenRamAddrWidth'(sig_i.interval) + 1'b1;
        ready_d = 1'b0;
      end
    end

    // Hold the prefetched golden value
    if (land_q && !abort_i) begin
      ready_d = 1'b1;
    end

    // Record a miscompare
    if (mismatch) begin
      fail_map_d[stage_intv_q] = 1'b1;
      fail_d = 1'b1;
      if (!first_fail_valid_q) begin
        first_fail_valid_d = 1'b1;
        first_fail_d = stage_intv_q;
      end
    end

    // Finish the run
    if (stage_q && stage_last_q && !abort_i) begin
      done_d = 1'b1;
      run_d  = 1'b0;
    end

    // Stop without touching the results
    // A run that ends in partition entry (a quiesce timeout) never sends a
    // signature, so the run end closes it too.
    if (abort_i || run_end_i) begin
      run_d = 1'b0;
    end

    // Clear for a new run
    if (start_i) begin
      run_d = 1'b1;
      stage_d = 1'b0;
      fail_map_d = '0;
      first_fail_valid_d = 1'b0;
      first_fail_d = '0;
      fail_d = 1'b0;
      done_d = 1'b0;
      done_seen_d = 1'b0;
      land_d = 1'b0;
      fetch_d = compare;
      fetch_word_d = '0;
      ready_d = !compare;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
      stage_q <= 1'b0;
      stage_last_q <= 1'b0;
      stage_intv_q <= '0;
      fetch_q <= 1'b0;
      fetch_word_q <= '0;
      land_q <= 1'b0;
      ready_q <= 1'b0;
      fail_map_q <= '0;
      first_fail_valid_q <= 1'b0;
      first_fail_q <= '0;
      fail_q <= 1'b0;
      done_q <= 1'b0;
      done_seen_q <= 1'b0;
    end else begin
      run_q <= run_d;
      stage_q <= stage_d;
      stage_last_q <= stage_last_d;
      stage_intv_q <= stage_intv_d;
      fetch_q <= fetch_d;
      fetch_word_q <= fetch_word_d;
      land_q <= land_d;
      ready_q <= ready_d;
      fail_map_q <= fail_map_d;
      first_fail_valid_q <= first_fail_valid_d;
      first_fail_q <= first_fail_d;
      fail_q <= fail_d;
      done_q <= done_d;
      done_seen_q <= done_seen_d;
    end
  end

  // Hold the last signature on a gated clock
  // It is loaded only with an accepted signature, so a clock gate replaces 64
  // enable multiplexers.
  kl_clock_gate u_last_sig_gate (
      .clk_i    (clk_i),
      .en_i     (accept),
      .test_en_i(test_en_i),
      .clk_o    (last_sig_clk)
  );

  always_ff @(posedge last_sig_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      last_sig_q <= '0;
    end else begin
      last_sig_q <= sig_i.signature;
    end
  end

  assign ready_o = ready_q;
  assign done_o = done_q;
  assign fail_o = fail_q;
  assign status_o.fail_map = fail_map_q;
  assign status_o.first_fail_valid = first_fail_valid_q;
  assign status_o.first_fail = first_fail_q;
  assign status_o.last_signature = last_sig_q;

  // Serve the table window
  assign tbl_word = GoldenRamAddrWidth'(tbl_req_i.addr[IntvWidth:1]);
  assign tbl_half = tbl_req_i.addr[0];
  assign tbl_strb = tbl_req_i.strb;
  assign tbl_wdata = tbl_req_i.wdata;
  assign tbl_start = tbl_idle && tbl_req_i.req && !run_req && !start_i;

  // The golden window has no engine lane to steer, so the look-ahead is unused
  /* verilator lint_off PINCONNECTEMPTY */
  kl_tbl_seq u_tbl_seq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .go_i       (tbl_start),
      .write_i    (tbl_req_i.write),
      .idle_o     (tbl_idle),
      .data_o     (tbl_data),
      .busy_next_o(),
      .ram_req_o  (tbl_req),
      .ram_write_o(tbl_write),
      .ack_o      (tbl_ack)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Decode the half and the written bytes one cycle early
  // The request is held until the acknowledge, so the selects are registered
  // on every edge. Registered one-hot selects leave one AND-OR cell per bit.
  for (genvar k = 0; k < WordBytes; k++) begin : gen_select
    assign byte_new_d[k] = tbl_start && (tbl_half == 1'(k / HalfBytes)) && tbl_strb[k%HalfBytes];
    assign byte_old_d[k] = tbl_start && !byte_new_d[k];
  end

  always_ff @(posedge clk_i) begin
    half_hot_q <= {tbl_half, !tbl_half};
    byte_new_q <= byte_new_d;
    byte_old_q <= byte_old_d;
  end

  // Answer a read straight from the macro output
  // No access is made in the data cycle of a read, so the macro still holds
  // the word in the acknowledge cycle and no holding register is needed.
  assign tbl_rsp_o.ack = tbl_ack;
  assign tbl_rsp_o.rdata = ({HalfWidth{half_hot_q[1]}} & ram_rdata[GoldenRamDataWidth-1:HalfWidth])
                         | ({HalfWidth{half_hot_q[0]}} & ram_rdata[HalfWidth-1:0]);

  // Merge the write half or dump the signature
  // The merge works on the macro output of the read one cycle earlier and
  // goes straight back into the write data. A dump never meets a table
  // access, so the three sources have one-hot selects.
  for (genvar k = 0; k < WordBytes; k++) begin : gen_merge
    assign ram_wdata[k*ByteWidth+:ByteWidth] =
        ({ByteWidth{byte_new_q[k]}} & tbl_wdata[(k%HalfBytes)*ByteWidth+:ByteWidth])
        | ({ByteWidth{byte_old_q[k]}} & ram_rdata[k*ByteWidth+:ByteWidth])
        | ({ByteWidth{dump_write}} & last_sig_q[k*ByteWidth+:ByteWidth]);
  end

  // Share the macro port
  assign run_req   = fetch_q || dump_write;
  assign ram_req   = run_req || tbl_req;
  assign ram_write = dump_write || tbl_write;

  always_comb begin
    ram_addr = tbl_word;
    if (dump_write) begin
      ram_addr = GoldenRamAddrWidth'(stage_intv_q);
    end else if (fetch_q) begin
      ram_addr = fetch_word_q;
    end
  end

  // Take the write data on the falling edge for the macro's hold time, as
  // kl_prpg does. Every source of ram_wdata is rising-edge logic.
  kl_ram_sp #(
      .Words    (GoldenRamWords),
      .DataWidth(GoldenRamDataWidth),
      .FallWdata(1'b1)
  ) u_golden_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .write_i(ram_write),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // The assertions are disabled by the reset that also clears the flops.
  /* verilator lint_off SYNCASYNCNET */

  // Prefetch keeps up with the signatures
  `KL_ASSERT(SigNeedsGolden_A, sig_i.valid && run_q && compare |-> ready_q, clk_i, rst_ni)
  `KL_ASSERT(FetchNotWrite_A, !(fetch_q && dump_write), clk_i, rst_ni)

  // Done and table handshakes
  `KL_ASSERT(DoneOnce_A, done_o |-> !done_seen_q, clk_i, rst_ni)
  `KL_ASSERT(TblAckWithReq_A, tbl_rsp_o.ack |-> tbl_req_i.req, clk_i, rst_ni)
  `KL_ASSERT(TblAckPulse_A, tbl_rsp_o.ack |=> !tbl_rsp_o.ack, clk_i, rst_ni)
  `KL_ASSERT(PortShared_A, !(run_req && tbl_data), clk_i, rst_ni)

  // The golden value stays on the macro output until it is compared
  `KL_ASSERT(NoTableInRun_A, tbl_start |-> !run_q, clk_i, rst_ni)
  `KL_ASSERT(GoldenKnown_A, stage_q && compare |-> !$isunknown(ram_rdata), clk_i, rst_ni)

  // Early decodes and the read word held for the acknowledge
  `KL_ASSERT(ByteSelectInData_A, (byte_new_q | byte_old_q) != '0 |-> tbl_data, clk_i, rst_ni)
  `KL_ASSERT(TblReadHeld_A, tbl_data && !tbl_req_i.write |-> !ram_req, clk_i, rst_ni)
  `KL_ASSERT(TblHalfTracks_A, tbl_rsp_o.ack |-> half_hot_q == {tbl_half, !tbl_half}, clk_i, rst_ni)

  /* verilator lint_on SYNCASYNCNET */

endmodule
