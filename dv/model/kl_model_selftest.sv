// Konya-LBIST model self-test

module kl_model_selftest;

  import kl_pkg::*;
  import kl_tables_pkg::*;
  import kl_model_pkg::*;

  localparam int unsigned NoShift = 32'hFFFF_FFFF;
  localparam longint unsigned PrpgPeriod = 64'hFFFF_FFFF_FFFF_FFFF;
  localparam int unsigned NumPeriodPrimes = 7;
  localparam longint unsigned PeriodPrimes[NumPeriodPrimes] = '{3, 5, 17, 257, 641, 65537, 6700417};

  // Faults and limits applied by the scan driver
  typedef struct {
    int unsigned stop_after;
    int unsigned extra_shifts;
    int unsigned flip_in_shift;
    int unsigned flip_out_shift;
    int unsigned flip_out_chain;
    int unsigned low_enable_shift;
  } drive_opts_t;

  int unsigned passed = 0;
  int unsigned failed = 0;
  string       out_dir = "build/model";

  // Scoreboard harness
  logic        clk;
  logic        rst_n = 1'b0;
  chain_vec_t  scan_in = '0;
  chain_vec_t  scan_out = '0;
  logic        scan_en = 1'b0;
  logic        scan_shift_en = 1'b0;
  logic        scan_mode = 1'b0;
  chain_vec_t  cells                   [MaxChainLen];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  kl_scoreboard u_scoreboard (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .scan_in_i      (scan_in),
      .scan_out_i     (scan_out),
      .scan_en_i      (scan_en),
      .scan_shift_en_i(scan_shift_en),
      .scan_mode_i    (scan_mode)
  );

  function automatic void check(input bit ok, input string name);
    if (ok) begin
      passed++;
      $display("kl_model_selftest: ok      %s", name);
    end else begin
      failed++;
      $display("kl_model_selftest: FAILED  %s", name);
    end
  endfunction

  function automatic chain_vec_t random_chains();
    chain_vec_t value;
    for (int unsigned w = 0; w < NumChains; w += 32) begin
      value[w+:32] = $urandom();
    end
    return value;
  endfunction

  function automatic signature_t random_signature();
    return {$urandom(), $urandom()};
  endfunction

  // Independent GF(2^16) arithmetic

  // Multiply fully, then reduce from the top bit down
  function automatic symbol_t slow_mul(input symbol_t a, input symbol_t b);
    logic [2*SymWidth-2:0] product = '0;
    for (int unsigned k = 0; k < SymWidth; k++) begin
      if (b[k]) product ^= (2 * SymWidth - 1)'(a) << k;
    end
    for (int k = 2 * SymWidth - 2; k >= int'(SymWidth); k--) begin
      if (product[k]) product ^= (2 * SymWidth - 1)'(FieldPoly) << (k - SymWidth);
    end
    return product[SymWidth-1:0];
  endfunction

  function automatic void push_symbols(ref symbol_t symbols[$], input signature_t vector);
    for (int unsigned j = 0; j < NumSymbols; j++) begin
      symbols.push_back(vector[SymWidth*j+:SymWidth]);
    end
  endfunction

  // Divide the stream, earliest symbol highest, by Phi on a coefficient array
  function automatic signature_t slow_remainder(input symbol_t symbols[$]);
    symbol_t divisor[NumSymbols+1];
    symbol_t lead;
    signature_t result = '0;
    int unsigned count = symbols.size();
    divisor[0] = 16'h0001;
    divisor[1] = PhiG3;
    divisor[2] = PhiG2;
    divisor[3] = PhiG1;
    divisor[4] = PhiG0;
    for (int unsigned i = 0; i + NumSymbols < count; i++) begin
      lead = symbols[i];
      if (lead == '0) continue;
      for (int unsigned t = 0; t <= NumSymbols; t++) begin
        symbols[i+t] ^= slow_mul(lead, divisor[t]);
      end
    end
    for (int unsigned j = 0; j < NumSymbols && j < count; j++) begin
      result[SymWidth*j+:SymWidth] = symbols[count-1-j];
    end
    return result;
  endfunction

  // Multiply two remainders modulo Phi, coefficients of x^0 to x^3
  function automatic signature_t slow_mulmod(input signature_t a, input signature_t b);
    symbol_t product[2*NumSymbols-1];
    symbol_t reduced[$];
    for (int unsigned k = 0; k < 2 * NumSymbols - 1; k++) begin
      product[k] = '0;
    end
    for (int unsigned i = 0; i < NumSymbols; i++) begin
      for (int unsigned j = 0; j < NumSymbols; j++) begin
        product[i+j] ^= slow_mul(a[SymWidth*i+:SymWidth], b[SymWidth*j+:SymWidth]);
      end
    end
    for (int k = 2 * NumSymbols - 2; k >= 0; k--) begin
      reduced.push_back(product[k]);
    end
    return slow_remainder(reduced);
  endfunction

  function automatic signature_t slow_x_power(input longint unsigned exponent);
    signature_t result = 64'h1;
    signature_t base = 64'h1_0000;
    for (int unsigned k = 0; k < 64; k++) begin
      if (exponent[k]) result = slow_mulmod(result, base);
      base = slow_mulmod(base, base);
    end
    return result;
  endfunction

  // GF(2)[z] remainder and gcd on bit vectors
  function automatic longint unsigned bits_mod(input longint unsigned a, input longint unsigned m);
    int top = 63;
    while (top > 0 && !m[top]) top--;
    for (int k = 63; k >= top; k--) begin
      if (a[k]) a ^= m << (k - top);
    end
    return a;
  endfunction

  function automatic longint unsigned bits_gcd(input longint unsigned a, input longint unsigned b);
    longint unsigned rest;
    while (b != 0) begin
      rest = bits_mod(a, b);
      a = b;
      b = rest;
    end
    return a;
  endfunction

  // Model tests

  task automatic test_prpg();
    prpg_state_t state = 64'h1;
    prpg_state_t stepped;
    prpg_state_t start;
    bit ok;
    $display("kl_model_selftest: PRPG");
    check(PrpgFeedback == 64'h1B, "PrpgFeedback holds x^4 + x^3 + x + 1");
    check(prpg_step(64'h1) == 64'h8000_0000_0000_0000, "one step from the unit seed");
    for (int unsigned k = 0; k < 64; k++) begin
      state = prpg_step(state);
    end
    check(state == 64'hB000_0000_0000_0001, "64 steps from the unit seed");

    // Compare the matrix jump with stepping
    ok = 1'b1;
    start = {$urandom(), $urandom()};
    stepped = start;
    for (int unsigned n = 0; n <= 3000; n++) begin
      if (n inside {0, 1, 63, 64, 65, 127, 128, 1000, 2047, 3000}) begin
        if (prpg_advance(start, 64'(n)) != stepped) ok = 1'b0;
      end
      stepped = prpg_step(stepped);
    end
    check(ok, "matrix jump equals stepping");

    // Check the period 2^64 - 1 and no shorter one
    check(prpg_advance(64'h1, PrpgPeriod) == 64'h1, "state repeats after 2^64 - 1 steps");
    ok = 1'b1;
    for (int unsigned i = 0; i < NumPeriodPrimes; i++) begin
      if (prpg_advance(64'h1, PrpgPeriod / PeriodPrimes[i]) == 64'h1) ok = 1'b0;
    end
    check(ok, "no period (2^64 - 1) / q for any prime factor q");
  endtask

  task automatic test_phase_shifter();
    chain_vec_t unit;
    chain_vec_t expected;
    prpg_state_t a;
    prpg_state_t b;
    bit ok = 1'b1;
    bit distinct = 1'b1;
    $display("kl_model_selftest: phase shifter");
    for (int unsigned i = 0; i < PrpgWidth; i++) begin
      unit = phase_shift(prpg_state_t'(1) << i);
      for (int unsigned c = 0; c < NumChains; c++) begin
        expected[c] = (phase_tap(c, 0) == 6'(i)) ^ (phase_tap(c, 1) == 6'(i)) ^
            (phase_tap(c, 2) == 6'(i));
      end
      if (unit != expected) ok = 1'b0;
    end
    check(ok, "unit states reach exactly the chains that tap them");

    for (int unsigned c = 0; c < NumChains; c++) begin
      if (phase_tap(
              c, 0
          ) == phase_tap(
              c, 1
          ) || phase_tap(
              c, 0
          ) == phase_tap(
              c, 2
          ) || phase_tap(
              c, 1
          ) == phase_tap(
              c, 2
          ))
        distinct = 1'b0;
    end
    check(distinct, "every chain taps three distinct state bits");

    ok = 1'b1;
    for (int unsigned n = 0; n < 50; n++) begin
      a = {$urandom(), $urandom()};
      b = {$urandom(), $urandom()};
      if (phase_shift(a ^ b) != (phase_shift(a) ^ phase_shift(b))) ok = 1'b0;
    end
    check(ok, "phase shifter is linear");
  endtask

  task automatic test_compactor();
    signature_t column;
    chain_vec_t a;
    chain_vec_t b;
    chain_vec_t errors;
    logic [$clog2(NumChains)-1:0] chain;
    bit ok = 1'b1;
    bit unique_columns = 1'b1;
    signature_t columns[NumChains];
    $display("kl_model_selftest: compactor");
    for (int unsigned c = 0; c < NumChains; c++) begin
      column = compact(chain_vec_t'(1) << c);
      columns[c] = column;
      if ($countones(column) != 3) ok = 1'b0;
    end
    check(ok, "every chain column has weight 3");
    for (int unsigned c = 0; c < NumChains; c++) begin
      for (int unsigned d = c + 1; d < NumChains; d++) begin
        if (columns[c] == columns[d]) unique_columns = 1'b0;
      end
    end
    check(unique_columns, "no two chains share a column");

    ok = 1'b1;
    for (int unsigned n = 0; n < 50; n++) begin
      a = random_chains();
      b = random_chains();
      if (compact(a ^ b) != (compact(a) ^ compact(b))) ok = 1'b0;
    end
    check(ok, "compactor is linear");

    // Errors on an odd number of chains give an odd-weight vector
    ok = 1'b1;
    for (int unsigned n = 0; n < 200; n++) begin
      errors = random_chains();
      chain  = $clog2(NumChains)'($urandom_range(NumChains - 1));
      if ($countones(errors) % 2 == 0) errors[chain] ^= 1'b1;
      if ($countones(compact(errors)) % 2 != 1) ok = 1'b0;
    end
    check(ok, "odd error counts always change the vector");

    ok = 1'b1;
    for (int unsigned c = 0; c < NumChains; c++) begin
      for (int unsigned d = c + 1; d < NumChains; d++) begin
        if ((columns[c] ^ columns[d]) == '0) ok = 1'b0;
      end
    end
    check(ok, "every two-chain error changes the vector");
  endtask

  task automatic test_field();
    symbol_t a;
    symbol_t b;
    symbol_t c;
    symbol_t power;
    longint unsigned square;
    bit ok = 1'b1;
    $display("kl_model_selftest: GF(2^16)");
    check(FieldPoly[SymWidth] && FieldPoly[0], "FieldPoly has degree 16 and a constant term");

    // Run Rabin's test, the only prime factor of 16 being 2
    square = 2;
    for (int unsigned k = 0; k < 8; k++) begin
      square = 64'(slow_mul(symbol_t'(square), symbol_t'(square)));
    end
    check(bits_gcd(64'(FieldPoly), square ^ 2) == 1, "gcd(z^256 - z, p) = 1");
    for (int unsigned k = 8; k < 16; k++) begin
      square = 64'(slow_mul(symbol_t'(square), symbol_t'(square)));
    end
    check(square == 2, "z^65536 = z mod p");

    for (int unsigned n = 0; n < 2000; n++) begin
      a = 16'($urandom());
      b = 16'($urandom());
      c = 16'($urandom());
      if (gf16_mul(a, b) != slow_mul(a, b)) ok = 1'b0;
      if (gf16_mul(a, b) != gf16_mul(b, a)) ok = 1'b0;
      if (gf16_mul(a, b ^ c) != (gf16_mul(a, b) ^ gf16_mul(a, c))) ok = 1'b0;
      if (gf16_mul(a, 16'h1) != a) ok = 1'b0;
    end
    check(ok, "gf16_mul matches the slow product and the field laws");

    // Raise sampled elements to the group order
    ok = 1'b1;
    for (int unsigned n = 0; n < 500; n++) begin
      a = 16'($urandom_range(32'hFFFF, 1));
      power = 16'h1;
      for (int unsigned k = 0; k < SymWidth; k++) begin
        power = gf16_mul(gf16_mul(power, power), a);
      end
      if (power != 16'h1) ok = 1'b0;
    end
    check(ok, "a^(2^16 - 1) = 1 for sampled a");
  endtask

  task automatic test_glfsr();
    signature_t r1;
    signature_t r2;
    signature_t v1;
    signature_t v2;
    signature_t signature;
    signature_t vectors[$];
    symbol_t symbols[$];
    bit ok = 1'b1;
    $display("kl_model_selftest: GLFSR");
    check(glfsr_step('0, 64'h0001_0000_0000_0000) == 64'h1, "u_3 alone lands in r_0");
    check(glfsr_step('0, 64'h1) == 64'h0001_0000_0000_0000, "u_0 alone lands in r_3");
    check(glfsr_step(64'h1, '0) == {PhiG3, PhiG2, PhiG1, PhiG0}, "x^4 mod Phi gives the taps");

    for (int unsigned n = 0; n < 200; n++) begin
      r1 = random_signature();
      r2 = random_signature();
      v1 = random_signature();
      v2 = random_signature();
      if (glfsr_step(r1 ^ r2, v1 ^ v2) != (glfsr_step(r1, v1) ^ glfsr_step(r2, v2))) ok = 1'b0;
    end
    check(ok, "GLFSR step is linear");

    // Compare with long division for streams of many lengths
    ok = 1'b1;
    for (int unsigned length = 1; length <= 120; length += 7) begin
      signature = '0;
      symbols.delete();
      for (int unsigned k = 0; k < length; k++) begin
        v1 = random_signature();
        signature = glfsr_step(signature, v1);
        push_symbols(symbols, v1);
      end
      if (signature != slow_remainder(symbols)) ok = 1'b0;
    end
    check(ok, "signature equals the long-division remainder");

    // Confirm that x has order exactly 2^64 - 1, so Phi is primitive
    check(slow_x_power(PrpgPeriod) == 64'h1, "x^(2^64 - 1) = 1 mod Phi");
    ok = 1'b1;
    for (int unsigned i = 0; i < NumPeriodPrimes; i++) begin
      if (slow_x_power(PrpgPeriod / PeriodPrimes[i]) == 64'h1) ok = 1'b0;
    end
    check(ok, "x^((2^64 - 1) / q) != 1 mod Phi for every prime factor q");

    // Flip one bit of one chain in an unload stream
    ok = 1'b1;
    for (int unsigned c = 0; c < NumChains; c++) begin
      chain_vec_t unloads[6];
      int unsigned position = $urandom_range(5);
      signature = '0;
      r1 = '0;
      for (int unsigned k = 0; k < 6; k++) begin
        unloads[k] = random_chains();
        signature  = absorb_unload(signature, unloads[k], '0);
        if (k == position) unloads[k][c] ^= 1'b1;
        r1 = absorb_unload(r1, unloads[k], '0);
      end
      if (signature == r1) ok = 1'b0;
    end
    check(ok, "a single-chain error changes the signature on every chain");
  endtask

  task automatic test_schedule();
    run_cfg_t cfg = run_cfg_default();
    int unsigned seed_index;
    int unsigned due_count = 0;
    bit ok = 1'b1;
    $display("kl_model_selftest: seeds, masks and intervals");

    // Apply 16384 random patterns, then 32 patterns with their own seed
    cfg.pattern_count = 16384 + 32;
    cfg.reseed_start = 16384;
    cfg.reseed_period = 1;
    cfg.seed_count = 33;
    for (int unsigned p = 0; p < cfg.pattern_count; p++) begin
      if (seed_due(cfg, p, seed_index)) begin
        due_count++;
        if (p == 0 && seed_index != 0) ok = 1'b0;
        if (p > 0 && (p < 16384 || seed_index != p - 16383)) ok = 1'b0;
      end
    end
    check(ok && due_count == 33, "seed k at RS + (k - 1) RP");
    cfg.pattern_count = 16400;
    check(!seed_due(cfg, 16400, seed_index) && seed_due(cfg, 16399, seed_index) && seed_index == 16,
          "no seed at or after pattern P");
    cfg.seed_count = 1;
    check(!seed_due(cfg, 16384, seed_index), "a single seed is never reloaded");

    // Ignore descriptor 0 and everything after a non-increasing first pattern
    cfg = run_cfg_default();
    cfg.mask_ranges = 4;
    cfg.range_first = '{7, 3, 3, 10, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
    check(range_of_pattern(cfg, 0) == 0 && range_of_pattern(cfg, 2) == 0 && range_of_pattern(cfg, 3
          ) == 1 && range_of_pattern(cfg, 50) == 1,
          "range with F_0 = 0 and an unreachable descriptor");
    cfg.mask_ranges = 3;
    cfg.range_first = '{0, 2, 5, 9, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
    check(range_of_pattern(cfg, 1) == 0 && range_of_pattern(cfg, 4) == 1 && range_of_pattern(cfg, 5
          ) == 2 && range_of_pattern(cfg, 20) == 2, "ranges beyond R are not used");
    cfg.mask_sets[6] = random_chains();
    cfg.range_set[2] = 6;
    check(mask_for_pattern(cfg, 7) == cfg.mask_sets[6], "range selects its mask set");

    cfg = run_cfg_default();
    cfg.pattern_count = 10;
    cfg.interval_len = 3;
    check(num_intervals(cfg) == 4 && interval_of(cfg, 9) == 3 && interval_of(cfg, 5
          ) == 1 && is_interval_last(cfg, 9) && is_interval_last(cfg, 2) && !is_interval_last(cfg, 3
          ), "interval count and membership");
  endtask

  function automatic run_cfg_t small_cfg();
    run_cfg_t cfg = run_cfg_default();
    cfg.chain_len = 5;
    cfg.pattern_count = 11;
    cfg.interval_len = 3;
    cfg.reseed_start = 3;
    cfg.reseed_period = 4;
    cfg.seed_count = 4;
    for (int unsigned k = 0; k < TableSeeds; k++) begin
      cfg.seeds.push_back({$urandom(), $urandom()});
    end
    for (int unsigned s = 0; s < MaskSets; s++) begin
      cfg.mask_sets[s] = random_chains() & random_chains();
    end
    cfg.mask_ranges = 3;
    cfg.range_first[0] = 9;
    cfg.range_first[1] = 4;
    cfg.range_first[2] = 8;
    cfg.range_set[0] = 2;
    cfg.range_set[1] = 5;
    cfg.range_set[2] = 7;
    return cfg;
  endfunction

  task automatic test_load_stream();
    run_cfg_t cfg = small_cfg();
    run_iter_t iter;
    chain_vec_t load;
    chain_vec_t loads[$];
    signature_t predicted[$];
    signature_t signature;
    symbol_t symbols[$];
    int unsigned pattern;
    int unsigned shift;
    int unsigned count = 0;
    int unsigned seed_index;
    bit ok = 1'b1;
    int fd;
    string line;
    string field;
    $display("kl_model_selftest: load stream and hold prediction");
    check(cfg_is_legal(cfg), "small configuration is legal");

    // Compare the iterator with the random-access load
    run_iter_start(iter);
    while (run_iter_next(
        cfg, iter, load
    )) begin
      pattern = iter.pattern;
      shift   = iter.shift;
      if (pattern != count / cfg.chain_len || shift != count % cfg.chain_len) ok = 1'b0;
      if (load != load_vector(cfg, pattern, shift)) ok = 1'b0;
      if (shift == 0 && seed_due(
              cfg, pattern, seed_index
          ) && load != phase_shift(
              cfg.seeds[seed_index]
          ))
        ok = 1'b0;
      count++;
    end
    check(ok && count == total_shifts(cfg),
          "iterator and load_vector agree, final unload included");
    check(load_vector(cfg, 7, 0) == phase_shift(cfg.seeds[2]) && load_vector(cfg, 6, 2
          ) == phase_shift(prpg_advance(cfg.seeds[1], 3 * 5 + 2)),
          "pattern 7 begins with seed 2, pattern 6 runs on from seed 1");

    // Rebuild the hold signatures from load_vector and long division
    predict_hold_signatures(cfg, predicted);
    ok = predicted.size() == num_intervals(cfg);
    for (int unsigned i = 0; i < num_intervals(cfg) && ok; i++) begin
      symbols.delete();
      for (
          int unsigned p = i * cfg.interval_len;
          p < (i + 1) * cfg.interval_len && p < cfg.pattern_count;
          p++
      ) begin
        for (int unsigned j = 0; j < cfg.chain_len; j++) begin
          load = load_vector(cfg, p, j) & ~mask_for_pattern(cfg, p);
          push_symbols(symbols, compact(load));
        end
      end
      signature = slow_remainder(symbols);
      if (signature != predicted[i]) ok = 1'b0;
    end
    check(ok, "hold signatures match an independent rebuild");

    // Read back the exported patterns
    ok = export_patterns(cfg, {out_dir, "/patterns.txt"});
    fd = $fopen({out_dir, "/patterns.txt"}, "r");
    count = 0;
    while (ok && fd != 0 && $fgets(
        line, fd
    ) > 0) begin
      if (line.len() > 0 && line[0] == "#") continue;
      for (int unsigned j = 0; j < cfg.chain_len; j++) begin
        field = line.substr(j * (NumChains / 4 + 1), j * (NumChains / 4 + 1) + NumChains / 4 - 1);
        if ($sscanf(field, "%h", load) != 1 || load != load_vector(cfg, count, j)) ok = 1'b0;
      end
      count++;
    end
    if (fd != 0) $fclose(fd);
    check(ok && count == cfg.pattern_count, "export_patterns writes every load in order");
  endtask

  // Scoreboard tests

  function automatic drive_opts_t clean_opts();
    drive_opts_t opts;
    opts.stop_after = NoShift;
    opts.extra_shifts = 0;
    opts.flip_in_shift = NoShift;
    opts.flip_out_shift = NoShift;
    opts.flip_out_chain = 0;
    opts.low_enable_shift = NoShift;
    return opts;
  endfunction

  // Drive a run into a partition of exactly L cells per chain that holds its load
  task automatic drive_run(input run_cfg_t cfg, input drive_opts_t opts);
    int unsigned count = 0;
    int unsigned length = cfg.chain_len;
    u_scoreboard.configure(cfg);
    for (int unsigned k = 0; k < MaxChainLen; k++) begin
      cells[k] = '0;
    end
    @(negedge clk);
    scan_mode = 1'b1;
    scan_en   = 1'b1;
    repeat (2) @(negedge clk);

    for (int unsigned p = 0; p <= cfg.pattern_count && count != opts.stop_after; p++) begin
      for (int unsigned j = 0; j < length && count != opts.stop_after; j++) begin
        scan_in = load_vector(cfg, p, j);
        if (count == opts.flip_in_shift) scan_in[0] = ~scan_in[0];
        scan_out = cells[0];
        if (count == opts.flip_out_shift) scan_out[opts.flip_out_chain] ^= 1'b1;
        scan_en = (count != opts.low_enable_shift);
        scan_shift_en = 1'b1;
        @(negedge clk);
        scan_shift_en = 1'b0;
        scan_en = 1'b1;
        for (int unsigned k = 0; k + 1 < length; k++) begin
          cells[k] = cells[k+1];
        end
        cells[length-1] = scan_in;
        count++;
        if (count % 3 == 0) @(negedge clk);
      end

      // Capture window, the partition holds its load
      if (p < cfg.pattern_count) begin
        scan_en = 1'b0;
        repeat (3) @(negedge clk);
        scan_en = 1'b1;
        @(negedge clk);
      end
    end

    repeat (opts.extra_shifts) begin
      scan_shift_en = 1'b1;
      @(negedge clk);
      scan_shift_en = 1'b0;
      @(negedge clk);
    end
    scan_en = 1'b0;
    @(negedge clk);
    scan_mode = 1'b0;
    repeat (2) @(negedge clk);
  endtask

  function automatic bit signatures_match(input signature_t expected[$], input int unsigned skip);
    bit ok = (u_scoreboard.intervals_done() == expected.size());
    foreach (expected[i]) begin
      if (i == skip) begin
        if (u_scoreboard.predicted_signature(i) == expected[i]) ok = 1'b0;
      end else if (u_scoreboard.predicted_signature(i) != expected[i]) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  task automatic test_scoreboard();
    run_cfg_t cfg = small_cfg();
    drive_opts_t opts;
    signature_t expected[$];
    int fd;
    $display("kl_model_selftest: scoreboard");
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    // Run clean, then keep its streams for the galois check
    predict_hold_signatures(cfg, expected);
    drive_run(cfg, clean_opts());
    u_scoreboard.report();
    check(u_scoreboard.error_count() == 0, "clean run has no errors");
    check(u_scoreboard.shifts_seen() == total_shifts(cfg), "every shift seen");
    check(signatures_match(expected, NoShift), "unload signatures equal the hold prediction");
    u_scoreboard.write_streams({out_dir, "/streams.txt"});
    fd = $fopen({out_dir, "/observed.txt"}, "w");
    foreach (expected[i]) begin
      $fdisplay(fd, "%0d %h", i, expected[i]);
    end
    $fclose(fd);

    // Flip one unload bit in interval 1
    opts = clean_opts();
    opts.flip_out_shift = 4 * cfg.chain_len + 2;
    opts.flip_out_chain = 123;
    drive_run(cfg, opts);
    check(u_scoreboard.error_count() == 0 && signatures_match(expected, 1),
          "unload error changes exactly its interval signature");

    // Corrupt one load bit
    opts = clean_opts();
    opts.flip_in_shift = 7;
    drive_run(cfg, opts);
    u_scoreboard.report();
    check(u_scoreboard.error_count() == 1, "scan_in error is counted once");

    // Abort after interval 0
    opts = clean_opts();
    opts.stop_after = 23;
    drive_run(cfg, opts);
    u_scoreboard.report();
    check(
        u_scoreboard.error_count() == 0 && u_scoreboard.shifts_seen() == 23 &&
          u_scoreboard.intervals_done() == 1 &&
          u_scoreboard.predicted_signature(
        0) == expected[0], "early end gives no false error");

    // Shift beyond the run
    opts = clean_opts();
    opts.extra_shifts = 2;
    drive_run(cfg, opts);
    check(u_scoreboard.error_count() == 2, "extra shifts are errors");

    // Drop scan_en at one shift edge
    opts = clean_opts();
    opts.low_enable_shift = 31;
    drive_run(cfg, opts);
    check(u_scoreboard.error_count() == 1, "scan_en low at a shift edge is an error");

    // Run one seed per pattern from the FIFO with a blocking mask
    cfg = small_cfg();
    cfg.seed_source = SeedTap;
    cfg.chain_len = 3;
    cfg.pattern_count = 8;
    cfg.interval_len = 4;
    cfg.reseed_start = 1;
    cfg.reseed_period = 1;
    cfg.seed_count = 8;
    cfg.seeds = cfg.seeds[0:7];
    cfg.mask_ranges = 2;
    cfg.range_first[1] = 4;
    cfg.range_set[0] = 0;
    cfg.range_set[1] = 1;
    cfg.mask_sets[1] = '1;
    predict_hold_signatures(cfg, expected);
    drive_run(cfg, clean_opts());
    check(u_scoreboard.error_count() == 0 && signatures_match(expected, NoShift
          ) && expected[1] == '0 && expected[0] != '0, "FIFO seeds and a fully blocked interval");
  endtask

  initial begin
    void'($value$plusargs("out=%s", out_dir));
    $display("kl_model_selftest: writing files to %s", out_dir);
    test_prpg();
    test_phase_shifter();
    test_compactor();
    test_field();
    test_glfsr();
    test_schedule();
    test_load_stream();
    test_scoreboard();
    $display("kl_model_selftest: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "kl_model_selftest: failures");
    $finish;
  end

endmodule
