// Konya-LBIST reference model

package kl_model_pkg;

  import kl_pkg::*;
  import kl_tables_pkg::*;

  typedef logic [NumChains-1:0] chain_vec_t;
  typedef logic [PrpgWidth-1:0] prpg_state_t;
  typedef logic [SigWidth-1:0] signature_t;
  typedef logic [SymWidth-1:0] symbol_t;

  // Run configuration as programmed before START
  typedef struct {
    int unsigned chain_len;
    int unsigned pattern_count;
    int unsigned interval_len;
    int unsigned reseed_start;
    int unsigned reseed_period;
    int unsigned seed_count;
    seed_src_e   seed_source;
    diag_mode_e  diag_mode;
    capture_e    capture_mode;
    rate_e       shift_rate;
    int unsigned se_settle;
    prpg_state_t seeds[$];
    chain_vec_t  mask_sets[MaskSets];
    int unsigned range_first[MaskRanges];
    int unsigned range_set[MaskRanges];
    int unsigned mask_ranges;
  } run_cfg_t;

  // Run iterator, pattern and shift of the vector last yielded, pattern P being the final unload
  typedef struct {
    int unsigned pattern;
    int unsigned shift;
    int unsigned next_pattern;
    int unsigned next_shift;
    prpg_state_t state;
  } run_iter_t;

  // Powers M^(2^k) of the PRPG step matrix, built on first use
  prpg_state_t prpg_power[PrpgWidth][PrpgWidth];
  bit prpg_power_ready = 1'b0;

  // Tap and column copies, built on first use because the table functions are slow to call
  logic [5:0] phase_taps[NumChains][3];
  signature_t compactor_columns[NumChains];
  bit taps_ready = 1'b0;

  // Configuration and schedule

  function automatic run_cfg_t run_cfg_default();
    run_cfg_t cfg;
    cfg.chain_len = 1;
    cfg.pattern_count = 1;
    cfg.interval_len = 1;
    cfg.reseed_start = 0;
    cfg.reseed_period = 1;
    cfg.seed_count = 1;
    cfg.seed_source = SeedTable;
    cfg.diag_mode = DiagCompare;
    cfg.capture_mode = CaptureStuck;
    cfg.shift_rate = RateFull;
    cfg.se_settle = 1;
    cfg.seeds.delete();
    for (int unsigned s = 0; s < MaskSets; s++) begin
      cfg.mask_sets[s] = '0;
    end
    for (int unsigned d = 0; d < MaskRanges; d++) begin
      cfg.range_first[d] = 0;
      cfg.range_set[d]   = 0;
    end
    cfg.mask_ranges = 1;
    return cfg;
  endfunction

  // Mirror the START legality rules
  function automatic bit cfg_is_legal(const ref run_cfg_t cfg);
    longint unsigned patterns = longint'(cfg.pattern_count);
    longint unsigned interval_limit = 64 * longint'(cfg.interval_len);
    if (cfg.chain_len == 0 || cfg.chain_len > MaxChainLen) return 1'b0;
    if (cfg.pattern_count == 0 || cfg.pattern_count > MaxPatterns) return 1'b0;
    if (cfg.interval_len == 0 || patterns > interval_limit) return 1'b0;
    if (cfg.seed_count == 0) return 1'b0;
    if (cfg.seed_source == SeedTable && cfg.seed_count > TableSeeds) return 1'b0;
    if (cfg.seed_source == SeedTap && cfg.seed_count > MaxPatterns) return 1'b0;
    if (cfg.reseed_period == 0) return 1'b0;
    if (cfg.reseed_start == 0 && cfg.seed_count > 1) return 1'b0;
    if (cfg.mask_ranges == 0 || cfg.mask_ranges > MaskRanges) return 1'b0;
    if (cfg.shift_rate == RateIllegal || cfg.se_settle == 0) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int unsigned total_shifts(const ref run_cfg_t cfg);
    return (cfg.pattern_count + 1) * cfg.chain_len;
  endfunction

  function automatic int unsigned num_intervals(const ref run_cfg_t cfg);
    return (cfg.pattern_count + cfg.interval_len - 1) / cfg.interval_len;
  endfunction

  function automatic int unsigned interval_of(const ref run_cfg_t cfg, input int unsigned pattern);
    return pattern / cfg.interval_len;
  endfunction

  function automatic bit is_interval_last(const ref run_cfg_t cfg, input int unsigned pattern);
    return ((pattern + 1) % cfg.interval_len == 0) || (pattern + 1 == cfg.pattern_count);
  endfunction

  // Tell whether a seed is loaded before the first shift of a pattern
  function automatic bit seed_due(const ref run_cfg_t cfg, input int unsigned pattern,
                                  output int unsigned seed_index);
    int unsigned offset;
    int unsigned index;
    seed_index = 0;
    if (pattern >= cfg.pattern_count) return 1'b0;
    if (pattern == 0) return 1'b1;
    if (cfg.seed_count < 2 || cfg.reseed_period == 0 || pattern < cfg.reseed_start) return 1'b0;
    offset = pattern - cfg.reseed_start;
    if (offset % cfg.reseed_period != 0) return 1'b0;
    index = offset / cfg.reseed_period + 1;
    if (index >= cfg.seed_count) return 1'b0;
    seed_index = index;
    return 1'b1;
  endfunction

  // Find the last seed loaded at or before a pattern and the pattern that loaded it
  function automatic void last_seed(const ref run_cfg_t cfg, input int unsigned pattern,
                                    output int unsigned seed_index,
                                    output int unsigned seed_pattern);
    longint unsigned index;
    longint unsigned first;
    longint unsigned start = 64'(cfg.reseed_start);
    longint unsigned period = 64'(cfg.reseed_period);
    longint unsigned count = 64'(cfg.seed_count);
    seed_index   = 0;
    seed_pattern = 0;
    if (count < 2 || period == 0 || start == 0 || pattern < cfg.reseed_start) return;
    index = 64'(pattern - cfg.reseed_start) / period + 1;
    if (index > count - 1) index = count - 1;
    first = start + (index - 1) * period;

    // Step back over a seed that falls on or after pattern P, never loaded
    while (index > 0 && first >= 64'(cfg.pattern_count)) begin
      index--;
      first = (index == 0) ? 0 : first - period;
    end
    seed_index   = 32'(index);
    seed_pattern = 32'(first);
  endfunction

  function automatic prpg_state_t seed_value(const ref run_cfg_t cfg,
                                             input int unsigned seed_index);
    if (seed_index >= cfg.seeds.size()) begin
      $error("kl_model: seed %0d requested, only %0d configured", seed_index, cfg.seeds.size());
      return '0;
    end
    return cfg.seeds[seed_index];
  endfunction

  // PRPG and phase shifter

  function automatic prpg_state_t prpg_step(input prpg_state_t state);
    return {^(state & PrpgFeedback), state[PrpgWidth-1:1]};
  endfunction

  function automatic prpg_state_t matrix_apply(input prpg_state_t matrix[PrpgWidth],
                                               input prpg_state_t state);
    prpg_state_t result;
    for (int unsigned row = 0; row < PrpgWidth; row++) begin
      result[row] = ^(matrix[row] & state);
    end
    return result;
  endfunction

  function automatic void build_prpg_powers();
    prpg_state_t square[PrpgWidth];

    // Row i of the step matrix selects the state bits of next bit i
    for (int unsigned row = 0; row < PrpgWidth - 1; row++) begin
      prpg_power[0][row] = prpg_state_t'(1) << (row + 1);
    end
    prpg_power[0][PrpgWidth-1] = PrpgFeedback;

    // Square repeatedly
    for (int unsigned k = 1; k < PrpgWidth; k++) begin
      for (int unsigned row = 0; row < PrpgWidth; row++) begin
        square[row] = '0;
        for (int unsigned col = 0; col < PrpgWidth; col++) begin
          if (prpg_power[k-1][row][col]) square[row] ^= prpg_power[k-1][col];
        end
      end
      prpg_power[k] = square;
    end
    prpg_power_ready = 1'b1;
  endfunction

  // Step the PRPG a given number of times by matrix powers
  function automatic prpg_state_t prpg_advance(input prpg_state_t state,
                                               input longint unsigned steps);
    prpg_state_t result = state;
    if (!prpg_power_ready) build_prpg_powers();
    for (int unsigned k = 0; k < PrpgWidth; k++) begin
      if (steps[k]) result = matrix_apply(prpg_power[k], result);
    end
    return result;
  endfunction

  function automatic void build_taps();
    for (int unsigned c = 0; c < NumChains; c++) begin
      compactor_columns[c] = '0;
      for (int unsigned k = 0; k < 3; k++) begin
        phase_taps[c][k] = phase_tap(c, k);
        compactor_columns[c][compactor_tap(c, k)] ^= 1'b1;
      end
    end
    taps_ready = 1'b1;
  endfunction

  function automatic chain_vec_t phase_shift(input prpg_state_t state);
    chain_vec_t scan_in;
    if (!taps_ready) build_taps();
    for (int unsigned c = 0; c < NumChains; c++) begin
      scan_in[c] = state[phase_taps[c][0]] ^ state[phase_taps[c][1]] ^ state[phase_taps[c][2]];
    end
    return scan_in;
  endfunction

  // Load stream

  function automatic void run_iter_start(output run_iter_t iter);
    iter.pattern = 0;
    iter.shift = 0;
    iter.next_pattern = 0;
    iter.next_shift = 0;
    iter.state = '0;
  endfunction

  // Yield the scan_in vector of the next shift edge, 0 once the final unload is over
  function automatic bit run_iter_next(const ref run_cfg_t cfg, ref run_iter_t iter,
                                       output chain_vec_t scan_in);
    int unsigned seed_index;
    scan_in = '0;
    if (cfg.chain_len == 0 || iter.next_pattern > cfg.pattern_count) return 1'b0;
    iter.pattern = iter.next_pattern;
    iter.shift   = iter.next_shift;

    if (iter.shift == 0 && seed_due(cfg, iter.pattern, seed_index)) begin
      iter.state = seed_value(cfg, seed_index);
    end
    scan_in = phase_shift(iter.state);
    iter.state = prpg_step(iter.state);

    iter.next_shift++;
    if (iter.next_shift == cfg.chain_len) begin
      iter.next_shift = 0;
      iter.next_pattern++;
    end
    return 1'b1;
  endfunction

  // Return the scan_in vector of one shift edge, pattern P being the final unload
  function automatic chain_vec_t load_vector(const ref run_cfg_t cfg, input int unsigned pattern,
                                             input int unsigned shift);
    int unsigned seed_index;
    int unsigned seed_pattern;
    longint unsigned steps;
    last_seed(cfg, pattern, seed_index, seed_pattern);
    steps = 64'(pattern - seed_pattern) * 64'(cfg.chain_len) + 64'(shift);
    return phase_shift(prpg_advance(seed_value(cfg, seed_index), steps));
  endfunction

  // Masking

  // Return the mask range that holds a pattern's response
  function automatic int unsigned range_of_pattern(const ref run_cfg_t cfg,
                                                   input int unsigned pattern);
    int unsigned active = 0;
    int unsigned first = 0;
    for (int unsigned d = 1; d < cfg.mask_ranges && d < MaskRanges; d++) begin
      if (cfg.range_first[d] <= first) break;
      if (pattern < cfg.range_first[d]) break;
      active = d;
      first  = cfg.range_first[d];
    end
    return active;
  endfunction

  function automatic chain_vec_t mask_for_pattern(const ref run_cfg_t cfg,
                                                  input int unsigned pattern);
    logic [3:0] range = 4'(range_of_pattern(cfg, pattern));
    return cfg.mask_sets[4'(cfg.range_set[range])];
  endfunction

  // Compactor and GLFSR

  function automatic signature_t compact(input chain_vec_t masked);
    signature_t vector = '0;
    if (!taps_ready) build_taps();
    for (int unsigned c = 0; c < NumChains; c++) begin
      if (masked[c]) vector ^= compactor_columns[c];
    end
    return vector;
  endfunction

  function automatic symbol_t gf16_mul(input symbol_t a, input symbol_t b);
    symbol_t product = '0;
    logic [SymWidth:0] multiple = {1'b0, a};
    for (int unsigned k = 0; k < SymWidth; k++) begin
      if (b[k]) product ^= multiple[SymWidth-1:0];
      multiple = multiple << 1;
      if (multiple[SymWidth]) multiple ^= FieldPoly;
    end
    return product;
  endfunction

  function automatic symbol_t phi_coeff(input int unsigned index);
    case (index)
      0: return PhiG0;
      1: return PhiG1;
      2: return PhiG2;
      default: return PhiG3;
    endcase
  endfunction

  // Absorb one compactor vector, u_0 first, as R' = x^4 R + u_0 x^3 + ... + u_3 mod Phi
  function automatic signature_t glfsr_step(input signature_t signature, input signature_t vector);
    symbol_t r[NumSymbols];
    symbol_t top;
    for (int unsigned j = 0; j < NumSymbols; j++) begin
      r[j] = signature[SymWidth*j+:SymWidth];
    end
    for (int unsigned k = 0; k < NumSymbols; k++) begin
      top = r[NumSymbols-1];
      for (int unsigned j = NumSymbols - 1; j > 0; j--) begin
        r[j] = r[j-1] ^ gf16_mul(top, phi_coeff(j));
      end
      r[0] = vector[SymWidth*k+:SymWidth] ^ gf16_mul(top, phi_coeff(0));
    end
    for (int unsigned j = 0; j < NumSymbols; j++) begin
      signature[SymWidth*j+:SymWidth] = r[j];
    end
    return signature;
  endfunction

  function automatic signature_t absorb_unload(input signature_t signature,
                                               input chain_vec_t unload, input chain_vec_t mask);
    return glfsr_step(signature, compact(unload & ~mask));
  endfunction

  // Predictions

  // Interval signatures of a partition of exactly L cells per chain whose capture holds the load
  function automatic void predict_hold_signatures(const ref run_cfg_t cfg,
                                                  output signature_t signatures[$]);
    run_iter_t iter;
    chain_vec_t scan_in;
    chain_vec_t load[];
    chain_vec_t mask;
    signature_t signature = '0;
    signatures.delete();
    if (cfg.chain_len == 0 || cfg.interval_len == 0) return;
    load = new[cfg.chain_len];
    run_iter_start(iter);

    for (int unsigned p = 0; p < cfg.pattern_count; p++) begin
      for (int unsigned j = 0; j < cfg.chain_len; j++) begin
        void'(run_iter_next(cfg, iter, scan_in));
        load[iter.shift] = scan_in;
      end

      // Unload edge j sees the bit of load edge j, which the shift register left in position j
      mask = mask_for_pattern(cfg, p);
      for (int unsigned j = 0; j < cfg.chain_len; j++) begin
        signature = absorb_unload(signature, load[j], mask);
      end
      if (is_interval_last(cfg, p)) begin
        signatures.push_back(signature);
        signature = '0;
      end
    end
  endfunction

  // Write every load of the run, one line per pattern, one hex field per load edge
  function automatic bit export_patterns(const ref run_cfg_t cfg, input string path);
    run_iter_t iter;
    chain_vec_t scan_in;
    int fd = $fopen(path, "w");
    if (fd == 0) begin
      $error("kl_model: cannot open %s", path);
      return 1'b0;
    end
    $fdisplay(fd, "# konya-lbist patterns chains %0d length %0d patterns %0d", NumChains,
              cfg.chain_len, cfg.pattern_count);
    $fdisplay(fd, "# field j is scan_in at load edge j, chain 399 first");
    run_iter_start(iter);
    for (int unsigned p = 0; p < cfg.pattern_count; p++) begin
      for (int unsigned j = 0; j < cfg.chain_len; j++) begin
        void'(run_iter_next(cfg, iter, scan_in));
        if (iter.shift > 0) $fwrite(fd, " ");
        $fwrite(fd, "%h", scan_in);
      end
      $fwrite(fd, "\n");
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  // Sample circuit

  localparam int unsigned SampleChainLen = 8;
  localparam int unsigned SampleCells = NumChains * SampleChainLen;
  localparam int unsigned SampleLanes = 16;
  localparam int unsigned SampleCompares = 2;
  localparam int unsigned SampleCompareChain = 8 * SampleLanes;
  localparam int unsigned SampleFlagChain = SampleCompareChain + 4 * SampleCompares;

  // Cell p of chain c, position 0 driving the scan output
  typedef logic [NumChains-1:0][SampleChainLen-1:0] sample_state_t;
  typedef logic [$clog2(SampleChainLen)-1:0] sample_position_t;

  function automatic logic sample_cell(input sample_state_t state, input int unsigned index);
    return state[index/SampleChainLen][index%SampleChainLen];
  endfunction

  // Read and write a 16-bit word held in two adjacent chains, low byte first
  function automatic logic [15:0] sample_word(input sample_state_t state, input int unsigned chain);
    return {state[chain+1], state[chain]};
  endfunction

  function automatic void sample_put_word(ref sample_state_t state, input int unsigned chain,
                                          input logic [15:0] word);
    state[chain]   = word[7:0];
    state[chain+1] = word[15:8];
  endfunction

  // Compute the state after one capture
  function automatic sample_state_t sample_next_state(input sample_state_t state);
    sample_state_t next;
    int unsigned upper;
    int unsigned lower;
    logic [15:0] product;
    logic [15:0] sum;
    logic [15:0] operand_x;
    logic [15:0] operand_y;

    // Apply rule 30 to every cell, neighbours by flop number around the ring
    for (int unsigned i = 0; i < SampleCells; i++) begin
      upper = (i + 1) % SampleCells;
      lower = (i + SampleCells - 1) % SampleCells;
      next[i/SampleChainLen][i%SampleChainLen] = sample_cell(state, upper) ^
          (sample_cell(state, i) | sample_cell(state, lower));
    end

    // Overwrite the product and sum words of each lane, eight chains a lane
    for (int unsigned lane = 0; lane < SampleLanes; lane++) begin
      int unsigned chain = 8 * lane;
      product = 16'(state[chain]) * 16'(state[chain+1]);
      sum = sample_word(state, chain + 4) + sample_word(state, chain + 2);
      sample_put_word(next, chain + 4, product);
      sample_put_word(next, chain + 6, sum);
    end

    // Set the two equality flags from the x and y words
    for (int unsigned k = 0; k < SampleCompares; k++) begin
      operand_x = sample_word(state, SampleCompareChain + 4 * k);
      operand_y = sample_word(state, SampleCompareChain + 4 * k + 2);
      next[SampleFlagChain][k] = operand_x == operand_y;
    end
    return next;
  endfunction

  // Apply one capture, or a launch and a capture for a pulse pair
  function automatic sample_state_t sample_response(input sample_state_t load,
                                                    input capture_e capture);
    sample_state_t response = sample_next_state(load);
    if (capture == CaptureLoc) response = sample_next_state(response);
    return response;
  endfunction

  // Write one position of every chain
  function automatic void sample_put_position(
      ref sample_state_t state, input sample_position_t position, input chain_vec_t bits);
    for (int unsigned c = 0; c < NumChains; c++) begin
      state[c][position] = bits[c];
    end
  endfunction

endpackage
