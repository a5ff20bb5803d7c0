// March engine mutant miter

module kl_eq_mbist_march
  import kl_mbist_pkg::*;
(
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

  logic         init_q = 1'b1;
  logic         dut_rst_n;
  kl_mbist_op_t product_op;
  kl_mbist_op_t mutant_op;

  // Hold both copies in reset until the first rising edge
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign dut_rst_n = rst_ni && !init_q;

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

  // Compare the op bus in every cycle
  always_comb begin
    assert (mutant_op == product_op);
  end

endmodule
