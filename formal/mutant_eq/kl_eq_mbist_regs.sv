// Register block miter for repair_done_i around the reset

`define KL_EQ_REGS_REGISTERS(copy) \
  {copy.psel_q, copy.penable_q, copy.pready_q, copy.pslverr_q, copy.prdata_q, \
   copy.repair_req_q, copy.repair_wait_q, copy.repair_mem_q, copy.repair_data_q, copy.cfg_q, \
   copy.program_q, copy.irq_enable_q, copy.irq_status_q, copy.error_q, copy.result_q}

`define KL_EQ_REGS_APB_DATA(copy) {copy.pwrite_q, copy.word_addr_q, copy.pwdata_q}

module kl_eq_mbist_regs
  import kl_mbist_pkg::*;
(
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  psel_i,
    input logic                                  penable_i,
    input logic                                  pwrite_i,
    input logic             [  ApbAddrWidth-1:0] paddr_i,
    input logic             [  ApbDataWidth-1:0] pwdata_i,
    input logic                                  repair_done_i,
    input logic                                  early_repair_done_i,
    input kl_mbist_repair_t [       MaxMems-1:0] repair_i,
    input logic                                  busy_i,
    input logic                                  done_i,
    input logic                                  pass_i,
    input logic             [   MemIdxWidth-1:0] mem_i,
    input logic             [               2:0] step_i,
    input logic                                  run_start_i,
    input logic                                  done_event_i,
    input kl_mbist_errors_t                      errors_i,
    input logic             [   MemIdxWidth-1:0] result_mem_i,
    input kl_mbist_result_t                      result_i,
    input logic                                  result_verdict_we_i,
    input logic                                  result_status_we_i,
    input logic             [FailCountWidth-1:0] fail_count_i,
    input logic                                  capture_valid_i,
    input kl_mbist_fail_t                        capture_i
);

  typedef struct packed {
    logic [ApbDataWidth-1:0]          prdata;
    logic                             pready;
    logic                             pslverr;
    logic                             irq;
    kl_mbist_cfg_t                    cfg;
    kl_mbist_elem_t [MaxElements-1:0] user_program;
    logic                             apb_start;
    logic                             apb_abort;
    logic                             repair_req;
    logic [MemIdxWidth-1:0]           repair_mem;
    kl_mbist_repair_t                 repair_data;
  } regs_out_t;

  logic      init_q = 1'b1;
  logic      dut_rst_n;
  logic      released_q;
  logic      fell_q = 1'b0;
  logic      disturbed_repair_done;
  regs_out_t reference_out;
  regs_out_t disturbed_out;

  // Hold both copies in reset until the first rising edge
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign dut_rst_n = rst_ni && !init_q;

  // Mark the first rising edge after the reset release
  always_ff @(posedge clk_i or negedge dut_rst_n) begin
    if (!dut_rst_n) begin
      released_q <= 1'b0;
    end else begin
      released_q <= 1'b1;
    end
  end

  // Mark the first falling edge
  always_ff @(negedge clk_i) begin
    fell_q <= 1'b1;
  end

  // Give the second copy any repair_done_i until that edge
  assign disturbed_repair_done = released_q ? repair_done_i : early_repair_done_i;

  kl_mbist_regs u_reference (
      .clk_i              (clk_i),
      .rst_ni             (dut_rst_n),
      .psel_i             (psel_i),
      .penable_i          (penable_i),
      .pwrite_i           (pwrite_i),
      .paddr_i            (paddr_i),
      .pwdata_i           (pwdata_i),
      .prdata_o           (reference_out.prdata),
      .pready_o           (reference_out.pready),
      .pslverr_o          (reference_out.pslverr),
      .irq_o              (reference_out.irq),
      .cfg_o              (reference_out.cfg),
      .program_o          (reference_out.user_program),
      .apb_start_o        (reference_out.apb_start),
      .apb_abort_o        (reference_out.apb_abort),
      .repair_req_o       (reference_out.repair_req),
      .repair_mem_o       (reference_out.repair_mem),
      .repair_data_o      (reference_out.repair_data),
      .repair_done_i      (repair_done_i),
      .repair_i           (repair_i),
      .busy_i             (busy_i),
      .done_i             (done_i),
      .pass_i             (pass_i),
      .mem_i              (mem_i),
      .step_i             (step_i),
      .run_start_i        (run_start_i),
      .done_event_i       (done_event_i),
      .errors_i           (errors_i),
      .result_mem_i       (result_mem_i),
      .result_i           (result_i),
      .result_verdict_we_i(result_verdict_we_i),
      .result_status_we_i (result_status_we_i),
      .fail_count_i       (fail_count_i),
      .capture_valid_i    (capture_valid_i),
      .capture_i          (capture_i)
  );

  kl_mbist_regs u_disturbed (
      .clk_i              (clk_i),
      .rst_ni             (dut_rst_n),
      .psel_i             (psel_i),
      .penable_i          (penable_i),
      .pwrite_i           (pwrite_i),
      .paddr_i            (paddr_i),
      .pwdata_i           (pwdata_i),
      .prdata_o           (disturbed_out.prdata),
      .pready_o           (disturbed_out.pready),
      .pslverr_o          (disturbed_out.pslverr),
      .irq_o              (disturbed_out.irq),
      .cfg_o              (disturbed_out.cfg),
      .program_o          (disturbed_out.user_program),
      .apb_start_o        (disturbed_out.apb_start),
      .apb_abort_o        (disturbed_out.apb_abort),
      .repair_req_o       (disturbed_out.repair_req),
      .repair_mem_o       (disturbed_out.repair_mem),
      .repair_data_o      (disturbed_out.repair_data),
      .repair_done_i      (disturbed_repair_done),
      .repair_i           (repair_i),
      .busy_i             (busy_i),
      .done_i             (done_i),
      .pass_i             (pass_i),
      .mem_i              (mem_i),
      .step_i             (step_i),
      .run_start_i        (run_start_i),
      .done_event_i       (done_event_i),
      .errors_i           (errors_i),
      .result_mem_i       (result_mem_i),
      .result_i           (result_i),
      .result_verdict_we_i(result_verdict_we_i),
      .result_status_we_i (result_status_we_i),
      .fail_count_i       (fail_count_i),
      .capture_valid_i    (capture_valid_i),
      .capture_i          (capture_i)
  );

  // Compare the outputs at every step
  always_comb begin
    assert (disturbed_out == reference_out);
  end

  // Compare the registers
  // The APB data flops have no reset, so the copies may start them apart.
  // The first falling edge loads both, and psel_q stays low until then.
  always_comb begin
    assert (`KL_EQ_REGS_REGISTERS(u_disturbed) == `KL_EQ_REGS_REGISTERS(u_reference));
    assert (!fell_q || `KL_EQ_REGS_APB_DATA(u_disturbed) == `KL_EQ_REGS_APB_DATA(u_reference));
    assert (fell_q || !u_reference.psel_q);
    assert (released_q || !u_reference.repair_wait_q);
  end

endmodule
