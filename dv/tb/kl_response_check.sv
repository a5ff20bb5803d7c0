// Sample circuit response check

module kl_response_check
  import kl_pkg::*;
  import kl_model_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [NumChains-1:0] scan_out_i,
    input logic                 scan_shift_en_i,
    input logic                 scan_mode_i
);

  localparam int unsigned PrintLimit = 8;

  // Run state
  run_cfg_t      run_cfg;
  bit            armed = 1'b0;
  bit            in_run = 1'b0;
  run_iter_t     iter;
  sample_state_t load;
  sample_state_t expected;
  sample_state_t seen;
  int unsigned   checked = 0;
  int unsigned   mismatches = 0;
  int unsigned   printed = 0;

  // Results kept over every run of the test
  int unsigned   errors = 0;
  string         first_error = "";

  // Arm for the next run when the sample circuit drives scan_out_i
  function void configure(run_cfg_t cfg, bit enable);
    string capture;
    run_cfg = cfg;
    armed   = 1'b0;
    in_run  = 1'b0;
    run_iter_start(iter);
    checked = 0;
    mismatches = 0;
    printed = 0;
    if (!enable || !cfg_is_legal(run_cfg)) return;

    // Flag any other chain length, because the prediction needs every cell loaded
    if (cfg.chain_len != SampleChainLen) begin
      flag($sformatf(
           "chain length %0d, the sample circuit needs %0d, no response predicted",
           cfg.chain_len,
           SampleChainLen
           ));
      return;
    end
    armed   = 1'b1;
    capture = cfg.capture_mode == CaptureLoc ? "launch and capture" : "single capture";
    $display("kl_response_check: armed for %0d patterns, %s", cfg.pattern_count, capture);
  endfunction

  function int unsigned error_count();
    return errors;
  endfunction

  function int unsigned responses_checked();
    return checked;
  endfunction

  function void flag(string message);
    errors++;
    mismatches++;
    if (first_error == "") first_error = message;
    if (printed < PrintLimit) begin
      $display("kl_response_check: ERROR at %0t: %s", $time, message);
    end else if (printed == PrintLimit) begin
      $display("kl_response_check: further mismatches are counted, not printed");
    end
    printed++;
  endfunction

  // Compare the unload of one pattern, chain by chain
  function automatic void compare_unload(input int unsigned pattern);
    for (int unsigned c = 0; c < NumChains; c++) begin
      if (seen[c] !== expected[c]) begin
        flag($sformatf(
             "pattern %0d chain %0d: expected %b, seen %b (positions 7 to 0)",
             pattern,
             c,
             expected[c],
             seen[c]
             ));
      end
    end
    checked++;
  endfunction

  // Take one shift edge: unload the previous response, load the next pattern
  function automatic void shift_edge();
    chain_vec_t  scan_in;
    int unsigned pattern;
    int unsigned shift;

    // Leave extra shift edges to the scoreboard
    if (!run_iter_next(run_cfg, iter, scan_in)) return;
    pattern = iter.pattern;
    shift   = iter.shift;
    in_run  = 1'b1;

    if (pattern > 0) sample_put_position(seen, sample_position_t'(shift), scan_out_i);
    if (pattern < run_cfg.pattern_count)
      sample_put_position(load, sample_position_t'(shift), scan_in);
    if (shift != SampleChainLen - 1) return;

    if (pattern > 0) compare_unload(pattern - 1);
    if (pattern < run_cfg.pattern_count) begin
      expected = sample_response(load, run_cfg.capture_mode);
    end
  endfunction

  // Report once when scan mode falls
  function automatic void end_of_run();
    in_run = 1'b0;
    $display("kl_response_check: %0d of %0d responses compared on %0d chains, %0d mismatches",
             checked, run_cfg.pattern_count, NumChains, mismatches);
  endfunction

  always @(posedge clk_i) begin
    if (armed && rst_ni === 1'b1) begin
      if (scan_shift_en_i === 1'b1 && scan_mode_i === 1'b1) shift_edge();
      if (in_run && scan_mode_i !== 1'b1) end_of_run();
    end
  end

endmodule
