// Reset synchronizer

`include "kl_assert.svh"

module kl_rst_sync #(
    parameter bit SyncAssert = 1'b0
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic test_en_i,
    output logic rst_no
);

  logic meta_q;
  logic sync_q;

  if (SyncAssert) begin : gen_sync_assert
    // Assert and release after two edges of clk_i
    // These flops have no reset of their own, so the flops they clear change
    // only just after an edge of clk_i. rst_ni must be low across at least
    // two rising edges for the reset to be taken.
    always_ff @(posedge clk_i) begin
      meta_q <= rst_ni;
      sync_q <= meta_q;
    end
  end else begin : gen_async_assert
    // Assert at once, release after two edges of clk_i
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        meta_q <= 1'b0;
        sync_q <= 1'b0;
      end else begin
        meta_q <= 1'b1;
        sync_q <= meta_q;
      end
    end
  end

  // Pass the reset pin straight through while the SoC scans this block, so
  // that the reset of every flop is controlled from the pin
  assign rst_no = test_en_i ? rst_ni : sync_q;

  `KL_ASSERT(ReleaseAfterTwoEdges_A, !test_en_i && $rose(rst_no) |-> $past(rst_ni, 2), clk_i,
             rst_ni)

endmodule
