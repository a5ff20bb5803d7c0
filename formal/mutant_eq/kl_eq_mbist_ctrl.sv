// Run controller mutant miter

`define KL_EQ_CTRL_REGISTERS(copy) \
  {copy.start_q, copy.start_seen_q, copy.start_prev_q, copy.state_q, copy.timer_q, copy.busy_q, \
   copy.ended_q, copy.done_q, copy.pass_q, copy.keyon_q, copy.run_ok_q, copy.acquired_q, \
   copy.mem_req_q, copy.bist_sel_q, copy.remaining_q, copy.pass_start_q, copy.pass_repaired_q, \
   copy.mem_q, copy.pass_geom_q, copy.march_abort_q, copy.stage_we_q, copy.stage_data_q, \
   copy.commit_q, copy.repair_wait_q}

module kl_eq_mbist_ctrl
  import kl_mbist_pkg::*;
#(
    // Compare repair_done_o only from the first rising edge after the reset release
    parameter bit RepairDoneAfterRelease = 1'b0,
    // Also compare every register, so that the miter is proved by induction
    parameter bit CompareRegisters = 1'b0,
    // Compare ack_q only from the first falling edge after the reset release,
    // and ack_seen_q only from the rising edge after that one
    parameter bit AckAfterFall = 1'b0
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                start_i,
    input logic                                mem_ack_i,
    input kl_mbist_cfg_t                       cfg_i,
    input logic                                apb_start_i,
    input logic                                apb_abort_i,
    input logic                                repair_req_i,
    input logic              [MemIdxWidth-1:0] repair_mem_i,
    input kl_mbist_repair_t                    repair_data_i,
    input logic                                analysis_valid_i,
    input kl_mbist_verdict_e                   verdict_i,
    input kl_mbist_repair_t                    solution_i,
    input logic              [            1:0] rows_used_i,
    input logic              [            1:0] ios_used_i,
    input logic                                pass_fail_i
);

  // Controller states StIdle and StRequest
  localparam logic [2:0] CtrlIdle = 3'd0;
  localparam logic [2:0] CtrlRequest = 3'd1;

  typedef struct packed {
    logic                   mem_req;
    logic                   done;
    logic                   pass;
    logic                   busy;
    logic [MemIdxWidth-1:0] mem;
    logic [2:0]             step;
    logic                   run_start;
    logic                   done_event;
    kl_mbist_errors_t       errors;
    logic [MemIdxWidth-1:0] result_mem;
    kl_mbist_result_t       result;
    logic                   result_verdict_we;
    logic                   result_status_we;
    kl_mbist_cfg_t          run_cfg;
    logic                   pass_start;
    logic [MemIdxWidth-1:0] pass_mem;
    logic                   pass_repaired;
    kl_mbist_geom_t         pass_geom;
    logic                   march_abort;
    logic [MaxMems-1:0]     bist_sel;
    logic [MaxMems-1:0]     stage_we;
    kl_mbist_repair_t       stage_data;
    logic [MaxMems-1:0]     commit;
  } ctrl_out_t;

  logic      init_q = 1'b1;
  logic      dut_rst_n;
  logic      released_q;
  logic      fell_q;
  logic      settled_q;
  ctrl_out_t product_out;
  ctrl_out_t mutant_out;
  logic      product_repair_done;
  logic      mutant_repair_done;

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

  // Mark the first falling edge after the reset release
  always_ff @(negedge clk_i or negedge dut_rst_n) begin
    if (!dut_rst_n) begin
      fell_q <= 1'b0;
    end else begin
      fell_q <= 1'b1;
    end
  end

  // Mark the first rising edge after that falling edge
  always_ff @(posedge clk_i or negedge dut_rst_n) begin
    if (!dut_rst_n) begin
      settled_q <= 1'b0;
    end else if (fell_q) begin
      settled_q <= 1'b1;
    end
  end

  kl_mbist_ctrl u_product (
      .clk_i              (clk_i),
      .rst_ni             (dut_rst_n),
      .start_i            (start_i),
      .mem_ack_i          (mem_ack_i),
      .mem_req_o          (product_out.mem_req),
      .done_o             (product_out.done),
      .pass_o             (product_out.pass),
      .cfg_i              (cfg_i),
      .apb_start_i        (apb_start_i),
      .apb_abort_i        (apb_abort_i),
      .repair_req_i       (repair_req_i),
      .repair_mem_i       (repair_mem_i),
      .repair_data_i      (repair_data_i),
      .repair_done_o      (product_repair_done),
      .busy_o             (product_out.busy),
      .mem_o              (product_out.mem),
      .step_o             (product_out.step),
      .run_start_o        (product_out.run_start),
      .done_event_o       (product_out.done_event),
      .errors_o           (product_out.errors),
      .result_mem_o       (product_out.result_mem),
      .result_o           (product_out.result),
      .result_verdict_we_o(product_out.result_verdict_we),
      .result_status_we_o (product_out.result_status_we),
      .run_cfg_o          (product_out.run_cfg),
      .pass_start_o       (product_out.pass_start),
      .pass_mem_o         (product_out.pass_mem),
      .pass_repaired_o    (product_out.pass_repaired),
      .pass_geom_o        (product_out.pass_geom),
      .march_abort_o      (product_out.march_abort),
      .analysis_valid_i   (analysis_valid_i),
      .verdict_i          (verdict_i),
      .solution_i         (solution_i),
      .rows_used_i        (rows_used_i),
      .ios_used_i         (ios_used_i),
      .pass_fail_i        (pass_fail_i),
      .bist_sel_o         (product_out.bist_sel),
      .stage_we_o         (product_out.stage_we),
      .stage_data_o       (product_out.stage_data),
      .commit_o           (product_out.commit)
  );

  kl_mbist_ctrl_mutant u_mutant (
      .clk_i              (clk_i),
      .rst_ni             (dut_rst_n),
      .start_i            (start_i),
      .mem_ack_i          (mem_ack_i),
      .mem_req_o          (mutant_out.mem_req),
      .done_o             (mutant_out.done),
      .pass_o             (mutant_out.pass),
      .cfg_i              (cfg_i),
      .apb_start_i        (apb_start_i),
      .apb_abort_i        (apb_abort_i),
      .repair_req_i       (repair_req_i),
      .repair_mem_i       (repair_mem_i),
      .repair_data_i      (repair_data_i),
      .repair_done_o      (mutant_repair_done),
      .busy_o             (mutant_out.busy),
      .mem_o              (mutant_out.mem),
      .step_o             (mutant_out.step),
      .run_start_o        (mutant_out.run_start),
      .done_event_o       (mutant_out.done_event),
      .errors_o           (mutant_out.errors),
      .result_mem_o       (mutant_out.result_mem),
      .result_o           (mutant_out.result),
      .result_verdict_we_o(mutant_out.result_verdict_we),
      .result_status_we_o (mutant_out.result_status_we),
      .run_cfg_o          (mutant_out.run_cfg),
      .pass_start_o       (mutant_out.pass_start),
      .pass_mem_o         (mutant_out.pass_mem),
      .pass_repaired_o    (mutant_out.pass_repaired),
      .pass_geom_o        (mutant_out.pass_geom),
      .march_abort_o      (mutant_out.march_abort),
      .analysis_valid_i   (analysis_valid_i),
      .verdict_i          (verdict_i),
      .solution_i         (solution_i),
      .rows_used_i        (rows_used_i),
      .ios_used_i         (ios_used_i),
      .pass_fail_i        (pass_fail_i),
      .bist_sel_o         (mutant_out.bist_sel),
      .stage_we_o         (mutant_out.stage_we),
      .stage_data_o       (mutant_out.stage_data),
      .commit_o           (mutant_out.commit)
  );

  // Compare the outputs at every step
  always_comb begin
    assert (mutant_out == product_out
            && (mutant_repair_done == product_repair_done || (RepairDoneAfterRelease && !released_q)));
  end

  // Compare the registers
  // repair_done_q is left out, because the output comparison above covers it.
  if (CompareRegisters) begin : g_registers
    always_comb begin
      assert (`KL_EQ_CTRL_REGISTERS(u_mutant) == `KL_EQ_CTRL_REGISTERS(u_product));
      assert (u_mutant.ack_q == u_product.ack_q || (AckAfterFall && !fell_q));
      assert (u_mutant.ack_seen_q == u_product.ack_seen_q
              || (AckAfterFall && released_q && !settled_q));
    end
  end

  // Bound the run state before the ack registers agree
  // Two rising edges always have a falling edge between them, so the run can
  // leave StIdle before fell_q only at the first rising edge, and only while
  // the clock stays high after it. The memories cannot be taken before
  // settled_q, which keeps ack_drop low while ack_seen_q may differ.
  if (CompareRegisters && AckAfterFall) begin : g_ack_window
    always_comb begin
      assert (!settled_q || (fell_q && released_q));
      assert (fell_q || u_product.state_q == CtrlIdle || (released_q && clk_i));
      assert (settled_q
              || (!u_product.acquired_q && u_product.state_q inside {CtrlIdle, CtrlRequest}));
    end
  end

endmodule
