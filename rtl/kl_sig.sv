// Compactor and GLFSR signature

`include "kl_assert.svh"

module kl_sig
  import kl_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    test_en_i,
    input  logic                    start_i,
    input  logic    [NumChains-1:0] masked_i,
    input  kl_tag_t                 tag_i,
    output kl_sig_t                 sig_o
);

  localparam int unsigned TapsPerChain = 3;

  logic    [ SigWidth-1:0][NumChains-1:0] comp_terms;
  logic    [ SigWidth-1:0]                comp_d;
  logic    [ SigWidth-1:0]                comp_q;
  // The valid flag has its own register and the pattern boundary flag is not
  // needed for the signature.
  /* verilator lint_off UNUSEDSIGNAL */
  kl_tag_t                                tag_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   tag_valid_q;
  logic                                   glfsr_load;
  logic                                   glfsr_clk;
  logic    [ SigWidth-1:0]                symbols_in;
  logic    [ SigWidth-1:0]                glfsr_base;
  logic    [ SigWidth-1:0]                glfsr_next;
  logic    [ SigWidth-1:0]                glfsr_q;
  logic                                   restart_q;
  logic                                   absorb;
  logic                                   sig_valid_q;
  logic                                   sig_run_last_q;
  logic    [IntvWidth-1:0]                sig_interval_q;

  // Compact the masked chains
  always_comb begin
    for (int o = 0; o < SigWidth; o++) begin
      comp_terms[o] = '0;
    end
    for (int c = 0; c < NumChains; c++) begin
      for (int t = 0; t < TapsPerChain; t++) begin
        comp_terms[kl_tables_pkg::compactor_tap(c, t)][c] = masked_i[c];
      end
    end
  end

  for (genvar o = 0; o < SigWidth; o++) begin : gen_compactor
    assign comp_d[o] = ^comp_terms[o];
  end

  // Register the compacted vector and its tag
  // Only the valid flag is reset. The data is absorbed only with a valid tag,
  // so it is written before it is used.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= 1'b0;
    end else begin
      tag_valid_q <= tag_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    comp_q <= comp_d;
    tag_q  <= tag_i;
  end

  // Add symbol u_j into r_(3-j)
  for (genvar j = 0; j < NumSymbols; j++) begin : gen_symbols
    assign symbols_in[SymWidth*(NumSymbols-1-j)+:SymWidth] = comp_q[SymWidth*j+:SymWidth];
  end

  // Start a new interval from zero
  // The register keeps a finished signature for the hand-off, and the next absorb uses zero in
  // its place. This saves a separate 64-bit signature register.
  assign glfsr_base = restart_q ? '0 : glfsr_q;

  // Multiply by x^4 modulo Phi and add the symbols
  for (genvar i = 0; i < SigWidth; i++) begin : gen_glfsr
    assign glfsr_next[i] = ^(glfsr_base & kl_tables_pkg::glfsr_row(i)) ^ symbols_in[i];
  end

  assign absorb = tag_valid_q;
  assign glfsr_load = absorb && !start_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_q <= 1'b1;
    end else if (start_i) begin
      restart_q <= 1'b1;
    end else if (absorb) begin
      restart_q <= tag_q.intv_last;
    end
  end

  // Clock the GLFSR only when it absorbs
  // The register sits on its own gated clock instead of 64 enable multiplexers.
  kl_clock_gate u_glfsr_gate (
      .clk_i    (clk_i),
      .en_i     (glfsr_load),
      .test_en_i(test_en_i),
      .clk_o    (glfsr_clk)
  );

  always_ff @(posedge glfsr_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      glfsr_q <= '0;
    end else begin
      glfsr_q <= glfsr_next;
    end
  end

  // Hand the interval signature over
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sig_valid_q <= 1'b0;
    end else begin
      sig_valid_q <= absorb && tag_q.intv_last;
    end
  end

  // Run end and interval count only matter with the valid flag
  always_ff @(posedge clk_i) begin
    sig_run_last_q <= tag_q.run_last;
    sig_interval_q <= tag_q.interval;
  end

  assign sig_o.valid     = sig_valid_q;
  assign sig_o.run_last  = sig_run_last_q;
  assign sig_o.interval  = sig_interval_q;
  assign sig_o.signature = glfsr_q;

  // The assertions are disabled by the reset that also clears the flops.
  /* verilator lint_off SYNCASYNCNET */

  // Check tags and state
  `KL_ASSERT(GlfsrKnown_A, !$isunknown(glfsr_q), clk_i, rst_ni)
  `KL_ASSERT(AbsorbKnown_A, absorb |-> !$isunknown(comp_q), clk_i, rst_ni)
  `KL_ASSERT(SigWithValidTag_A, sig_o.valid |-> $past(tag_valid_q), clk_i, rst_ni)
  `KL_ASSERT(IntvLastIsValid_A, tag_q.intv_last |-> tag_valid_q, clk_i, rst_ni)
  `KL_ASSERT(RunLastEndsInterval_A, tag_q.run_last |-> tag_q.intv_last, clk_i, rst_ni)
  `KL_ASSERT(NoStartWhileAbsorbing_A, start_i |-> !tag_valid_q, clk_i, rst_ni)
  `KL_ASSERT(SigFieldsKnown_A, sig_o.valid |-> !$isunknown(sig_o), clk_i, rst_ni)

  /* verilator lint_on SYNCASYNCNET */

endmodule
