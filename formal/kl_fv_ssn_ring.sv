// Host and two nodes for the ring proofs

module kl_fv_ssn_ring
  import kl_ssn_pkg::*;
#(
    parameter int unsigned NumNodes = 2,
    parameter logic [MaxNodes-1:0][GroupWidth-1:0] NodeGroups = '0
) (
    input  logic                         tck_i,
    input  logic                         rst_ni,
    input  logic                         src_valid_i,
    input  logic                         src_first_i,
    input  logic         [WordWidth-1:0] src_data_i,
    output kl_ssn_word_t [   NumNodes:0] ring_o
);

  kl_ssn_word_t [NumNodes:0] ring;

  kl_ssn_host #(
      .NumNodes  (NumNodes),
      .NodeGroups(NodeGroups)
  ) u_host (
      .tck_i       (tck_i),
      .rst_ni      (rst_ni),
      .src_valid_i (src_valid_i),
      .src_first_i (src_first_i),
      .src_data_i  (src_data_i),
      .src_ready_o (),
      .sink_valid_o(),
      .sink_first_o(),
      .sink_data_o (),
      .err_o       (),
      .ring_o      (ring[0]),
      .ring_i      (ring[NumNodes])
  );

  // The TDR engine of every node is cut, so its outputs are free. The
  // assumptions below hold them to the node-engine interface.
  for (genvar k = 0; k < NumNodes; k++) begin : gen_node
    logic        updated_q;
    logic        cmd_start_q;
    logic        rsp_wait_q;
    kl_ssn_rsp_t rsp_held_q;

    kl_ssn_node #(
        .NodeIndex(k),
        .NodeGroup(NodeGroups[k])
    ) u_node (
        .tck_i     (tck_i),
        .rst_ni    (rst_ni),
        .tdr_rst_ni(rst_ni),
        .ssn_en_i  (1'b1),
        .ring_i    (ring[k]),
        .ring_o    (ring[k+1]),
        .chip_i    ('0),
        .inst_o    (),
        .inst_tdo_i(1'b0)
    );

    // Follow the engine's handshakes
    always_ff @(posedge tck_i or negedge rst_ni) begin
      if (!rst_ni) begin
        updated_q   <= 1'b0;
        cmd_start_q <= 1'b0;
        rsp_wait_q  <= 1'b0;
      end else begin
        updated_q   <= u_node.seed_update || (updated_q && !u_node.seed_free);
        cmd_start_q <= u_node.cmd_start;
        rsp_wait_q  <= u_node.rsp_valid && !u_node.rsp_ready;
      end
    end

    always_ff @(posedge tck_i) begin
      rsp_held_q <= u_node.rsp;
    end

    // Keep the engine to its side of the interface
    // An update takes the presented seed, and a free without an updated
    // seed times the presented one out. A command ends only while it is
    // presented, a response stays until it is taken, and an idle engine
    // holds nothing.
    always_comb begin
      if (!rst_ni) begin
        assume (!u_node.seed_update && !u_node.seed_free && !u_node.cmd_start);
        assume (!u_node.cmd_done && !u_node.rsp_valid);
      end else begin
        if (u_node.seed_update) begin
          assume (u_node.job_valid && u_node.job.kind == JobSeed && !updated_q);
        end
        if (u_node.seed_free && !updated_q) begin
          assume (u_node.job_valid && u_node.job.kind == JobSeed);
        end
        assume (!(u_node.seed_update && u_node.seed_free));
        if (u_node.cmd_start) begin
          assume (u_node.job_valid && u_node.job.kind != JobSeed);
        end
        assume (u_node.cmd_done == cmd_start_q);
        if (rsp_wait_q) assume (u_node.rsp_valid && u_node.rsp == rsp_held_q);
        if (u_node.rsp_valid) assume (kl_ssn_is_response(u_node.rsp.kind));
        if (u_node.idle) begin
          assume (!updated_q && !u_node.seed_update && !u_node.seed_free);
          assume (!u_node.cmd_start && !u_node.rsp_valid);
        end
      end
    end
  end

  assign ring_o = ring;

endmodule
