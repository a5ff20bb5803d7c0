// Random fault sets against the exhaustive solver

  // Add a random cluster of cell faults to memory m and list its cells
  static function void add_random_cluster(input int m, ref kl_mbist_solver_pkg::cell_t cells[$]);
    int unsigned words = words_in(m);
    int unsigned data_bits = data_bits_in(m);
    int unsigned columns = columns_in(m);
    int unsigned pick = $urandom_range(99, 0);
    int unsigned addr = $urandom_range(words - 1, 0);
    int unsigned col = $urandom_range(columns - 1, 0);
    int unsigned count;
    int unsigned addrs[$];
    int unsigned cols[$];

    if (pick < 40) begin
      // Single cell
      addrs.push_back(addr);
      cols.push_back(col);
    end else if (pick < 60) begin
      // Cells of one column
      count = $urandom_range(6, 2);
      repeat (count) begin
        addrs.push_back($urandom_range(words - 1, 0));
        cols.push_back(col);
      end
    end else if (pick < 75) begin
      // Three or more cells of one word
      count = $urandom_range(5, 3);
      repeat (count) begin
        addrs.push_back(addr);
        cols.push_back($urandom_range(columns - 1, 0));
      end
    end else if (pick < 90 || spare_ios_in(m) == 0) begin
      // Two cells of one word
      addrs.push_back(addr);
      cols.push_back(col);
      addrs.push_back(addr);
      cols.push_back($urandom_range(columns - 1, 0));
    end else begin
      // Spare IO cells
      count = $urandom_range(3, 1);
      repeat (count) begin
        addrs.push_back($urandom_range(words - 1, 0));
        cols.push_back($urandom_range(columns - 1, data_bits));
      end
    end

    // A quarter of the cells fail only one transition
    foreach (addrs[i]) begin
      bit value = 1'($urandom);
      if ($urandom_range(3, 0) == 0) add_fault(m, fault_transition(addrs[i], cols[i], value));
      else add_fault(m, fault_stuck_at(addrs[i], cols[i], value));
      kl_mbist_solver_pkg::add_cell(cells, addrs[i], cols[i]);
    end
  endfunction

  // Rows and columns of a repair, as the solver lists them
  static function void repair_lists(input int m, input kl_mbist_repair_t value,
                                    output int unsigned rows[$], output int unsigned cols[$]);
    rows.delete();
    cols.delete();
    for (int r = 0; r < int'(spare_rows_in(m)); r++) begin
      if (value.rows[r].valid) rows.push_back(int'(value.rows[r].addr));
    end
    for (int c = 0; c < int'(spare_ios_in(m)); c++) cols.push_back(int'(value.cols[c]));
  endfunction

  // Trials on one memory, started from the default repair each. +mem=M
  // selects the memory and +trials=N the count.
  static task test_repair_random();
    int m = 0;
    int trials = 100;
    int unsigned clusters_min;
    int unsigned clusters_max;
    int unsigned detected_trials = 0;
    int unsigned repairable_trials = 0;
    int unsigned unrepairable_trials = 0;
    longint unsigned trial_cycles;
    void'($value$plusargs("mem=%d", m));
    void'($value$plusargs("trials=%d", trials));
    clusters_min = m == 0 ? 2 : 1;
    clusters_max = m == 0 ? 7 : m == 1 ? 3 : 5;
    trial_cycles = 4 * pass_slots(parse_program(builtin_text(int'(ProgMarchCm))), words_in(m),
                                  4'b0001, 0) + 8 * words_in(m) + 4000;
    set_watchdog(cycle + longint'(trials) * trial_cycles + 10_000);
    note($sformatf("random repair: memory %0d, %0d trials", m, trials));

    for (int trial = 0; trial < trials; trial++) begin
      string label = $sformatf("trial %0d", trial);
      kl_mbist_solver_pkg::cell_t cells[$];
      kl_mbist_solver_pkg::cell_t seen[$];
      kl_mbist_solver_pkg::solve_t solved;
      run_cfg_t cfg;
      run_result_t result;
      kl_mbist_status_e status;
      kl_mbist_verdict_e verdict;
      kl_mbist_repair_t solution;
      int unsigned rows[$];
      int unsigned cols[$];
      int rows_used;
      int ios_used;
      int unsigned clusters;
      bit all_seen = 1'b1;
      int unsigned bg;

      if (trial % 25 == 0 && trial != 0) begin
        note($sformatf(
             "random repair: %0d trials, %0d fully detected, %0d repairable, %0d not",
             trial,
             detected_trials,
             repairable_trials,
             unrepairable_trials
             ));
      end

      // Fault set
      clear_all_faults();
      clusters = $urandom_range(clusters_max, clusters_min);
      repeat (clusters) add_random_cluster(m, cells);
      for (int i = 0; i < int'(fault_count(m)); i++) begin
        note($sformatf("%s: %s", label, fault_text(get_fault(m, i))));
      end

      // Short program, one background, from the default repair
      set_repair(m, repair_to_reg(default_repair(m)));
      bg = $urandom_range(3, 0);
      cfg = repair_cfg(8'(1 << m), $urandom_range(9, 0) < 7 ? ProgMatsPlus : ProgMarchCm,
                       4'(1 << bg));
      model_run(cfg, label, result);

      // Compare with the solver when the raw test saw every faulty cell
      foreach (result.mems[m].raw_records[i]) begin
        record_t record = result.mems[m].raw_records[i];
        kl_mbist_solver_pkg::add_word(seen, record.addr, record.mismatch, columns_in(m));
      end
      foreach (cells[i]) begin
        bit found = 1'b0;
        foreach (seen[j]) found |= seen[j].addr == cells[i].addr && seen[j].col == cells[i].col;
        all_seen &= found;
      end
      if (!all_seen) begin
        note($sformatf("%s: the program misses a fault, no solver check", label));
        continue;
      end
      detected_trials++;
      solved = kl_mbist_solver_pkg::solve_repair(cells, spare_rows_in(m), spare_ios_in(m),
                                                 columns_in(m));
      get_result(m, status, verdict, rows_used, ios_used);
      check(verdict == (solved.found ? VerdictRepairable : VerdictUnrepairable), $sformatf(
            "%s: verdict %0d, the solver says %0s",
            label,
            verdict,
            solved.found ? "repairable" : "unrepairable"
            ));
      if (!solved.found) begin
        unrepairable_trials++;
        continue;
      end
      repairable_trials++;
      get_solution(m, solution);
      repair_lists(m, solution, rows, cols);
      check(rows_used == rows.size(), $sformatf(
            "%s: ROWS_USED %0d with %0d valid rows", label, rows_used, rows.size()));
      check(kl_mbist_solver_pkg::repair_valid(
            cells, rows, cols, spare_rows_in(m), spare_ios_in(m), columns_in(m)), $sformatf(
            "%s: solution %s does not cover the faults", label, reg_repair_text(solution)));
      check(status == StatusRepaired, $sformatf(
            "%s: status %s after a valid repair", label, status_text(status)));
      sweep_clean(8'(1 << m), label);
    end
    note($sformatf(
         "random repair: memory %0d done, %0d trials, %0d fully detected, %0d repairable",
         m,
         trials,
         detected_trials,
         repairable_trials
         ));
    check(repairable_trials > 0 && unrepairable_trials > 0,
          "random repair: the trials missed one of the verdicts");
  endtask
