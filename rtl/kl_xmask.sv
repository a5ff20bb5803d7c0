// Unload X-masking

`include "kl_assert.svh"

module kl_xmask
  import kl_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        test_en_i,
    // Only the number of mask ranges is used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  kl_cfg_t                     cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        start_i,
    // The capture register samples on every edge, so the shift strobe is not needed.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                        shift_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  kl_tag_t                     tag_i,
    // The first and reseed flags belong to the seed path.
    /* verilator lint_off UNUSEDSIGNAL */
    input  kl_event_t                   event_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [NumChains-1:0] scan_out_i,
    output logic                        ready_o,
    output logic        [NumChains-1:0] masked_o,
    output kl_tag_t                     tag_o,
    input  kl_tbl_req_t                 tbl_req_i,
    output kl_tbl_rsp_t                 tbl_rsp_o
);

  // Mask macro layout
  localparam int unsigned LaneWidth = 32;
  localparam int unsigned Lanes = MaskRamDataWidth / LaneWidth;
  localparam int unsigned LaneIdxWidth = $clog2(Lanes);
  localparam int unsigned ByteWidth = 8;
  localparam int unsigned LaneBytes = LaneWidth / ByteWidth;
  localparam int unsigned MaskRamBytes = MaskRamDataWidth / ByteWidth;
  localparam int unsigned SetWidth = $clog2(MaskSets);
  localparam int unsigned UpperChains = NumChains - MaskRamDataWidth;
  localparam int unsigned DescIdxWidth = $clog2(MaskRanges) + 1;
  localparam int unsigned DescSetLsb = 24;

  typedef struct packed {
    logic                reachable;
    logic [SetWidth-1:0] set;
    logic [PatWidth-1:0] first;
  } desc_t;

  typedef enum logic [2:0] {
    EngIdle     = 3'd0,
    EngPrepRead = 3'd1,
    EngPrepLand = 3'd2,
    EngAdvance  = 3'd3,
    EngReadOdd  = 3'd4,
    EngReadEven = 3'd5,
    EngLand     = 3'd6
  } eng_state_e;


  // Scan capture
  logic       [       NumChains-1:0] capture_q;
  // The valid flag has its own register.
  /* verilator lint_off UNUSEDSIGNAL */
  kl_tag_t                           tag_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              tag_valid_q;

  // Mask banks
  logic       [       NumChains-1:0] active_q;
  logic       [       NumChains-1:0] shadow_q;
  logic                              active_clk;
  logic                              shadow_clk;
  logic                              active_load;
  logic                              shadow_load;

  // Range engine
  eng_state_e                        eng_state_q;
  eng_state_e                        eng_state_d;
  logic                              ready_q;
  logic                              ready_d;
  logic                              prep_q;
  logic                              prep_d;
  logic       [    DescIdxWidth-1:0] desc_idx_q;
  logic       [    DescIdxWidth-1:0] desc_idx_d;
  desc_t                             desc_q;
  desc_t                             desc_d;
  logic                              next_valid_q;
  logic                              next_valid_d;
  logic       [        PatWidth-1:0] next_first_q;
  logic       [        SetWidth-1:0] fill_set_q;
  logic                              prep_land;
  logic                              desc_load;
  logic                              desc_clk;
  logic                              next_clk;
  logic                              swap;
  logic                              advance;
  logic                              eng_req;
  logic       [MaskRamAddrWidth-1:0] eng_addr;

  // Table window
  logic                              tbl_idle;
  logic                              tbl_data;
  logic                              tbl_busy_next;
  logic                              tbl_ack;
  logic                              tbl_start;
  logic                              tbl_req;
  logic                              tbl_write;
  logic       [    LaneIdxWidth-1:0] tbl_lane;
  logic       [       LaneBytes-1:0] tbl_strb;
  logic       [       LaneWidth-1:0] tbl_wdata;
  logic       [MaskRamAddrWidth-1:0] tbl_word;

  // Macro port
  logic                              ram_req;
  logic                              ram_write;
  logic       [MaskRamAddrWidth-1:0] ram_addr;
  logic       [MaskRamDataWidth-1:0] ram_wdata;
  logic       [MaskRamDataWidth-1:0] ram_rdata;
  logic       [    LaneIdxWidth-1:0] lane_sel;
  logic       [    LaneIdxWidth-1:0] lane_next;
  logic       [           Lanes-1:0] lane_hot_q;
  logic       [       LaneWidth-1:0] rdata_lane;
  logic       [    MaskRamBytes-1:0] byte_new_d;
  logic       [    MaskRamBytes-1:0] byte_new_q;
  logic       [    MaskRamBytes-1:0] byte_old_q;
  logic       [       LaneWidth-1:0] wdata_stored_q;
  logic       [        PatWidth-1:0] lane_first;
  logic       [        SetWidth-1:0] lane_set;

  // Capture the unload
  always_ff @(posedge clk_i) begin
    capture_q <= scan_out_i;
  end

  // Only the tag's valid flag is reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= 1'b0;
    end else begin
      tag_valid_q <= tag_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q <= tag_i;
  end

  // Gate the unload
  // The macro and both banks hold the mask inverted (1 = pass), so a plain
  // AND gives 0 for a masked chain even when the captured bit is X in a
  // four-state simulator. Only the table window sees 1 = blocked.
  assign masked_o = capture_q & active_q;
  always_comb begin
    tag_o       = tag_q;
    tag_o.valid = tag_valid_q;
  end

  // Detect the range boundary
  assign swap = event_i.valid && event_i.unload_valid && next_valid_q &&
                (event_i.unload_pattern == next_first_q) && (eng_state_q == EngIdle) && !start_i;
  assign advance = swap || (eng_state_q == EngAdvance);

  // Pick the descriptor lane
  // The lane of the next cycle is decoded one cycle early into a one-hot
  // register, which leaves an AND-OR per bit instead of an 8-way multiplexer.
  // A table request is held until its acknowledge, so its lane is known early.
  assign lane_sel = !tbl_idle ? tbl_lane : desc_idx_q[LaneIdxWidth-1:0];
  assign lane_next = tbl_busy_next ? tbl_lane : desc_idx_d[LaneIdxWidth-1:0];

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_hot_q[lane] <= (lane_next == LaneIdxWidth'(lane));
    end
  end

  always_comb begin
    rdata_lane = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      rdata_lane |= {LaneWidth{lane_hot_q[lane]}} & ram_rdata[lane*LaneWidth+:LaneWidth];
    end
  end

  // Descriptors are stored inverted like the masks
  assign lane_first = ~rdata_lane[PatWidth-1:0];
  assign lane_set   = ~rdata_lane[DescSetLsb+:SetWidth];

  // Sequence the range engine
  always_comb begin
    eng_state_d = eng_state_q;
    ready_d = ready_q;
    prep_d = prep_q;
    desc_idx_d = desc_idx_q;
    next_valid_d = next_valid_q;
    eng_req = 1'b0;
    eng_addr = '0;

    // Move the shadow up and start on the next range
    if (advance) begin
      next_valid_d = desc_q.reachable;
      if (desc_q.reachable) begin
        desc_idx_d = desc_idx_q + 1'b1;
        eng_req = 1'b1;
        eng_addr = MaskRamAddrWidth'(MaskDescWord) +
                   MaskRamAddrWidth'(desc_idx_d[DescIdxWidth-1:LaneIdxWidth]);
        ready_d = 1'b0;
        eng_state_d = EngReadOdd;
      end else begin
        ready_d = 1'b1;
        eng_state_d = EngIdle;
      end
    end

    unique case (eng_state_q)
      EngPrepRead: begin
        eng_req = 1'b1;
        eng_addr = MaskRamAddrWidth'(MaskDescWord);
        eng_state_d = EngPrepLand;
      end

      EngPrepLand: begin
        eng_state_d = EngAdvance;
      end

      // The odd word goes first and is shifted up by the even one.
      EngReadOdd: begin
        eng_req = 1'b1;
        eng_addr = MaskRamAddrWidth'({fill_set_q, 1'b1});
        eng_state_d = EngReadEven;
      end

      EngReadEven: begin
        eng_req = 1'b1;
        eng_addr = MaskRamAddrWidth'({fill_set_q, 1'b0});
        eng_state_d = EngLand;
      end

      EngLand: begin
        if (prep_q) begin
          prep_d = 1'b0;
          eng_state_d = EngAdvance;
        end else begin
          ready_d = 1'b1;
          eng_state_d = EngIdle;
        end
      end

      default: ;
    endcase

    // Restart the preparation
    if (start_i) begin
      eng_state_d = EngPrepRead;
      ready_d = 1'b0;
      prep_d = 1'b1;
      desc_idx_d = '0;
      next_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eng_state_q <= EngIdle;
      ready_q <= 1'b0;
      prep_q <= 1'b0;
      desc_idx_q <= '0;
      next_valid_q <= 1'b0;
    end else begin
      eng_state_q <= eng_state_d;
      ready_q <= ready_d;
      prep_q <= prep_d;
      desc_idx_q <= desc_idx_d;
      next_valid_q <= next_valid_d;
    end
  end

  assign ready_o = ready_q;

  // Take the descriptor off the macro
  // Range 0 always starts at pattern 0.
  assign prep_land = (eng_state_q == EngPrepLand);
  assign desc_load = prep_land || (eng_state_q == EngReadOdd);
  assign desc_d.reachable = prep_land ||
                            ((desc_idx_q < cfg_i.mask_ranges) && (lane_first > next_first_q));
  assign desc_d.set = lane_set;
  assign desc_d.first = prep_land ? '0 : lane_first;

  // Hold the descriptor and the next range on gated clocks
  // Both are loaded in single cycles, so clock gates replace 51 enable
  // multiplexers. Neither needs a reset, because the engine loads the
  // descriptor before its first advance and next_valid_q guards the range.
  kl_clock_gate u_desc_gate (
      .clk_i    (clk_i),
      .en_i     (desc_load),
      .test_en_i(test_en_i),
      .clk_o    (desc_clk)
  );

  always_ff @(posedge desc_clk) begin
    desc_q <= desc_d;
  end

  kl_clock_gate u_next_gate (
      .clk_i    (clk_i),
      .en_i     (advance),
      .test_en_i(test_en_i),
      .clk_o    (next_clk)
  );

  always_ff @(posedge next_clk) begin
    next_first_q <= desc_q.first;
    fill_set_q   <= desc_q.set;
  end

  // Load the mask banks
  // Each bank sits on its own gated clock instead of 400 enable multiplexers.
  assign active_load = advance;
  assign shadow_load = (eng_state_q == EngReadEven) || (eng_state_q == EngLand);

  kl_clock_gate u_active_gate (
      .clk_i    (clk_i),
      .en_i     (active_load),
      .test_en_i(test_en_i),
      .clk_o    (active_clk)
  );

  kl_clock_gate u_shadow_gate (
      .clk_i    (clk_i),
      .en_i     (shadow_load),
      .test_en_i(test_en_i),
      .clk_o    (shadow_clk)
  );

  always_ff @(posedge active_clk) begin
    active_q <= shadow_q;
  end

  // Shift the set in from the macro output
  // Two loads leave the odd word's low bits on chains 256 to 399 and the even
  // word on chains 0 to 255, so the bank needs no select.
  always_ff @(posedge shadow_clk) begin
    shadow_q <= {shadow_q[UpperChains-1:0], ram_rdata};
  end

  // Serve the table window
  assign tbl_word  = tbl_req_i.addr[TableAddrWidth-1:LaneIdxWidth];
  assign tbl_lane  = tbl_req_i.addr[LaneIdxWidth-1:0];
  assign tbl_strb  = tbl_req_i.strb;
  assign tbl_wdata = tbl_req_i.wdata;
  assign tbl_start = tbl_idle && tbl_req_i.req && !eng_req && (eng_state_q == EngIdle) && !start_i;

  kl_tbl_seq u_tbl_seq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .go_i       (tbl_start),
      .write_i    (tbl_req_i.write),
      .idle_o     (tbl_idle),
      .data_o     (tbl_data),
      .busy_next_o(tbl_busy_next),
      .ram_req_o  (tbl_req),
      .ram_write_o(tbl_write),
      .ack_o      (tbl_ack)
  );

  // Answer a read straight from the macro output
  // No access is made in the data cycle of a read, so the macro still holds
  // the word in the acknowledge cycle and no holding register is needed.
  assign tbl_rsp_o.ack   = tbl_ack;
  assign tbl_rsp_o.rdata = ~rdata_lane;

  // Decode the written bytes one cycle early
  // The request is held until the acknowledge, so the byte selects and the
  // inverted write data are registered on every edge and hold the request's
  // value in the data cycle. Both select senses come from flops, which leaves
  // one AND-OR cell per bit.
  for (genvar k = 0; k < MaskRamBytes; k++) begin : gen_select
    assign byte_new_d[k] = (tbl_lane == LaneIdxWidth'(k / LaneBytes)) && tbl_strb[k%LaneBytes];
  end

  always_ff @(posedge clk_i) begin
    byte_new_q     <= byte_new_d;
    byte_old_q     <= ~byte_new_d;
    wdata_stored_q <= ~tbl_wdata;
  end

  // Merge the write lane
  // The merge works on the macro output of the read one cycle earlier and
  // goes straight back into the write data, which saves a 256-bit holding
  // register.
  for (genvar k = 0; k < MaskRamBytes; k++) begin : gen_merge
    assign ram_wdata[k*ByteWidth+:ByteWidth] =
        ({ByteWidth{byte_new_q[k]}} & wdata_stored_q[(k%LaneBytes)*ByteWidth+:ByteWidth])
        | ({ByteWidth{byte_old_q[k]}} & ram_rdata[k*ByteWidth+:ByteWidth]);
  end

  // Share the macro port
  assign ram_req   = eng_req || tbl_req;
  assign ram_write = tbl_write;
  assign ram_addr  = eng_req ? eng_addr : tbl_word;

  // Take the write data on the falling edge for the macro's hold time, as
  // kl_prpg does. Every source of ram_wdata is rising-edge logic.
  kl_ram_sp #(
      .Words    (MaskRamWords),
      .DataWidth(MaskRamDataWidth),
      .FallWdata(1'b1)
  ) u_mask_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .write_i(ram_write),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // The assertions are disabled by the reset that also clears the flops.
  /* verilator lint_off SYNCASYNCNET */

  // Masking and handshakes
  `KL_ASSERT(MaskedChainZero_A, !$isunknown(active_q) |-> ((masked_o & ~active_q) == '0), clk_i,
             rst_ni)
  `KL_ASSERT(TblAckWithReq_A, tbl_rsp_o.ack |-> tbl_req_i.req, clk_i, rst_ni)
  `KL_ASSERT(TblAckPulse_A, tbl_rsp_o.ack |=> !tbl_rsp_o.ack, clk_i, rst_ni)
  `KL_ASSERT(EventWhenReady_A, event_i.valid |-> ready_q, clk_i, rst_ni)
  `KL_ASSERT(PortShared_A, !(eng_req && tbl_data), clk_i, rst_ni)

  // Early decodes and the read word held for the acknowledge
  `KL_ASSERT(LaneHotTracks_A, lane_hot_q == Lanes'(1) << lane_sel, clk_i, rst_ni)
  `KL_ASSERT(ByteSelectTracks_A, tbl_data |-> byte_new_q == byte_new_d, clk_i, rst_ni)
  `KL_ASSERT(ByteSelectOneHot_A, tbl_data |-> (byte_new_q ^ byte_old_q) == '1, clk_i, rst_ni)
  `KL_ASSERT(TblReadHeld_A, tbl_data && !tbl_req_i.write |-> !ram_req, clk_i, rst_ni)

  /* verilator lint_on SYNCASYNCNET */

endmodule
