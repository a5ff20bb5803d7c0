// Collar functional port proof

module kl_fv_mbist_collar
  import kl_mbist_pkg::*;
#(
    parameter int unsigned MemIndex = 1,
    parameter int unsigned Words = 4,
    parameter int unsigned DataBits = 6,
    parameter int unsigned SpareRows = 2,
    parameter int unsigned SpareIos = 2,
    localparam int unsigned WordAddrWidth = $clog2(Words)
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 por_ni,
    input kl_mbist_op_t                         op_i,
    input logic                                 bist_sel_i,
    input logic                                 stage_we_i,
    input kl_mbist_repair_t                     stage_data_i,
    input logic                                 commit_i,
    input logic                                 func_ce_i,
    input logic                                 func_we_i,
    input logic             [WordAddrWidth-1:0] func_addr_i,
    input logic             [     DataBits-1:0] func_wdata_i
);

  localparam int unsigned Columns = DataBits + SpareIos;

  // Test whether a repair value may be written, as the REP registers allow
  function automatic logic legal_repair(input kl_mbist_repair_t value);
    logic legal;
    logic [ColWidth-1:0] last_col;
    legal = 1'b1;
    last_col = ColWidth'(Columns - 1);
    for (int r = 0; r < int'(SpareRows); r++) begin
      if (value.rows[r].addr > AddrWidth'(Words - 1)) legal = 1'b0;
    end
    if (SpareIos == 1 && value.cols[0] > last_col) legal = 1'b0;
    if (SpareIos == 2 && !(value.cols[0] < value.cols[1] && value.cols[1] <= last_col))
      legal = 1'b0;
    return legal;
  endfunction

  logic init_q = 1'b1;
  logic [WordAddrWidth-1:0] track_addr;

  // Start in both resets and hold a free tracked word
  always_ff @(posedge clk_i) begin
    init_q     <= 1'b0;
    track_addr <= track_addr;
  end

  always_comb begin
    if (init_q) assume (!rst_ni && !por_ni);
    if (stage_we_i) assume (legal_repair(stage_data_i));
  end

  kl_mbist_repair_t                repair;
  logic             [DataBits-1:0] func_rdata;
  logic                            busy;

  kl_mbist_collar #(
      .MemIndex (MemIndex),
      .Words    (Words),
      .DataBits (DataBits),
      .SpareRows(SpareRows),
      .SpareIos (SpareIos)
  ) dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .por_ni      (por_ni),
      .test_en_i   (1'b0),
      .op_i        (op_i),
      .record_o    (),
      .bist_sel_i  (bist_sel_i),
      .stage_we_i  (stage_we_i),
      .stage_data_i(stage_data_i),
      .commit_i    (commit_i),
      .repair_o    (repair),
      .func_ce_i   (func_ce_i),
      .func_we_i   (func_we_i),
      .func_addr_i (func_addr_i),
      .func_wdata_i(func_wdata_i),
      .func_rdata_o(func_rdata),
      .busy_o      (busy)
  );

  // Take the functional port as the collar sees it
  logic taken;
  logic read_taken_q;
  logic bist_write;
  kl_mbist_op_t op_q;
  kl_mbist_repair_t repair_q;
  logic changed;

  assign taken = dut.func_ce_q && !busy;
  assign changed = repair != repair_q;
  assign bist_write = op_q.valid && op_q.write && bist_sel_i &&
      op_q.addr[WordAddrWidth-1:0] == track_addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q <= '0;
    end else begin
      op_q <= (op_i.mem == MemIdxWidth'(MemIndex)) ? op_i : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    read_taken_q <= por_ni && taken && !dut.func_we_q;
    repair_q     <= repair;
  end

  // Track the last functional write to one word
  // The tracking ends when the repair register changes or a BIST write may
  // reach the word. An access in the cycle of a change may use either
  // repair, so a write there starts no tracking.
  logic valid_q;
  logic valid;
  logic [DataBits-1:0] data_q;
  logic check_q;

  assign valid = valid_q && !changed && !bist_write;

  always_ff @(posedge clk_i) begin
    if (init_q) begin
      valid_q <= 1'b0;
      check_q <= 1'b0;
    end else begin
      check_q <= taken && !dut.func_we_q && dut.func_addr_q == track_addr && valid;
      if (taken && dut.func_we_q && dut.func_addr_q == track_addr) begin
        valid_q <= !changed;
        data_q  <= dut.func_wdata_q;
      end else begin
        valid_q <= valid;
      end
    end
  end

  // Return the last write to the word, whatever the repair
  ReadLastWrite_A :
  assert property (@(posedge clk_i) !(check_q && por_ni && !changed) || func_rdata == data_q);

  ReadDataZero_A :
  assert property (@(posedge clk_i) read_taken_q || func_rdata == '0);

  // Give the macro to one side at a time
  MacroOneSide_A :
  assert property (@(posedge clk_i) !(taken && op_q.valid && bist_sel_i));

  MacroFunctional_A :
  assert property (@(posedge clk_i)
      !taken || (dut.u_ram.req_i && dut.u_ram.write_i == dut.func_we_q &&
                 dut.u_ram.addr_i == dut.func_addr_q));

  BusyCoversBist_A :
  assert property (@(posedge clk_i) !dut.u_ram.req_i || taken || busy);

  BusyInReset_A :
  assert property (@(posedge clk_i) por_ni || busy);

endmodule
