// Pattern cost and key-on run time

function automatic string rate_name(input rate_e rate);
  case (rate)
    RateHalf: return "half";
    RateQuarter: return "quarter";
    default: return "full";
  endcase
endfunction

function automatic string capture_name(input capture_e capture);
  if (capture == CaptureLoc) return "pair";
  return "single";
endfunction

task automatic test_measure_pattern_cost();
  run_cfg_t cfg;
  signature_t sigs[$];
  int unsigned lengths[2] = '{1, 8};
  int unsigned k;
  longint unsigned expected;
  longint unsigned limit;
  string name;

  set_watchdog(1_500_000);
  // Table top-off: a new seed before every pattern
  cfg = base_cfg(8, 33, 1);
  for (int unsigned s = 1; s < 33; s++) cfg.seeds.push_back({$urandom, $urandom});
  cfg.seed_count = 33;
  cfg.reseed_start = 1;
  cfg.reseed_period = 1;
  run_hold_compare(cfg, "table top-off", sigs);
  $display("MEASURE cycles_per_pattern_table_topoff %0d", u_cc.pattern_cycles_max);
  check(u_cc.pattern_cycles_max <= 8 + 4, $sformatf(
        "table top-off: %0d cycles before pattern %0d, limit 12",
        u_cc.pattern_cycles_max,
        u_cc.pattern_cycles_max_at
        ));

  foreach (lengths[n]) begin
    for (int unsigned rate = 0; rate < 3; rate++) begin
      for (int unsigned pair = 0; pair < 2; pair++) begin
        cfg = base_cfg(lengths[n], 16, 4);
        cfg.shift_rate = rate_e'(rate);
        cfg.capture_mode = capture_e'(pair);
        cfg.seed_count = 4;
        cfg.reseed_start = 2;
        cfg.reseed_period = 3;
        for (int unsigned s = 1; s < 4; s++) cfg.seeds.push_back({$urandom, $urandom});
        u_cc.rise_latency = 1;
        u_cc.fall_latency = 1;
        name = $sformatf("L%0d_%s_%s", lengths[n], rate_name(cfg.shift_rate),
                         capture_name(cfg.capture_mode));
        run_hold_compare(cfg, name, sigs);

        // Distance between first shift edges against the table and the limit
        k = rate_cycles(cfg.shift_rate);
        expected = k * lengths[n] + 2 * k + 1 + pair;
        limit = k * (lengths[n] + 4);
        $display("MEASURE cycles_per_pattern_%s %0d", name, u_cc.pattern_cycles_max);
        $display("MEASURE slots_per_pattern_%s %0.2f", name,
                 real'(u_cc.pattern_cycles_max) / real'(k));
        check(u_cc.pattern_intervals == cfg.pattern_count, $sformatf(
              "%s: %0d pattern distances measured", name, u_cc.pattern_intervals));
        check(u_cc.pattern_cycles_max <= limit, $sformatf(
              "%s: %0d cycles before pattern %0d, over the limit of %0d",
              name,
              u_cc.pattern_cycles_max,
              u_cc.pattern_cycles_max_at,
              limit
              ));
        check(u_cc.pattern_cycles_max == expected && u_cc.pattern_cycles_min == expected, $sformatf(
              "%s: %0d to %0d cycles per pattern, %0d before pattern %0d, table gives %0d",
              name,
              u_cc.pattern_cycles_min,
              u_cc.pattern_cycles_max,
              u_cc.pattern_cycles_max,
              u_cc.pattern_cycles_max_at,
              expected
              ));
      end
    end
  end
endtask

task automatic test_measure_keyon();
  run_cfg_t cfg;
  signature_t sigs[$];
  longint unsigned start_cycle;
  longint unsigned run_cycles;
  longint unsigned slots;
  longint unsigned shift_span;
  longint unsigned limit = 8_400_000;

  set_watchdog(40_000_000);
  cfg = base_cfg(250, 32_768, 512);
  cfg.shift_rate = RateHalf;
  $display("keyon: predicting %0d signatures", model::intervals(cfg));
  model::predict(cfg, sigs);
  program_config(cfg);
  program_tables(cfg);
  write_goldens(sigs);

  // Time the run from START to done
  u_apb.write_check(RegIrqStatus, 32'h7);
  prepare_models(cfg);
  start_cycle = cycle;
  u_apb.write_check(RegCtrl, CtrlStart);
  wait_run_end(run_cycles, 40_000_000);
  run_cycles = cycle - start_cycle;
  slots = (run_cycles + 1) / 2;
  shift_span = u_cc.last_shift_cycle - u_cc.first_shift_cycle + 2;
  $display("MEASURE keyon_cycles %0d", run_cycles);
  $display("MEASURE keyon_shift_slots %0d", slots);
  $display("MEASURE keyon_scan_slots %0d", shift_span / 2);
  $display("MEASURE keyon_cycles_per_pattern %0d", u_cc.pattern_cycles_max);
  check(slots < limit, $sformatf("key-on run took %0d slots, limit %0d", slots, limit));
  check_outcome(passed_outcome(cfg, sigs), "keyon");
  check_scoreboard(cfg, sigs, "keyon");
endtask
