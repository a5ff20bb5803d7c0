// Konya-LBIST scan scoreboard

module kl_scoreboard
  import kl_pkg::*;
  import kl_model_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [NumChains-1:0] scan_in_i,
    input logic [NumChains-1:0] scan_out_i,
    input logic                 scan_en_i,
    input logic                 scan_shift_en_i,
    input logic                 scan_mode_i
);

  localparam int unsigned PrintLimit = 5;
  localparam int unsigned ChainPrintLimit = 4;

  // Run state
  run_cfg_t    run_cfg;
  bit          armed = 1'b0;
  run_iter_t   iter;
  int unsigned run_shifts;
  int unsigned shift_count = 0;
  int unsigned extra_shifts = 0;
  int unsigned errors = 0;
  int unsigned printed = 0;

  // Unload state
  chain_vec_t  response_mask;
  signature_t  signature;
  int unsigned completed = 0;
  signature_t  signatures       [MaxIntervals];
  bit          signature_valid  [MaxIntervals];
  signature_t  streams          [MaxIntervals] [$];

  function void configure(run_cfg_t cfg);
    run_cfg = cfg;
    armed   = cfg_is_legal(run_cfg);
    run_iter_start(iter);
    run_shifts = total_shifts(run_cfg);
    shift_count = 0;
    extra_shifts = 0;
    errors = 0;
    printed = 0;
    response_mask = '0;
    signature = '0;
    completed = 0;
    for (int unsigned i = 0; i < MaxIntervals; i++) begin
      signatures[i] = '0;
      signature_valid[i] = 1'b0;
      streams[i].delete();
    end
    if (!armed) begin
      $display("kl_scoreboard: illegal configuration, every shift edge will be an error");
    end
  endfunction

  function int unsigned error_count();
    return errors;
  endfunction

  function int unsigned shifts_seen();
    return shift_count;
  endfunction

  function int unsigned intervals_done();
    return completed;
  endfunction

  function logic [63:0] predicted_signature(int unsigned interval);
    if (interval >= MaxIntervals || !signature_valid[interval]) begin
      $display("kl_scoreboard: no signature for interval %0d", interval);
      return '0;
    end
    return signatures[interval];
  endfunction

  function void flag(string message);
    errors++;
    if (printed < PrintLimit) begin
      $display("kl_scoreboard: ERROR at %0t: %s", $time, message);
    end else if (printed == PrintLimit) begin
      $display("kl_scoreboard: further errors are counted, not printed");
    end
    printed++;
  endfunction

  function automatic string chain_list(chain_vec_t difference);
    string text = "";
    int unsigned listed = 0;
    int unsigned total = 0;
    for (int unsigned c = 0; c < NumChains; c++) begin
      if (difference[c] !== 1'b0) begin
        if (listed < ChainPrintLimit) begin
          text = {text, $sformatf(" %0d", c)};
          listed++;
        end
        total++;
      end
    end
    if (total > listed) text = {text, $sformatf(" and %0d more", total - listed)};
    return text;
  endfunction

  // Check one shift edge and absorb its unload
  function automatic void shift_edge();
    int unsigned pattern;
    int unsigned shift;
    int unsigned response;
    int unsigned interval;
    chain_vec_t  expected;
    chain_vec_t  masked;
    signature_t  vector;
    string       chains;
    shift_count++;

    if (scan_en_i !== 1'b1) begin
      flag($sformatf("scan_en low at shift edge %0d", shift_count - 1));
    end

    if (!armed) begin
      flag("shift edge with no run configured");
      return;
    end
    if (!run_iter_next(run_cfg, iter, expected)) begin
      extra_shifts++;
      flag($sformatf("shift edge %0d beyond the run of %0d shifts", shift_count - 1, run_shifts));
      return;
    end
    pattern = iter.pattern;
    shift   = iter.shift;

    // Compare the load
    if (scan_in_i !== expected) begin
      chains = chain_list(scan_in_i ^ expected);
      flag($sformatf("scan_in mismatch, pattern %0d shift %0d, chains%s", pattern, shift, chains));
    end

    // Absorb the response of the previous pattern
    if (pattern == 0) return;
    response = pattern - 1;
    interval = interval_of(run_cfg, response);
    if (shift == 0) response_mask = mask_for_pattern(run_cfg, response);
    masked = scan_out_i & ~response_mask;

    // Name the unknown chains, X ^ X staying X
    if ($isunknown(masked)) begin
      chains = chain_list(masked ^ masked);
      flag($sformatf("unknown unload, response %0d shift %0d, chains%s", response, shift, chains));
    end
    vector = compact(masked);
    if (interval < MaxIntervals) streams[interval].push_back(vector);
    signature = glfsr_step(signature, vector);

    if (shift == run_cfg.chain_len - 1 && is_interval_last(run_cfg, response)) begin
      if (interval < MaxIntervals) begin
        signatures[interval] = signature;
        signature_valid[interval] = 1'b1;
      end
      completed++;
      signature = '0;
    end
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni === 1'b1 && scan_shift_en_i === 1'b1) begin
      if (scan_mode_i === 1'b1) begin
        shift_edge();
      end else begin
        flag("scan_shift_en high outside scan mode");
      end
    end
  end

  // Write the symbol streams and predicted signatures of completed intervals
  function automatic void write_streams(string path);
    int fd = $fopen(path, "w");
    if (fd == 0) begin
      flag($sformatf("cannot open %s", path));
      return;
    end
    $fdisplay(fd, "# konya-lbist symbol streams, u0 u1 u2 u3 per unload edge");
    for (int unsigned i = 0; i < MaxIntervals; i++) begin
      if (!signature_valid[i]) continue;
      $fdisplay(fd, "interval %0d shifts %0d signature %h", i, streams[i].size(), signatures[i]);
      foreach (streams[i][k]) begin
        $fdisplay(fd, "symbols %h %h %h %h", streams[i][k][15:0], streams[i][k][31:16],
                  streams[i][k][47:32], streams[i][k][63:48]);
      end
    end
    $fclose(fd);
  endfunction

  function automatic void report();
    string state;
    if (!armed) state = "not armed";
    else if (shift_count < run_shifts) state = "ended early";
    else state = "complete";
    $display(
        "kl_scoreboard: run %s, %0d of %0d shifts, %0d extra, %0d of %0d intervals, %0d errors",
        state, shift_count - extra_shifts, run_shifts, extra_shifts, completed,
        armed ? num_intervals(run_cfg) : 0, errors);
  endfunction

endmodule
