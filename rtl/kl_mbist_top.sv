// Memory BIST reference configuration

`include "kl_assert.svh"

module kl_mbist_top
  import kl_mbist_pkg::*;
(
    // Clock and resets
    input logic clk_i,
    input logic rst_ni,
    input logic por_ni,

    // Test
    input logic test_en_i,

    // APB4
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [ApbAddrWidth-1:0] paddr_i,
    input  logic [ApbDataWidth-1:0] pwdata_i,
    input  logic [             3:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic [ApbDataWidth-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,

    // Run control
    input  logic start_i,
    output logic done_o,
    output logic pass_o,
    output logic irq_o,

    // System handshake
    output logic mem_req_o,
    input  logic mem_ack_i,

    // Memory 0 functional port
    input  logic                    mem0_ce_i,
    input  logic                    mem0_we_i,
    input  logic [             7:0] mem0_addr_i,
    input  logic [Mem0DataBits-1:0] mem0_wdata_i,
    output logic [Mem0DataBits-1:0] mem0_rdata_o,
    output logic                    mem0_busy_o,

    // Memory 1 functional port
    input  logic                    mem1_ce_i,
    input  logic                    mem1_we_i,
    input  logic [            10:0] mem1_addr_i,
    input  logic [Mem1DataBits-1:0] mem1_wdata_i,
    output logic [Mem1DataBits-1:0] mem1_rdata_o,
    output logic                    mem1_busy_o,

    // Memory 2 functional port
    input  logic                    mem2_ce_i,
    input  logic                    mem2_we_i,
    input  logic [             5:0] mem2_addr_i,
    input  logic [Mem2DataBits-1:0] mem2_wdata_i,
    output logic [Mem2DataBits-1:0] mem2_rdata_o,
    output logic                    mem2_busy_o
);

  localparam int unsigned NumMems = RefNumMems;
  localparam kl_mbist_geom_t [MaxMems-1:0] Geometry = RefGeometry;

  // Synchronized resets
  logic                                   bist_rst_pin_n;
  logic                                   bist_rst_n;
  logic                                   func_rst_n;

  // Configuration and run control
  kl_mbist_cfg_t                          reg_cfg;
  kl_mbist_cfg_t                          run_cfg;
  kl_mbist_elem_t    [   MaxElements-1:0] user_program;
  logic                                   apb_start;
  logic                                   apb_abort;
  logic                                   run_busy;
  logic              [   MemIdxWidth-1:0] run_mem;
  logic              [               2:0] run_step;
  logic                                   run_start;
  logic                                   done_event;
  kl_mbist_errors_t                       run_errors;

  // Results
  logic              [   MemIdxWidth-1:0] result_mem;
  kl_mbist_result_t                       result;
  logic                                   result_verdict_we;
  logic                                   result_status_we;

  // APB repair writes
  logic                                   apb_repair_req;
  logic              [   MemIdxWidth-1:0] apb_repair_mem;
  kl_mbist_repair_t                       apb_repair_data;
  logic                                   apb_repair_done;

  // Passes
  logic                                   pass_start;
  logic              [   MemIdxWidth-1:0] pass_mem;
  logic                                   pass_repaired;
  kl_mbist_geom_t                         pass_geom;
  logic                                   march_abort;
  logic                                   early_stop;
  kl_mbist_op_t                           op;

  // Analysis
  kl_mbist_fail_t                         record;
  logic                                   analysis_valid;
  kl_mbist_verdict_e                      verdict;
  kl_mbist_repair_t                       solution;
  logic              [               1:0] rows_used;
  logic              [               1:0] ios_used;
  logic                                   pass_fail;
  logic              [FailCountWidth-1:0] fail_count;
  logic                                   capture_valid;
  kl_mbist_fail_t                         capture;

  // Collars
  logic              [       MaxMems-1:0] bist_sel;
  logic              [       MaxMems-1:0] stage_we;
  logic              [       MaxMems-1:0] commit;
  kl_mbist_repair_t                       stage_data;
  kl_mbist_repair_t  [       MaxMems-1:0] repair;
  kl_mbist_fail_t    [       NumMems-1:0] collar_record;

  // Release the BIST side on both resets and the functional side on por_ni
  // alone, so that a controller reset keeps every repair
  assign bist_rst_pin_n = rst_ni & por_ni;

  kl_rst_sync u_bist_rst_sync (
      .clk_i    (clk_i),
      .rst_ni   (bist_rst_pin_n),
      .test_en_i(test_en_i),
      .rst_no   (bist_rst_n)
  );

  kl_rst_sync u_func_rst_sync (
      .clk_i    (clk_i),
      .rst_ni   (por_ni),
      .test_en_i(test_en_i),
      .rst_no   (func_rst_n)
  );

  kl_mbist_regs #(
      .NumMems (NumMems),
      .Geometry(Geometry)
  ) u_regs (
      .clk_i              (clk_i),
      .rst_ni             (bist_rst_n),
      .psel_i             (psel_i),
      .penable_i          (penable_i),
      .pwrite_i           (pwrite_i),
      .paddr_i            (paddr_i),
      .pwdata_i           (pwdata_i),
      .prdata_o           (prdata_o),
      .pready_o           (pready_o),
      .pslverr_o          (pslverr_o),
      .irq_o              (irq_o),
      .cfg_o              (reg_cfg),
      .program_o          (user_program),
      .apb_start_o        (apb_start),
      .apb_abort_o        (apb_abort),
      .repair_req_o       (apb_repair_req),
      .repair_mem_o       (apb_repair_mem),
      .repair_data_o      (apb_repair_data),
      .repair_done_i      (apb_repair_done),
      .repair_i           (repair),
      .busy_i             (run_busy),
      .done_i             (done_o),
      .pass_i             (pass_o),
      .mem_i              (run_mem),
      .step_i             (run_step),
      .run_start_i        (run_start),
      .done_event_i       (done_event),
      .errors_i           (run_errors),
      .result_mem_i       (result_mem),
      .result_i           (result),
      .result_verdict_we_i(result_verdict_we),
      .result_status_we_i (result_status_we),
      .fail_count_i       (fail_count),
      .capture_valid_i    (capture_valid),
      .capture_i          (capture)
  );

  kl_mbist_ctrl #(
      .NumMems (NumMems),
      .Geometry(Geometry)
  ) u_ctrl (
      .clk_i              (clk_i),
      .rst_ni             (bist_rst_n),
      .start_i            (start_i),
      .mem_ack_i          (mem_ack_i),
      .mem_req_o          (mem_req_o),
      .done_o             (done_o),
      .pass_o             (pass_o),
      .cfg_i              (reg_cfg),
      .apb_start_i        (apb_start),
      .apb_abort_i        (apb_abort),
      .repair_req_i       (apb_repair_req),
      .repair_mem_i       (apb_repair_mem),
      .repair_data_i      (apb_repair_data),
      .repair_done_o      (apb_repair_done),
      .busy_o             (run_busy),
      .mem_o              (run_mem),
      .step_o             (run_step),
      .run_start_o        (run_start),
      .done_event_o       (done_event),
      .errors_o           (run_errors),
      .result_mem_o       (result_mem),
      .result_o           (result),
      .result_verdict_we_o(result_verdict_we),
      .result_status_we_o (result_status_we),
      .run_cfg_o          (run_cfg),
      .pass_start_o       (pass_start),
      .pass_mem_o         (pass_mem),
      .pass_repaired_o    (pass_repaired),
      .pass_geom_o        (pass_geom),
      .march_abort_o      (march_abort),
      .analysis_valid_i   (analysis_valid),
      .verdict_i          (verdict),
      .solution_i         (solution),
      .rows_used_i        (rows_used),
      .ios_used_i         (ios_used),
      .pass_fail_i        (pass_fail),
      .bist_sel_o         (bist_sel),
      .stage_we_o         (stage_we),
      .stage_data_o       (stage_data),
      .commit_o           (commit)
  );

  kl_mbist_march u_march (
      .clk_i          (clk_i),
      .rst_ni         (bist_rst_n),
      .cfg_i          (run_cfg),
      .program_i      (user_program),
      .pass_start_i   (pass_start),
      .pass_mem_i     (pass_mem),
      .pass_repaired_i(pass_repaired),
      .last_addr_i    (pass_geom.last_addr),
      .abort_i        (march_abort),
      .stop_i         (early_stop),
      .op_o           (op)
  );

  kl_mbist_bira u_bira (
      .clk_i          (clk_i),
      .rst_ni         (bist_rst_n),
      .run_start_i    (run_start),
      .fail_index_i   (run_cfg.fail_index),
      .early_stop_en_i(run_cfg.early_stop),
      .pass_start_i   (pass_start),
      .pass_repaired_i(pass_repaired),
      .geom_i         (pass_geom),
      .record_i       (record),
      .stop_o         (early_stop),
      .valid_o        (analysis_valid),
      .verdict_o      (verdict),
      .solution_o     (solution),
      .rows_used_o    (rows_used),
      .ios_used_o     (ios_used),
      .pass_fail_o    (pass_fail),
      .fail_count_o   (fail_count),
      .capture_valid_o(capture_valid),
      .capture_o      (capture)
  );

  kl_mbist_collar #(
      .MemIndex (0),
      .Words    (Mem0Words),
      .DataBits (Mem0DataBits),
      .SpareRows(Mem0SpareRows),
      .SpareIos (Mem0SpareIos)
  ) u_collar_0 (
      .clk_i       (clk_i),
      .rst_ni      (bist_rst_n),
      .por_ni      (func_rst_n),
      .test_en_i   (test_en_i),
      .op_i        (op),
      .record_o    (collar_record[0]),
      .bist_sel_i  (bist_sel[0]),
      .stage_we_i  (stage_we[0]),
      .stage_data_i(stage_data),
      .commit_i    (commit[0]),
      .repair_o    (repair[0]),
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
      .rst_ni      (bist_rst_n),
      .por_ni      (func_rst_n),
      .test_en_i   (test_en_i),
      .op_i        (op),
      .record_o    (collar_record[1]),
      .bist_sel_i  (bist_sel[1]),
      .stage_we_i  (stage_we[1]),
      .stage_data_i(stage_data),
      .commit_i    (commit[1]),
      .repair_o    (repair[1]),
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
      .rst_ni      (bist_rst_n),
      .por_ni      (func_rst_n),
      .test_en_i   (test_en_i),
      .op_i        (op),
      .record_o    (collar_record[2]),
      .bist_sel_i  (bist_sel[2]),
      .stage_we_i  (stage_we[2]),
      .stage_data_i(stage_data),
      .commit_i    (commit[2]),
      .repair_o    (repair[2]),
      .func_ce_i   (mem2_ce_i),
      .func_we_i   (mem2_we_i),
      .func_addr_i (mem2_addr_i),
      .func_wdata_i(mem2_wdata_i),
      .func_rdata_o(mem2_rdata_o),
      .busy_o      (mem2_busy_o)
  );

  // Absent memories hold the reset repair
  for (genvar m = NumMems; m < MaxMems; m++) begin : gen_absent
    assign repair[m] = '0;
  end

  // Merge the fail records, because only the selected collar drives one
  always_comb begin
    record = '0;
    for (int m = 0; m < NumMems; m++) begin
      record = kl_mbist_fail_t'(record | collar_record[m]);
    end
  end

  // Only the selected collar returns records
  `KL_ASSERT(OneCollarRecord_A, $onehot0({collar_record[2].valid | collar_record[2].last,
                                          collar_record[1].valid | collar_record[1].last,
                                          collar_record[0].valid | collar_record[0].last}), clk_i,
             bist_rst_n)

  // The strobes and protection are ignored
  logic unused_apb;
  assign unused_apb = ^{pstrb_i, pprot_i, stage_we[MaxMems-1:NumMems],
                        commit[MaxMems-1:NumMems], bist_sel[MaxMems-1:NumMems]};

endmodule
