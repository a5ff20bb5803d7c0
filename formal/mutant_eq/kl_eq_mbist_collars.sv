// Collars of the reference configuration for the equivalence check

module kl_eq_mbist_collars
  import kl_mbist_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic por_ni,
    input logic test_en_i,

    // BIST side
    input  kl_mbist_op_t                      op_i,
    output kl_mbist_fail_t   [RefNumMems-1:0] record_o,
    input  logic             [RefNumMems-1:0] bist_sel_i,
    input  logic             [RefNumMems-1:0] stage_we_i,
    input  kl_mbist_repair_t                  stage_data_i,
    input  logic             [RefNumMems-1:0] commit_i,
    output kl_mbist_repair_t [RefNumMems-1:0] repair_o,

    // Functional ports
    input  logic                         mem0_ce_i,
    input  logic                         mem0_we_i,
    input  logic [$clog2(Mem0Words)-1:0] mem0_addr_i,
    input  logic [     Mem0DataBits-1:0] mem0_wdata_i,
    output logic [     Mem0DataBits-1:0] mem0_rdata_o,
    output logic                         mem0_busy_o,
    input  logic                         mem1_ce_i,
    input  logic                         mem1_we_i,
    input  logic [$clog2(Mem1Words)-1:0] mem1_addr_i,
    input  logic [     Mem1DataBits-1:0] mem1_wdata_i,
    output logic [     Mem1DataBits-1:0] mem1_rdata_o,
    output logic                         mem1_busy_o,
    input  logic                         mem2_ce_i,
    input  logic                         mem2_we_i,
    input  logic [$clog2(Mem2Words)-1:0] mem2_addr_i,
    input  logic [     Mem2DataBits-1:0] mem2_wdata_i,
    output logic [     Mem2DataBits-1:0] mem2_rdata_o,
    output logic                         mem2_busy_o
);

  kl_mbist_collar #(
      .MemIndex (0),
      .Words    (Mem0Words),
      .DataBits (Mem0DataBits),
      .SpareRows(Mem0SpareRows),
      .SpareIos (Mem0SpareIos)
  ) u_collar_0 (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .por_ni      (por_ni),
      .test_en_i   (test_en_i),
      .op_i        (op_i),
      .record_o    (record_o[0]),
      .bist_sel_i  (bist_sel_i[0]),
      .stage_we_i  (stage_we_i[0]),
      .stage_data_i(stage_data_i),
      .commit_i    (commit_i[0]),
      .repair_o    (repair_o[0]),
      .func_ce_i   (mem0_ce_i),
      .func_we_i   (mem0_we_i),
      .func_addr_i (mem0_addr_i),
      .func_wdata_i(mem0_wdata_i),
      .func_rdata_o(mem0_rdata_o),
      .busy_o      (mem0_busy_o)
  );

  kl_mbist_collar #(
      .MemIndex (1),
      .Words    (Mem1Words),
      .DataBits (Mem1DataBits),
      .SpareRows(Mem1SpareRows),
      .SpareIos (Mem1SpareIos)
  ) u_collar_1 (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .por_ni      (por_ni),
      .test_en_i   (test_en_i),
      .op_i        (op_i),
      .record_o    (record_o[1]),
      .bist_sel_i  (bist_sel_i[1]),
      .stage_we_i  (stage_we_i[1]),
      .stage_data_i(stage_data_i),
      .commit_i    (commit_i[1]),
      .repair_o    (repair_o[1]),
      .func_ce_i   (mem1_ce_i),
      .func_we_i   (mem1_we_i),
      .func_addr_i (mem1_addr_i),
      .func_wdata_i(mem1_wdata_i),
      .func_rdata_o(mem1_rdata_o),
      .busy_o      (mem1_busy_o)
  );

  kl_mbist_collar #(
      .MemIndex (2),
      .Words    (Mem2Words),
      .DataBits (Mem2DataBits),
      .SpareRows(Mem2SpareRows),
      .SpareIos (Mem2SpareIos)
  ) u_collar_2 (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .por_ni      (por_ni),
      .test_en_i   (test_en_i),
      .op_i        (op_i),
      .record_o    (record_o[2]),
      .bist_sel_i  (bist_sel_i[2]),
      .stage_we_i  (stage_we_i[2]),
      .stage_data_i(stage_data_i),
      .commit_i    (commit_i[2]),
      .repair_o    (repair_o[2]),
      .func_ce_i   (mem2_ce_i),
      .func_we_i   (mem2_we_i),
      .func_addr_i (mem2_addr_i),
      .func_wdata_i(mem2_wdata_i),
      .func_rdata_o(mem2_rdata_o),
      .busy_o      (mem2_busy_o)
  );

endmodule
