// Test enable of the clock gates

// Open every clock gate for a number of core cycles and count the edges
task automatic gates_open_check(input int unsigned cycles, input string label);
  @(negedge clk);
  test_en = 1'b1;
  @(negedge tck);
  @(negedge clk);
  kl_gate_probe_pkg::clear();
  kl_gate_probe_pkg::counting = 1'b1;
  repeat (cycles) @(negedge clk);
  kl_gate_probe_pkg::counting = 1'b0;
  $display("%s: %0d gates, %0d clock edges, %0d passed, %0d with test_en_i low", label,
           kl_gate_probe_pkg::gates, kl_gate_probe_pkg::clock_edges,
           kl_gate_probe_pkg::gated_edges, kl_gate_probe_pkg::closed_edges);
  check(kl_gate_probe_pkg::gates > 0, {label, ": no clock gate found"});
  check(kl_gate_probe_pkg::clock_edges > 0, {label, ": no clock edge counted"});
  check(kl_gate_probe_pkg::closed_edges == 0, {label, ": a clock gate saw test_en_i low"});
  check(kl_gate_probe_pkg::gated_edges == kl_gate_probe_pkg::clock_edges, {
        label, ": a clock gate held back an edge"});
endtask

task automatic test_test_enable();
  run_cfg_t cfg;
  signature_t sigs[$];
  longint unsigned cycles;

  set_watchdog(200_000);
  cfg = base_cfg(4, 8, 4);
  model::predict(cfg, sigs);

  // Open the gates while idle
  // The configuration registers load the APB bus on every edge meanwhile, so
  // both resets follow.
  $display("test_enable: test_en high while idle");
  gates_open_check(200, "idle");
  @(negedge clk);
  test_en = 1'b0;
  power_on();

  // Run with the gates closed
  $display("test_enable: test_en low, run checked against the model");
  program_config(cfg);
  program_tables(cfg);
  write_goldens(sigs);
  start_run(cfg);
  wait_run_end(cycles, 50_000);
  $display("test_enable: run ended after %0d cycles", cycles);
  check_outcome(passed_outcome(cfg, sigs), "test_enable");
  check_scoreboard(cfg, sigs, "test_enable");
endtask
