// Memory BIST collar

`include "kl_assert.svh"

module kl_mbist_collar
  import kl_mbist_pkg::*;
#(
    parameter int unsigned MemIndex = 0,
    parameter int unsigned Words = 256,
    parameter int unsigned DataBits = 32,
    parameter int unsigned SpareRows = 2,
    parameter int unsigned SpareIos = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic por_ni,
    input logic test_en_i,

    // BIST side
    input  kl_mbist_op_t     op_i,
    output kl_mbist_fail_t   record_o,
    input  logic             bist_sel_i,
    input  logic             stage_we_i,
    input  kl_mbist_repair_t stage_data_i,
    input  logic             commit_i,
    output kl_mbist_repair_t repair_o,

    // Functional port
    input  logic                     func_ce_i,
    input  logic                     func_we_i,
    input  logic [$clog2(Words)-1:0] func_addr_i,
    input  logic [     DataBits-1:0] func_wdata_i,
    output logic [     DataBits-1:0] func_rdata_o,
    output logic                     busy_o
);

  localparam int unsigned Columns = DataBits + SpareIos;
  localparam int unsigned WordAddrWidth = $clog2(Words);
  localparam logic [MemIdxWidth-1:0] MemId = MemIdxWidth'(MemIndex);

  // Column index split for the repair decode
  localparam int unsigned LowBits = ColWidth / 2;
  localparam int unsigned GroupCount = (Columns >> LowBits) + 1;
  localparam int unsigned OffsetCount = 2 ** LowBits;

  // Reject geometries outside the supported range
  if (Words < MinWords || Words > MaxWords || Columns < MinColumns || Columns > MaxColumns ||
      SpareRows > MaxSpareRows || SpareIos > MaxSpareIos) begin : gen_bad_geometry
    $error("kl_mbist_collar: geometry out of range");
  end

  // Reset repair: no spare row, the spare IOs removed
  function automatic kl_mbist_repair_t reset_repair();
    kl_mbist_repair_t repair;
    repair = '0;
    for (int k = 0; k < int'(SpareIos); k++) begin
      repair.cols[k] = ColWidth'(Columns - SpareIos + k);
    end
    return repair;
  endfunction

  localparam kl_mbist_repair_t RepairReset = reset_repair();

  // Keep the entries that the memory has and clear the others
  function automatic kl_mbist_repair_t present_entries(input kl_mbist_repair_t value);
    kl_mbist_repair_t kept;
    kept = '0;
    for (int r = 0; r < int'(SpareRows); r++) begin
      kept.rows[r] = value.rows[r];
    end
    for (int k = 0; k < int'(SpareIos); k++) begin
      kept.cols[k] = value.cols[k];
    end
    return kept;
  endfunction

  // Background bit of a word parity and a column parity
  function automatic logic background_bit(input kl_mbist_bg_e background, input logic row_odd,
                                          input logic col_odd);
    unique case (background)
      BgChecker: return row_odd ^ col_odd;
      BgRow: return row_odd;
      BgColumn: return col_odd;
      default: return 1'b0;
    endcase
  endfunction

  // Spread the even and odd column bits over a word
  function automatic logic [Columns-1:0] stripes(input logic even, input logic odd);
    logic [Columns-1:0] word;
    for (int c = 0; c < Columns; c++) begin
      word[c] = c[0] ? odd : even;
    end
    return word;
  endfunction

  // Read context of a BIST access, registered with the macro access
  typedef struct packed {
    logic                    read;
    logic                    last;
    logic                    repaired;
    logic [AddrWidth-1:0]    addr;
    kl_mbist_tag_t           tag;
    logic                    even;
    logic                    odd;
    logic [MaxSpareRows-1:0] hit;
  } read_context_t;

  // Functional input stage
  logic                                               func_ce_q;
  logic                                               func_we_q;
  logic             [WordAddrWidth-1:0]               func_addr_q;
  logic             [     DataBits-1:0]               func_wdata_q;

  // BIST pipeline
  kl_mbist_op_t                                       op_d;
  // The memory index is matched ahead of the register
  /* verilator lint_off UNUSEDSIGNAL */
  kl_mbist_op_t                                       op_q;
  /* verilator lint_on UNUSEDSIGNAL */
  read_context_t                                      context_d;
  read_context_t                                      context_q;
  kl_mbist_fail_t                                     record_d;
  kl_mbist_fail_t                                     record_q;
  logic                                               op_mine;
  logic                                               bist_access;
  logic                                               pattern_even;
  logic                                               pattern_odd;
  logic             [      Columns-1:0]               pattern;
  logic             [      Columns-1:0]               expected;
  logic             [      Columns-1:0]               fail_columns;
  logic             [              1:0]               fail_count;
  logic             [     ColWidth-1:0]               fail_col0;
  logic             [     ColWidth-1:0]               fail_col1;

  // Macro port
  logic                                               func_access;
  logic                                               macro_req;
  logic                                               macro_write;
  logic             [WordAddrWidth-1:0]               macro_addr;
  logic             [      Columns-1:0]               macro_wdata;
  logic             [      Columns-1:0]               macro_rdata;
  logic             [     DataBits-1:0]               data_word;

  // Repair
  kl_mbist_repair_t                                   stage_q;
  kl_mbist_repair_t                                   repair_q;
  logic                                               commit_sync;
  logic             [  MaxSpareIos-1:0][   Columns:0] removed_at;
  logic             [      Columns-1:0]               write_shift_one;
  logic             [      Columns-1:0]               write_shift_two;
  logic             [    Columns+2-1:0]               data_padded;
  logic             [      Columns-1:0]               steered_wdata;
  logic             [    Columns+2-1:0]               rdata_padded;
  logic             [     DataBits-1:0]               steered_rdata;
  logic             [     DataBits-1:0]               read_word;

  // Spare rows
  logic             [    AddrWidth-1:0]               access_addr;
  logic             [ MaxSpareRows-1:0]               row_match;
  logic             [ MaxSpareRows-1:0]               row_select;
  logic                                               row_write;
  logic             [ MaxSpareRows-1:0]               spare_we;
  logic             [ MaxSpareRows-1:0][DataBits-1:0] spare_word;
  logic             [ MaxSpareRows-1:0]               read_hit;
  logic                                               func_read_q;
  logic                                               unused_spares;
  logic             [ MaxSpareRows-1:0]               func_hit_q;

  // Register the functional port on the falling edge
  // The port is launched by rising-edge flops outside the block with little
  // delay, so the falling edge gives it half a cycle of hold margin.
  always_ff @(negedge clk_i or negedge por_ni) begin
    if (!por_ni) begin
      func_ce_q <= 1'b0;
    end else begin
      func_ce_q <= func_ce_i;
    end
  end

  always_ff @(negedge clk_i) begin
    func_we_q    <= func_we_i;
    func_addr_q  <= func_addr_i;
    func_wdata_q <= func_wdata_i;
  end

  // Refuse accesses in reset and while the BIST owns the macro
  assign busy_o = !por_ni || bist_sel_i;
  assign func_access = func_ce_q && !busy_o;

  // Stage a new repair
  always_ff @(posedge clk_i or negedge por_ni) begin
    if (!por_ni) begin
      stage_q <= RepairReset;
    end else if (stage_we_i) begin
      stage_q <= present_entries(stage_data_i);
    end
  end

  // Bring the commit over to the functional reset
  // A BIST reset that cuts the pulse leaves the old repair in force.
  kl_sync u_commit_sync (
      .clk_i (clk_i),
      .rst_ni(por_ni),
      .d_i   (commit_i),
      .q_o   (commit_sync)
  );

  // Load the repair register
  always_ff @(posedge clk_i or negedge por_ni) begin
    if (!por_ni) begin
      repair_q <= RepairReset;
    end else if (commit_sync) begin
      repair_q <= stage_q;
    end
  end

  assign repair_o = repair_q;

  // Decode each removed column into a thermometer
  // Bit k is set when column k is at or above the removed column. The index
  // splits into a group and an offset, and each bit joins their two short
  // thermometers with one AND-OR.
  for (genvar j = 0; j < MaxSpareIos; j++) begin : gen_removed
    if (j < SpareIos) begin : gen_present
      logic [ GroupCount-1:0] group_reached;
      logic [ GroupCount-1:0] group_passed;
      logic [OffsetCount-1:0] offset_reached;

      assign group_reached  = {GroupCount{1'b1}} << repair_q.cols[j][ColWidth-1:LowBits];
      assign group_passed   = group_reached << 1;
      assign offset_reached = {OffsetCount{1'b1}} << repair_q.cols[j][LowBits-1:0];

      for (genvar k = 0; k <= Columns; k++) begin : gen_column
        localparam int unsigned Group = k >> LowBits;
        localparam int unsigned Offset = k & (OffsetCount - 1);
        assign removed_at[j][k] = group_passed[Group]
            || (group_reached[Group] && offset_reached[Offset]);
      end
    end else begin : gen_absent
      assign removed_at[j] = '0;
    end
  end

  // Steer the write data
  // Column c takes data bit c minus the removed columns below it, so a
  // removed column carries a copy of the bit stored beside it.
  assign write_shift_one = removed_at[0][Columns-1:0] << 1;
  assign write_shift_two = removed_at[1][Columns-1:0] << 1;
  assign data_padded = {Columns'(data_word), 2'b00};

  always_comb begin
    for (int c = 0; c < Columns; c++) begin
      if (write_shift_two[c]) begin
        steered_wdata[c] = data_padded[c];
      end else if (write_shift_one[c]) begin
        steered_wdata[c] = data_padded[c+1];
      end else begin
        steered_wdata[c] = data_padded[c+2];
      end
    end
  end

  // Steer the read data
  // Data bit i sits in column i + [i >= r0] + [i >= r1 - 1].
  assign rdata_padded = (Columns + 2)'(macro_rdata);

  always_comb begin
    for (int i = 0; i < DataBits; i++) begin
      if (removed_at[1][i+1]) begin
        steered_rdata[i] = rdata_padded[i+2];
      end else if (removed_at[0][i]) begin
        steered_rdata[i] = rdata_padded[i+1];
      end else begin
        steered_rdata[i] = rdata_padded[i];
      end
    end
  end

  // Take the ops of this memory from the bus
  assign op_mine = (op_i.mem == MemId);

  always_comb begin
    op_d       = op_i;
    op_d.valid = op_i.valid && op_mine;
    op_d.last  = op_i.last && op_mine;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q <= '0;
    end else begin
      op_q <= op_d;
    end
  end

  assign bist_access = op_q.valid && bist_sel_i;

  // Generate the background word
  // Columns of equal parity carry the same bit, in raw mode by physical
  // column and in repaired mode by data bit.
  assign pattern_even = background_bit(op_q.tag.bg, op_q.addr[0], 1'b0) ^ op_q.data;
  assign pattern_odd = background_bit(op_q.tag.bg, op_q.addr[0], 1'b1) ^ op_q.data;
  assign pattern = stripes(pattern_even, pattern_odd);

  // Select the macro driver
  assign macro_req = bist_access || func_access;
  assign macro_write = bist_sel_i ? op_q.write : func_we_q;
  assign macro_addr = bist_sel_i ? op_q.addr[WordAddrWidth-1:0] : func_addr_q;
  assign data_word = bist_sel_i ? pattern[DataBits-1:0] : func_wdata_q;
  assign macro_wdata = (bist_sel_i && !op_q.repaired) ? pattern : steered_wdata;

  kl_ram_sp #(
      .Words    (Words),
      .DataWidth(Columns)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (macro_req),
      .write_i(macro_write),
      .addr_i (macro_addr),
      .wdata_i(macro_wdata),
      .rdata_o(macro_rdata)
  );

  // Match the access against the valid row entries, row 0 first
  assign access_addr = bist_sel_i ? op_q.addr : AddrWidth'(func_addr_q);

  for (genvar r = 0; r < MaxSpareRows; r++) begin : gen_row_match
    if (r < SpareRows) begin : gen_present
      assign row_match[r] = repair_q.rows[r].valid && (repair_q.rows[r].addr == access_addr);
    end else begin : gen_absent
      assign row_match[r] = 1'b0;
    end
  end

  assign row_select = {row_match[1] && !row_match[0], row_match[0]};

  // Spare rows take functional writes and BIST writes in repaired mode only
  assign row_write = bist_sel_i ? (bist_access && op_q.write && op_q.repaired)
                                : (func_access && func_we_q);
  assign spare_we = row_select & {MaxSpareRows{row_write}};

  // Clock each spare row only on its own writes
  // The rows have no reset, because they are read only under a matching
  // valid row entry, which is written first.
  for (genvar r = 0; r < MaxSpareRows; r++) begin : gen_spare
    if (r < SpareRows) begin : gen_present
      logic                row_clk;
      logic [DataBits-1:0] row_q;

      kl_clock_gate u_row_gate (
          .clk_i    (clk_i),
          .en_i     (spare_we[r]),
          .test_en_i(test_en_i),
          .clk_o    (row_clk)
      );

      always_ff @(posedge row_clk) begin
        row_q <= data_word;
      end

      assign spare_word[r] = row_q;
    end else begin : gen_absent
      assign spare_word[r] = '0;
    end
  end

  // Memories with fewer spare rows leave some of these unread
  assign unused_spares = ^{spare_we, access_addr, test_en_i};

  // Register the functional read and its row match with the access
  always_ff @(posedge clk_i or negedge por_ni) begin
    if (!por_ni) begin
      func_read_q <= 1'b0;
      func_hit_q  <= '0;
    end else begin
      func_read_q <= func_access && !func_we_q;
      func_hit_q  <= row_select & {MaxSpareRows{func_access && !func_we_q}};
    end
  end

  // Read the spare row in place of the macro on a match
  // The functional and the BIST reads never share a cycle, so their matches
  // share the multiplexer.
  assign read_hit = func_hit_q | context_q.hit;

  always_comb begin
    read_word = steered_rdata;
    if (read_hit[1]) begin
      read_word = spare_word[1];
    end
    if (read_hit[0]) begin
      read_word = spare_word[0];
    end
  end

  assign func_rdata_o = func_read_q ? read_word : '0;

  // Register the read context with the macro access
  always_comb begin
    context_d          = '0;
    context_d.read     = bist_access && !op_q.write;
    context_d.last     = op_q.last;
    context_d.repaired = op_q.repaired;
    context_d.addr     = op_q.addr;
    context_d.tag      = op_q.tag;
    context_d.even     = pattern_even;
    context_d.odd      = pattern_odd;
    context_d.hit      = row_select & {MaxSpareRows{bist_access && !op_q.write && op_q.repaired}};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      context_q <= '0;
    end else begin
      context_q <= context_d;
    end
  end

  // Compare every physical column in raw mode and the data bits in repaired mode
  assign expected = stripes(context_q.even, context_q.odd);

  always_comb begin
    fail_columns = '0;
    if (context_q.repaired) begin
      fail_columns[DataBits-1:0] = read_word ^ expected[DataBits-1:0];
    end else begin
      fail_columns = macro_rdata ^ expected;
    end
  end

  // Find the two lowest failing columns
  kl_mbist_extract #(
      .Columns(Columns)
  ) u_extract (
      .fail_i (fail_columns),
      .count_o(fail_count),
      .col0_o (fail_col0),
      .col1_o (fail_col1)
  );

  // Build the fail record or the pass-end marker
  always_comb begin
    record_d = '0;
    if (context_q.read && fail_count != 2'd0) begin
      record_d.valid    = 1'b1;
      record_d.mem      = MemId;
      record_d.repaired = context_q.repaired;
      record_d.addr     = context_q.addr;
      record_d.count    = fail_count;
      record_d.col0     = fail_col0;
      record_d.col1     = fail_col1;
      record_d.tag      = context_q.tag;
    end
    if (context_q.last) begin
      record_d.last     = 1'b1;
      record_d.mem      = MemId;
      record_d.repaired = context_q.repaired;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_q <= '0;
    end else begin
      record_q <= record_d;
    end
  end

  assign record_o = record_q;

  // The disable clauses sample the resets, which Verilator counts as a
  // synchronous use of an asynchronous reset
  /* verilator lint_off SYNCASYNCNET */

  // Check the macro ownership
  `KL_ASSERT(OneMacroDriver_A, !(bist_access && func_access), clk_i, por_ni)
  `KL_ASSERT(BusyCoversBist_A, op_q.valid |-> busy_o, clk_i, rst_ni)

  // Check the repair load
  `KL_ASSERT(RepairAfterCommit_A, !$stable(repair_q) |-> $past(commit_i, 3), clk_i, por_ni)
  `KL_ASSERT(StageBeforeLoad_A, stage_we_i |-> !commit_i && !$past(commit_i), clk_i, rst_ni)

  // Check the record source
  `KL_ASSERT(RecordSource_A, record_q.valid || record_q.last |-> $past(op_d.valid || op_d.last, 3),
             clk_i, rst_ni)

  /* verilator lint_on SYNCASYNCNET */

endmodule
