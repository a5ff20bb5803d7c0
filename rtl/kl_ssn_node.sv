// Streaming-scan network node

`include "kl_assert.svh"

module kl_ssn_node
  import kl_ssn_pkg::*;
#(
    parameter int unsigned NodeIndex = 0,
    parameter logic [GroupWidth-1:0] NodeGroup = 0
) (
    input  logic             tck_i,
    input  logic             rst_ni,
    input  logic             tdr_rst_ni,
    input  logic             ssn_en_i,
    input  kl_ssn_word_t     ring_i,
    output kl_ssn_word_t     ring_o,
    input  kl_ssn_tdr_port_t chip_i,
    output kl_ssn_tdr_port_t inst_o,
    input  logic             inst_tdo_i
);

  localparam int unsigned SeedEntries = SeedCredits;
  localparam int unsigned CmdDataWidth = 32;
  localparam int unsigned DataIdxWidth = 2;
  localparam int unsigned DroppedWidth = 2;
  localparam logic [AddrWidth-1:0] NodeAddr = AddrWidth'(NodeIndex);
  localparam logic [AddrWidth-1:0] GroupAddr = AddrGroupBase + AddrWidth'(NodeGroup);
  localparam logic [MaxNodes-1:0] CreditBit = MaxNodes'(1) << NodeIndex;

  // Word positions in a slot
  localparam logic [WordIdxWidth-1:0] WordHeader = 3'd0;
  localparam logic [WordIdxWidth-1:0] WordTag = 3'd1;
  localparam logic [WordIdxWidth-1:0] WordData = 3'd2;
  localparam logic [WordIdxWidth-1:0] WordLast = 3'd5;
  localparam logic [WordIdxWidth-1:0] WordOutside = 3'd6;

  typedef enum logic {
    EntryFree    = 1'b0,
    EntryWaiting = 1'b1
  } entry_state_e;

  // Reject a node or group outside the ring
  if (NodeIndex >= MaxNodes || 32'(NodeGroup) >= MaxGroups) begin : gen_bad_index
    $error("kl_ssn_node: node index or group out of range");
  end

  // Ring stage
  kl_ssn_word_t                                           ring_q;
  kl_ssn_word_t                                           ring_d;
  logic               [  WordIdxWidth-1:0]                word_q;
  logic               [  WordIdxWidth-1:0]                word_idx;
  logic               [  DataIdxWidth-1:0]                data_idx;
  logic                                                   body;
  kl_ssn_header_t                                         header_in;
  kl_ssn_header_t                                         header_out;
  logic                                                   is_request;
  logic                                                   take;
  logic                                                   copy;
  logic                                                   for_node_empty;
  logic                                                   fill;
  logic                                                   free_slot;
  logic                                                   credit_out;
  logic                                                   touch;

  // Slot action, decided at the header
  logic                                                   respond_q;
  logic                                                   respond_d;
  logic                                                   clear_q;
  logic                                                   clear_d;
  logic                                                   store_seed_q;
  logic                                                   store_seed_d;
  logic                                                   store_cmd_q;
  logic                                                   store_cmd_d;

  // Seed buffer
  entry_state_e       [   SeedEntries-1:0]                entry_q;
  entry_state_e       [   SeedEntries-1:0]                entry_d;
  logic                                                   updated_q;
  logic                                                   updated_d;
  logic               [   SeedEntries-1:0]                after_q;
  logic               [   SeedEntries-1:0]                after_d;
  logic               [   SeedEntries-1:0][WordWidth-1:0] seq_q;
  logic               [   SeedEntries-1:0][WordWidth-1:0] seq_d;
  logic               [   SeedEntries-1:0][DataWidth-1:0] seed_q;
  logic               [   SeedEntries-1:0][DataWidth-1:0] seed_d;
  logic                                                   head_q;
  logic                                                   head_d;
  logic                                                   fill_entry_q;
  logic                                                   fill_entry_d;
  logic               [   SeedEntries-1:0]                held;
  logic                                                   tail;
  logic                                                   next_valid;
  logic                                                   next_idx;
  logic                                                   seed_first;
  logic                                                   credit_in;
  logic               [   CreditWidth-1:0]                credits_q;
  logic               [   CreditWidth-1:0]                credits_d;

  // Command register
  logic                                                   cmd_held_q;
  logic                                                   cmd_held_d;
  logic                                                   cmd_started_q;
  logic                                                   cmd_started_d;
  kl_ssn_kind_e                                           cmd_kind_q;
  kl_ssn_kind_e                                           cmd_kind_d;
  logic               [     WordWidth-1:0]                cmd_tag_q;
  logic               [     WordWidth-1:0]                cmd_tag_d;
  logic               [  CmdDataWidth-1:0]                cmd_data_q;
  logic               [  CmdDataWidth-1:0]                cmd_data_d;
  logic                                                   cmd_engine;
  logic                                                   cmd_turn;

  // Node-local work
  logic                                                   local_go;
  logic                                                   local_write;
  logic                                                   config_known;
  logic                                                   config_write;
  logic                                                   flush_write;
  logic                                                   flush_drop;
  logic               [  DroppedWidth-1:0]                dropped_q;
  logic               [  DroppedWidth-1:0]                dropped_d;
  logic               [WaitLimitWidth-1:0]                wait_limit_q;
  logic               [WaitLimitWidth-1:0]                wait_limit_d;
  logic               [      GapWidth-1:0]                gap_q;
  logic               [      GapWidth-1:0]                gap_d;
  logic               [  SettingWidth-1:0]                config_value;
  kl_ssn_result_tag_t                                     config_tag;
  kl_ssn_error_tag_t                                      flushed_tag;
  kl_ssn_result_tag_t                                     flush_tag;
  kl_ssn_rsp_t                                            config_rsp;
  kl_ssn_rsp_t                                            flushed_rsp;
  kl_ssn_rsp_t                                            flush_rsp;

  // Response register
  logic                                                   rsp_full_q;
  logic                                                   rsp_full_d;
  kl_ssn_rsp_t                                            rsp_q;
  kl_ssn_rsp_t                                            rsp_d;
  logic               [     WordWidth-1:0]                rsp_word;
  logic                                                   rsp_take;

  // Engine interface
  logic                                                   job_valid;
  kl_ssn_job_t                                            job;
  logic                                                   seed_update;
  logic                                                   seed_free;
  logic                                                   cmd_start;
  logic                                                   cmd_done;
  logic                                                   rsp_valid;
  kl_ssn_rsp_t                                            rsp;
  logic                                                   rsp_ready;
  logic                                                   hold;
  logic                                                   idle;

  // Count the word position at the input
  always_comb begin
    if (ring_i.first) begin
      word_idx = WordHeader;
    end else if (word_q < WordOutside) begin
      word_idx = word_q + 3'd1;
    end else begin
      word_idx = WordOutside;
    end
  end

  assign body = !ring_i.first && word_idx != WordHeader && word_idx <= WordLast;
  assign data_idx = DataIdxWidth'(word_idx - WordData);

  // Decode the header
  assign header_in = kl_ssn_header_t'(ring_i.data);
  assign is_request = kl_ssn_is_request(header_in.kind);
  assign take = ring_i.first && is_request && header_in.addr == NodeAddr;
  assign copy = ring_i.first && is_request && header_in.addr == GroupAddr;
  assign for_node_empty = header_in.kind == KindEmpty
                          && (header_in.addr == AddrHost || header_in.addr == NodeAddr);
  assign fill = ring_i.first && rsp_full_q && (take || for_node_empty);
  assign free_slot = take && !rsp_full_q;
  assign credit_out = ring_i.first && credits_q != '0;

  // Pick the response word
  always_comb begin
    if (word_idx == WordTag) begin
      rsp_word = rsp_q.tag;
    end else begin
      rsp_word = rsp_q.data[WordWidth*data_idx+:WordWidth];
    end
  end

  // Build the outgoing word
  always_comb begin
    header_out = header_in;
    if (credit_out) header_out.credit = header_in.credit | CreditBit;
    if (fill) begin
      header_out.kind = rsp_q.kind;
      header_out.addr = NodeAddr;
    end else if (free_slot) begin
      header_out.kind = KindEmpty;
      header_out.addr = AddrHost;
    end

    ring_d = ring_i;
    if (ring_i.first) begin
      ring_d.data = header_out;
    end else if (body && respond_q) begin
      ring_d.data = rsp_word;
    end else if (body && clear_q) begin
      ring_d.data = '0;
    end
  end

  // Decide the slot action at its header
  always_comb begin
    respond_d    = respond_q;
    clear_d      = clear_q;
    store_seed_d = store_seed_q;
    store_cmd_d  = store_cmd_q;
    if (ring_i.first) begin
      respond_d    = fill;
      clear_d      = free_slot;
      store_seed_d = (take || copy) && header_in.kind == KindSeed;
      store_cmd_d  = (take || copy) && header_in.kind != KindSeed;
    end
  end

  // Order the seed buffer
  // The entries form a queue of two, oldest at head_q, because seeds leave
  // only as the oldest one held.
  always_comb begin
    for (int unsigned entry = 0; entry < SeedEntries; entry++) begin
      held[entry] = entry_q[entry] != EntryFree;
    end
    tail = held[head_q] ? !head_q : head_q;

    next_valid = 1'b1;
    next_idx = head_q;
    if (entry_q[head_q] == EntryWaiting) begin
      next_idx = head_q;
    end else if (entry_q[!head_q] == EntryWaiting) begin
      next_idx = !head_q;
    end else begin
      next_valid = 1'b0;
    end
  end

  // Serve seeds ahead of a command that arrived after them
  assign seed_first = next_valid && !after_q[next_idx];
  assign cmd_engine = cmd_kind_q inside {KindWrite, KindRead, KindCollect};
  assign cmd_turn   = cmd_held_q && !seed_first;

  // Present the next job
  always_comb begin
    job_valid = 1'b0;
    job       = '{kind: JobSeed, tag: seq_q[next_idx], data: seed_q[next_idx]};
    if (seed_first) begin
      job_valid = 1'b1;
    end else if (cmd_turn && cmd_engine && !cmd_started_q) begin
      job_valid = 1'b1;
      job.tag   = WordWidth'(cmd_tag_q[RegAddrWidth-1:0]);
      job.data  = DataWidth'(cmd_data_q);
      unique case (cmd_kind_q)
        KindWrite: job.kind = JobWrite;
        KindRead:  job.kind = JobRead;
        default: begin
          job.kind = JobCollect;
          job.data = '0;
        end
      endcase
    end
  end

  // Stop the engine for CONFIG at its turn and for FLUSH at once
  assign hold = cmd_held_q && (cmd_kind_q == KindFlush || (cmd_kind_q == KindConfig && cmd_turn));
  assign local_go = hold && idle;
  assign local_write = local_go && !rsp_full_q;
  assign rsp_ready = !rsp_full_q && !local_go;
  assign rsp_take = rsp_valid && rsp_ready;

  // Look up the setting
  assign config_known = cmd_tag_q inside {SettingWaitLimit, SettingGap};
  assign flush_drop = entry_q[head_q] == EntryWaiting && !after_q[head_q];
  assign flush_write = local_write && cmd_kind_q == KindFlush;

  always_comb begin
    config_value = '0;
    if (cmd_tag_q == SettingWaitLimit) begin
      config_value = cmd_data_q[SettingWidth-1:0];
    end else if (cmd_tag_q == SettingGap) begin
      config_value = SettingWidth'(cmd_data_q[GapWidth-1:0]);
    end
  end

  // Write the setting
  assign config_write = local_write && cmd_kind_q == KindConfig;
  assign wait_limit_d = config_write && cmd_tag_q == SettingWaitLimit ?
      cmd_data_q[WaitLimitWidth-1:0] : wait_limit_q;
  assign gap_d = config_write && cmd_tag_q == SettingGap ? cmd_data_q[GapWidth-1:0] : gap_q;

  // Build the node's own responses
  assign config_tag = '{
          answer: AnswerConfig,
          code: config_known ? CodeOk : CodeSlverr,
          addr: cmd_tag_q[RegAddrWidth-1:0]
      };
  assign flushed_tag = '{code: ErrSeedFlushed, reserved: '0, kind: KindSeed, addr: NodeAddr};
  assign flush_tag = '{answer: AnswerFlush, code: CodeOk, addr: '0};
  assign config_rsp = '{kind: KindResult, tag: config_tag, data: DataWidth'(config_value)};
  assign flushed_rsp = '{kind: KindError, tag: flushed_tag, data: DataWidth'(seq_q[head_q])};
  assign flush_rsp = '{kind: KindResult, tag: flush_tag, data: DataWidth'(dropped_q)};

  assign credit_in = seed_update || (seed_free && !updated_q) || (flush_write && flush_drop);

  // Track the updated seed that the engine still has to confirm
  assign updated_d = seed_update || (updated_q && !seed_free);

  // Update the buffers, the command and the response
  always_comb begin
    entry_d       = entry_q;
    after_d       = after_q;
    seq_d         = seq_q;
    seed_d        = seed_q;
    head_d        = head_q;
    fill_entry_d  = fill_entry_q;
    cmd_held_d    = cmd_held_q;
    cmd_started_d = cmd_started_q;
    cmd_kind_d    = cmd_kind_q;
    cmd_tag_d     = cmd_tag_q;
    cmd_data_d    = cmd_data_q;
    dropped_d     = dropped_q;
    rsp_full_d    = rsp_full_q;
    rsp_d         = rsp_q;

    // Open a request at its header
    if (ring_i.first && store_seed_d) fill_entry_d = tail;
    if (ring_i.first && store_cmd_d) cmd_kind_d = header_in.kind;

    // Shift the seed words in, tag first
    if (body && store_seed_q) begin
      {seed_d[fill_entry_q], seq_d[fill_entry_q]} = {ring_i.data, seed_q[fill_entry_q]};
    end

    // Shift the command words in, of which only the tag and data 31:0 count
    if (body && store_cmd_q && word_idx <= WordData + 3'd1) begin
      {cmd_data_d, cmd_tag_d} = {ring_i.data, cmd_data_q};
    end

    // Follow the engine
    // An updated seed leaves the buffer at once, because the engine keeps its
    // sequence number until the confirmation. A free with no updated seed in
    // the engine drops the presented seed, which never got its update.
    if (seed_update || (seed_free && !updated_q)) begin
      entry_d[head_q] = EntryFree;
      head_d          = !head_q;
    end
    if (cmd_start) cmd_started_d = 1'b1;
    if (cmd_done) begin
      cmd_held_d    = 1'b0;
      cmd_started_d = 1'b0;
    end

    // Send the response and take the next one
    if (body && respond_q && word_idx == WordLast) rsp_full_d = 1'b0;
    if (rsp_take) begin
      rsp_full_d = 1'b1;
      rsp_d      = rsp;
      // Label engine errors with this node, because the engine has no index
      if (rsp.kind == KindError) rsp_d.tag[AddrWidth-1:0] = NodeAddr;
    end

    // Answer CONFIG
    if (config_write) begin
      rsp_full_d = 1'b1;
      rsp_d      = config_rsp;
      cmd_held_d = 1'b0;
    end

    // Drop one seed per response, then answer FLUSH
    if (flush_write && flush_drop) begin
      rsp_full_d      = 1'b1;
      rsp_d           = flushed_rsp;
      entry_d[head_q] = EntryFree;
      head_d          = !head_q;
      dropped_d       = dropped_q + 2'd1;
    end else if (flush_write) begin
      rsp_full_d = 1'b1;
      rsp_d      = flush_rsp;
      dropped_d  = '0;
      cmd_held_d = 1'b0;
    end

    // Complete a request at its last word
    if (body && store_cmd_q && word_idx == WordLast) cmd_held_d = 1'b1;
    if (body && store_seed_q && word_idx == WordLast) entry_d[fill_entry_q] = EntryWaiting;

    // Count the credits to return
    credits_d = credits_q + CreditWidth'(credit_in) - CreditWidth'(credit_out);

    // Mark seeds that arrive while a command is held
    // A seed completing on this edge sees the command register as it will
    // be after the edge, and every mark clears once no command is held.
    if (body && store_seed_q && word_idx == WordLast) after_d[fill_entry_q] = 1'b1;
    if (!cmd_held_d) after_d = '0;
  end

  // Registers
  always_ff @(posedge tck_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_q        <= '0;
      word_q        <= WordOutside;
      respond_q     <= 1'b0;
      clear_q       <= 1'b0;
      store_seed_q  <= 1'b0;
      store_cmd_q   <= 1'b0;
      entry_q       <= {SeedEntries{EntryFree}};
      after_q       <= '0;
      head_q        <= 1'b0;
      fill_entry_q  <= 1'b0;
      credits_q     <= '0;
      cmd_held_q    <= 1'b0;
      cmd_started_q <= 1'b0;
      cmd_kind_q    <= KindEmpty;
      dropped_q     <= '0;
      wait_limit_q  <= WaitLimitReset;
      gap_q         <= GapReset;
      rsp_full_q    <= 1'b0;
      updated_q     <= 1'b0;
    end else begin
      ring_q        <= ring_d;
      word_q        <= word_idx;
      respond_q     <= respond_d;
      clear_q       <= clear_d;
      store_seed_q  <= store_seed_d;
      store_cmd_q   <= store_cmd_d;
      entry_q       <= entry_d;
      after_q       <= after_d;
      head_q        <= head_d;
      fill_entry_q  <= fill_entry_d;
      credits_q     <= credits_d;
      cmd_held_q    <= cmd_held_d;
      cmd_started_q <= cmd_started_d;
      cmd_kind_q    <= cmd_kind_d;
      dropped_q     <= dropped_d;
      wait_limit_q  <= wait_limit_d;
      gap_q         <= gap_d;
      rsp_full_q    <= rsp_full_d;
      updated_q     <= updated_d;
    end
  end

  // Data registers, read only while their entry, command or response is valid
  always_ff @(posedge tck_i) begin
    seq_q      <= seq_d;
    seed_q     <= seed_d;
    cmd_tag_q  <= cmd_tag_d;
    cmd_data_q <= cmd_data_d;
    rsp_q      <= rsp_d;
  end

  assign ring_o = ring_q;

  kl_ssn_tdr u_tdr (
      .tck_i        (tck_i),
      .rst_ni       (rst_ni),
      .tdr_rst_ni   (tdr_rst_ni),
      .ssn_en_i     (ssn_en_i),
      .job_valid_i  (job_valid),
      .job_i        (job),
      .seed_update_o(seed_update),
      .seed_free_o  (seed_free),
      .cmd_start_o  (cmd_start),
      .cmd_done_o   (cmd_done),
      .rsp_valid_o  (rsp_valid),
      .rsp_o        (rsp),
      .rsp_ready_i  (rsp_ready),
      .hold_i       (hold),
      .idle_o       (idle),
      .wait_limit_i (wait_limit_q),
      .gap_i        (gap_q),
      .chip_i       (chip_i),
      .inst_o       (inst_o),
      .inst_tdo_i   (inst_tdo_i)
  );

  // Slots the node leaves alone
  always_comb begin
    if (ring_i.first) begin
      touch = fill || free_slot || credit_out;
    end else begin
      touch = body && (respond_q || clear_q);
    end
  end

  // The assertions are disabled by the reset that also clears the flops.
  /* verilator lint_off SYNCASYNCNET */

  // Arrivals stay within the buffers
  `KL_ASSERT(SeedRoom_A, ring_i.first && store_seed_d |-> !(&held), tck_i, rst_ni)
  `KL_ASSERT(SeedIntoFree_A, body && store_seed_q |-> entry_q[fill_entry_q] == EntryFree, tck_i,
             rst_ni)
  `KL_ASSERT(CmdRoom_A, ring_i.first && store_cmd_d |-> !cmd_held_q, tck_i, rst_ni)
  `KL_ASSERT(CmdStoreFree_A, body && store_cmd_q |-> !cmd_held_q, tck_i, rst_ni)
  `KL_ASSERT(CreditMax_A, credits_q <= CreditWidth'(SeedCredits), tck_i, rst_ni)
  `KL_ASSERT(CreditBitClear_A, ring_i.first |-> !header_in.credit[NodeIndex], tck_i, rst_ni)
  `KL_ASSERT(QueueOrder_A, held[!head_q] |-> held[head_q], tck_i, rst_ni)
  `KL_ASSERT(AfterOnlyHeld_A, after_q != '0 |-> cmd_held_q, tck_i, rst_ni)

  // Count the edges out of reset for FirstCadence_A
  // Its $past terms look six edges back, where a short reset leaves headers
  // from before it, so the check starts on the sixth edge after the reset.
`ifndef KL_ASSERT_OFF
  logic [2:0] cadence_edges_q;

  always_ff @(posedge tck_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cadence_edges_q <= '0;
    end else if (cadence_edges_q != 3'd6) begin
      cadence_edges_q <= cadence_edges_q + 3'd1;
    end
  end
`endif

  // Ring stage
  `KL_ASSERT(FirstCopy_A, ring_o.first == $past(ring_i.first), tck_i, rst_ni)
  `KL_ASSERT(FirstCadence_A, cadence_edges_q == 3'd6 && ring_i.first && $past(ring_i.first, 6)
                             |=> ring_o.first && $past(ring_o.first, 6), tck_i, rst_ni)
  `KL_ASSERT(PassCopy_A, !touch |=> ring_o == $past(ring_i), tck_i, rst_ni)
  `KL_ASSERT(FillHasResponse_A, respond_q && body |-> rsp_full_q, tck_i, rst_ni)
  `KL_ASSERT(ResponseKind_A, rsp_full_q |-> kl_ssn_is_response(rsp_q.kind), tck_i, rst_ni)

  // Engine handshakes
  `KL_ASSERT(JobStable_A,
             job_valid && !(seed_update || seed_free || cmd_start) && !idle |=> job_valid && $stable
             (job), tck_i, rst_ni)
  `KL_ASSERT(SeedUpdatePresented_A, seed_update |-> job_valid && job.kind == JobSeed, tck_i, rst_ni)
  `KL_ASSERT(SeedFreeHeld_A, seed_free && !updated_q |-> held[head_q], tck_i, rst_ni)
  `KL_ASSERT(OneUpdated_A, seed_update |-> !updated_q, tck_i, rst_ni)
  `KL_ASSERT(UpdateFreeApart_A, !(seed_update && seed_free), tck_i, rst_ni)
  `KL_ASSERT(CmdStartPresented_A, cmd_start |-> job_valid && job.kind != JobSeed, tck_i, rst_ni)
  `KL_ASSERT(CmdDoneStarted_A, cmd_done |-> cmd_started_q, tck_i, rst_ni)
  `KL_ASSERT(RspHeld_A, rsp_valid && !rsp_ready |=> rsp_valid && $stable(rsp), tck_i, rst_ni)
  `KL_ASSERT(RspNotIdle_A, idle |-> !rsp_valid, tck_i, rst_ni)
  `KL_ASSERT(IdleNoUpdated_A, hold && idle |-> !updated_q, tck_i, rst_ni)
  `KL_ASSERT(SettingsWhileIdle_A, $changed(wait_limit_q) || $changed(gap_q) |-> $past(idle), tck_i,
             rst_ni)

  // Slots
  `KL_COVER(TakeFill_C, take && fill, tck_i, rst_ni)
  `KL_COVER(TakeFree_C, free_slot, tck_i, rst_ni)
  `KL_COVER(GroupCopy_C, copy, tck_i, rst_ni)
  `KL_COVER(FreeEmptyFill_C, fill && header_in.kind == KindEmpty && header_in.addr == AddrHost,
            tck_i, rst_ni)
  `KL_COVER(ReservedFill_C, fill && header_in.kind == KindEmpty && header_in.addr == NodeAddr,
            tck_i, rst_ni)
  `KL_COVER(CreditReturn_C, credit_out, tck_i, rst_ni)

  // Node-local work
  `KL_COVER(Config_C, config_write && config_known, tck_i, rst_ni)
  `KL_COVER(ConfigUnknown_C, config_write && !config_known, tck_i, rst_ni)
  `KL_COVER(Flush0_C, flush_write && !flush_drop && dropped_q == 2'd0, tck_i, rst_ni)
  `KL_COVER(Flush1_C, flush_write && !flush_drop && dropped_q == 2'd1, tck_i, rst_ni)
  `KL_COVER(Flush2_C, flush_write && !flush_drop && dropped_q == 2'd2, tck_i, rst_ni)

  // Arrival order
  `KL_COVER(CmdBehindSeed_C, cmd_held_q && seed_first, tck_i, rst_ni)
  `KL_COVER(SeedBehindCmd_C, next_valid && after_q[next_idx], tck_i, rst_ni)

  /* verilator lint_on SYNCASYNCNET */

endmodule
