// March engine mutant miter

`define KL_EQ_MARCH_REGISTERS(copy) \
  {copy.state_q, copy.op_q, copy.cur_down_q, copy.cur_last_op_q, copy.cur_ops_q, \
   copy.addr_end_q, copy.pause_count_q, copy.last_elem_q, copy.next_bg_q, copy.next_index_q, \
   copy.next_elem_q}

module kl_eq_mbist_march
  import kl_mbist_pkg::*;
#(
    // Also compare every register, next_valid_q only from the first pass
    // start after the reset release, so that the miter is proved by induction
    parameter bit CompareRegisters = 1'b0
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input kl_mbist_cfg_t                    cfg_i,
    input kl_mbist_elem_t [MaxElements-1:0] program_i,
    input logic                             pass_start_i,
    input logic           [MemIdxWidth-1:0] pass_mem_i,
    input logic                             pass_repaired_i,
    input logic           [  AddrWidth-1:0] last_addr_i,
    input logic                             abort_i,
    input logic                             stop_i
);

  // March engine state StIdle
  localparam logic [1:0] MarchIdle = 2'd0;

  logic         init_q = 1'b1;
  logic         dut_rst_n;
  logic         started_q;
  kl_mbist_op_t product_op;
  kl_mbist_op_t mutant_op;

  // Hold both copies in reset until the first rising edge
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign dut_rst_n = rst_ni && !init_q;

  // Mark the first pass start after the reset release
  always_ff @(posedge clk_i or negedge dut_rst_n) begin
    if (!dut_rst_n) begin
      started_q <= 1'b0;
    end else if (pass_start_i) begin
      started_q <= 1'b1;
    end
  end

  kl_mbist_march u_product (
      .clk_i          (clk_i),
      .rst_ni         (dut_rst_n),
      .cfg_i          (cfg_i),
      .program_i      (program_i),
      .pass_start_i   (pass_start_i),
      .pass_mem_i     (pass_mem_i),
      .pass_repaired_i(pass_repaired_i),
      .last_addr_i    (last_addr_i),
      .abort_i        (abort_i),
      .stop_i         (stop_i),
      .op_o           (product_op)
  );

  kl_mbist_march_mutant u_mutant (
      .clk_i          (clk_i),
      .rst_ni         (dut_rst_n),
      .cfg_i          (cfg_i),
      .program_i      (program_i),
      .pass_start_i   (pass_start_i),
      .pass_mem_i     (pass_mem_i),
      .pass_repaired_i(pass_repaired_i),
      .last_addr_i    (last_addr_i),
      .abort_i        (abort_i),
      .stop_i         (stop_i),
      .op_o           (mutant_op)
  );

  // Compare the op bus at every step
  always_comb begin
    assert (mutant_op == product_op);
  end

  // Compare the registers
  // The engine leaves StIdle only at a pass start, which loads next_valid_q.
  if (CompareRegisters) begin : g_registers
    always_comb begin
      assert (`KL_EQ_MARCH_REGISTERS(u_mutant) == `KL_EQ_MARCH_REGISTERS(u_product));
      assert (!started_q || u_mutant.next_valid_q == u_product.next_valid_q);
      assert (started_q || u_product.state_q == MarchIdle);
    end
  end

endmodule
