// Streaming-scan network reference configuration

`include "kl_assert.svh"

module kl_ssn_top
  import kl_ssn_pkg::*;
(
    // Clock, reset and enables
    input logic tck_i,
    input logic rst_ni,
    input logic test_en_i,
    input logic ssn_en_i,

    // Source
    input  logic                 src_valid_i,
    input  logic                 src_first_i,
    input  logic [WordWidth-1:0] src_data_i,
    output logic                 src_ready_o,

    // Sink
    output logic                 sink_valid_o,
    output logic                 sink_first_o,
    output logic [WordWidth-1:0] sink_data_o,

    // Sticky host flags
    output logic err_o,

    // Chip TAP side
    input  logic                   chip_tdi_i,
    input  logic                   chip_capture_dr_i,
    input  logic                   chip_shift_dr_i,
    input  logic                   chip_update_dr_i,
    input  logic [RefNumNodes-1:0] chip_sel_access_i,
    input  logic [RefNumNodes-1:0] chip_sel_seed_i,
    output logic [RefNumNodes-1:0] chip_tdo_o,

    // LBIST instance side
    output logic [RefNumNodes-1:0] inst_tdi_o,
    output logic [RefNumNodes-1:0] inst_capture_dr_o,
    output logic [RefNumNodes-1:0] inst_shift_dr_o,
    output logic [RefNumNodes-1:0] inst_update_dr_o,
    output logic [RefNumNodes-1:0] inst_sel_access_o,
    output logic [RefNumNodes-1:0] inst_sel_seed_o,
    input  logic [RefNumNodes-1:0] inst_tdo_i
);

  localparam int unsigned NumNodes = RefNumNodes;

  // Resets
  logic                            rst_n;
  logic                            tdr_rst_sync_n;
  logic                            tdr_rst_n;

  // Ring, one word register per hop
  // Word k is the input of node k, word NumNodes the input of the tail
  kl_ssn_word_t     [  NumNodes:0] ring;

  // TDR ports
  kl_ssn_tdr_port_t [NumNodes-1:0] chip_port;
  kl_ssn_tdr_port_t [NumNodes-1:0] inst_port;

  // Release the network reset on edges of tck_i
  kl_rst_sync u_rst_sync (
      .clk_i    (tck_i),
      .rst_ni   (rst_ni),
      .test_en_i(test_en_i),
      .rst_no   (rst_n)
  );

  // Assert and release the port reset on edges of tck_i. Its synchronizer
  // has no reset of its own, so the instance-side flops never change
  // between edges.
  kl_sync #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_tdr_rst_sync (
      .clk_i (tck_i),
      .rst_ni(1'b1),
      .d_i   (rst_ni),
      .q_o   (tdr_rst_sync_n)
  );

  assign tdr_rst_n = test_en_i ? rst_ni : tdr_rst_sync_n;

  kl_ssn_host #(
      .NumNodes  (NumNodes),
      .NodeGroups(RefNodeGroups)
  ) u_host (
      .tck_i       (tck_i),
      .rst_ni      (rst_n),
      .src_valid_i (src_valid_i),
      .src_first_i (src_first_i),
      .src_data_i  (src_data_i),
      .src_ready_o (src_ready_o),
      .sink_valid_o(sink_valid_o),
      .sink_first_o(sink_first_o),
      .sink_data_o (sink_data_o),
      .err_o       (err_o),
      .ring_o      (ring[0]),
      .ring_i      (ring[NumNodes])
  );

  for (genvar node = 0; node < NumNodes; node++) begin : gen_node
    // Gather the chip TAP side of this instance
    assign chip_port[node] = '{
            tdi: chip_tdi_i,
            capture_dr: chip_capture_dr_i,
            shift_dr: chip_shift_dr_i,
            update_dr: chip_update_dr_i,
            sel_access: chip_sel_access_i[node],
            sel_seed: chip_sel_seed_i[node]
        };

    kl_ssn_node #(
        .NodeIndex(node),
        .NodeGroup(RefNodeGroups[node])
    ) u_node (
        .tck_i     (tck_i),
        .rst_ni    (rst_n),
        .tdr_rst_ni(tdr_rst_n),
        .ssn_en_i  (ssn_en_i),
        .ring_i    (ring[node]),
        .ring_o    (ring[node+1]),
        .chip_i    (chip_port[node]),
        .inst_o    (inst_port[node]),
        .inst_tdo_i(inst_tdo_i[node])
    );

    // Spread the instance port
    assign inst_tdi_o[node]        = inst_port[node].tdi;
    assign inst_capture_dr_o[node] = inst_port[node].capture_dr;
    assign inst_shift_dr_o[node]   = inst_port[node].shift_dr;
    assign inst_update_dr_o[node]  = inst_port[node].update_dr;
    assign inst_sel_access_o[node] = inst_port[node].sel_access;
    assign inst_sel_seed_o[node]   = inst_port[node].sel_seed;
  end

  // Return every instance's TDO to the chip TAP
  assign chip_tdo_o = inst_tdo_i;

endmodule
