// Core reset edges and short pulses

// Rising edge after the rise of rst_ni at which the core logic leaves reset
localparam int unsigned CoreReleaseEdge = 4;
localparam time PollStep = 50ps;

// Edge counts at the last fall and rise of rst_ni
longint unsigned clk_edges = 0;
longint unsigned fall_edge_count = 0;
longint unsigned rise_edge_count = 0;
int unsigned rst_rises = 0;

always @(posedge clk) clk_edges++;
always @(negedge rst_n) fall_edge_count = clk_edges;
always @(posedge rst_n) begin
  rise_edge_count = clk_edges;
  rst_rises++;
end

// Background watch of scan_in_o, armed while it must stay 0
bit scan_in_armed = 1'b0;
bit scan_in_flagged = 1'b0;
string scan_in_label = "";
always @(scan_in or scan_in_armed) begin
  if (scan_in_armed && scan_in != '0 && !scan_in_flagged) begin
    scan_in_flagged = 1'b1;
    check(1'b0, $sformatf(
          "%s: scan_in_o high on %0d chains at %0d ps, edge %0d after the fall of rst_ni",
          scan_in_label, $countones(scan_in), $time, clk_edges - fall_edge_count));
  end
end

task automatic arm_scan_in_watch(input string label);
  scan_in_label = label;
  scan_in_flagged = 1'b0;
  scan_in_armed = 1'b1;
endtask

task automatic measure_clock_period();
  time edge_at;
  @(posedge clk);
  edge_at = $time;
  @(posedge clk);
  clock_period = $time - edge_at;
endtask

// Outputs that a reset drives to 0 at once, the APB response included
function automatic string reset_port_violations();
  string text = reset_violations();

  // Leave out scan_in_o, which is only cleared by the first edge
  if (scan_in != '0) text = text.substr(0, text.len() - 9);
  if (pready) text = {text, " pready"};
  if (pslverr) text = {text, " pslverr"};
  return text;
endfunction

// Poll the outputs from the fall of rst_ni until the core logic has left reset
// scan_in_o is armed from the first rising edge after the fall, and stays armed
// until the caller starts a new run.
task automatic watch_reset(input string label);
  int unsigned rises = rst_rises;
  longint unsigned fall_count = clk_edges;
  string text;
  bit ports_flagged = 1'b0;
  bit ready_flagged = 1'b0;
  time fall_at = $time;
  bit risen;

  #10ps;
  forever begin
    risen = rst_rises != rises;
    if (risen && clk_edges >= rise_edge_count + CoreReleaseEdge) break;
    if (!scan_in_armed && clk_edges > fall_count) arm_scan_in_watch(label);
    text = reset_port_violations();
    if (text != "" && !ports_flagged) begin
      ports_flagged = 1'b1;
      check(1'b0, $sformatf("%s: outputs not 0 at %0d ps after the fall of rst_ni, %s:%s", label,
                            $time - fall_at,
                            risen ? $sformatf(
                                "edge %0d after its rise", clk_edges - rise_edge_count) :
                                $sformatf("edge %0d after it", clk_edges - fall_count), text));
    end
    if (risen && pready && !ready_flagged) begin
      ready_flagged = 1'b1;
      check(1'b0, $sformatf("%s: pready_o high after edge %0d of the release, before edge %0d",
                            label, clk_edges - rise_edge_count, CoreReleaseEdge));
    end
    #(PollStep);
  end
  if (!ports_flagged && !ready_flagged) begin
    $display("%s: outputs held at 0 up to edge %0d after the rise of rst_ni", label,
             CoreReleaseEdge);
  end
endtask

// Read ID from the rise of rst_ni on
task automatic read_at_release(input string label);
  int unsigned idle = u_apb.idle_max;
  logic [31:0] data;
  logic slverr;
  longint unsigned base = clk_edges;
  u_apb.idle_max = 0;
  u_apb.read(RegId, data, slverr);
  u_apb.idle_max = idle;
  $display("%s: ID read from the release completed on edge %0d after it, data 0x%08h", label,
           clk_edges - base, data);
  check(data === BlockId && slverr === 1'b0, $sformatf(
        "%s: ID read from the release returned 0x%08h with PSLVERR %b", label, data, slverr));
  check(clk_edges - base > CoreReleaseEdge, $sformatf(
        "%s: ID read completed on edge %0d after the release", label, clk_edges - base));
endtask

// Check that outputs stay at 0 for some cycles after a reset
task automatic check_run_stopped(input string label, input int unsigned cycles);
  bit flagged = 1'b0;
  repeat (cycles) begin
    @(negedge clk);
    if (!outputs_at_reset(1'b0) && !flagged) begin
      flagged = 1'b1;
      check(1'b0, {label, ": run continued after the reset:", reset_violations()});
    end
  end
endtask

// Tables under a core reset with the APB master reset too

function automatic void pick_table_word(input macro_e macro, output int unsigned word,
                                        output logic [11:0] addr);
  case (macro)
    MacroSeed: begin
      word = $urandom_range(TableSeeds - 1, 0);
      addr = WinSeedBase + 12'(8 * word + 4 * $urandom_range(1, 0));
    end
    MacroMask: begin
      word = $urandom_range(63, 0);
      addr = WinMaskBase + 12'(32 * word + 4 * $urandom_range(7, 0));
    end
    default: begin
      word = $urandom_range(MaxIntervals - 1, 0);
      addr = WinGoldenBase + 12'(8 * word + 4 * $urandom_range(1, 0));
    end
  endcase
endfunction

task automatic bus_reset_in_apb_write(input macro_e macro, input time lead, input time delay);
  window_image_t old_window;
  window_image_t new_window;
  hidden_image_t old_hidden;
  hidden_image_t new_hidden;
  logic [11:0] addr;
  logic [31:0] data;
  logic slverr;
  int unsigned word;
  int unsigned macro_addr;
  int unsigned dropped;
  bit found;
  string label;

  pick_table_word(macro, word, addr);
  label = $sformatf("%s APB write 0x%03h, rst_ni %0d ps before the write edge, bus drop after %0d ps",
                    macro_name(macro), addr, lead, delay);
  $display("table_write_reset_bus: %s", label);

  read_windows(old_window);
  data = $urandom;
  if (data == old_window[window_index(addr)]) data = ~data;
  new_window = old_window;
  new_window[window_index(addr)] = data;

  // Write, with the master dropping it at the reset in the macro write cycle
  dropped = u_apb.dropped_count;
  u_apb.drop_delay = delay;
  u_apb.drop_at_reset = 1'b1;
  u_apb.idle_max = 0;
  fork
    u_apb.write(addr, data, slverr);
    begin
      assert_reset_in_write(macro, lead, 0, 40, found, macro_addr, old_hidden);
      if (found) release_core_reset();
    end
  join
  u_apb.drop_at_reset = 1'b0;
  u_apb.idle_max = 2;
  check(found, $sformatf("%s: no macro write cycle seen", label));
  if (!found) return;
  $display("table_write_reset_bus: %s: macro word %0d, transfer %s", label, macro_addr,
           u_apb.dropped_count != dropped ? "dropped by the master" :
           $sformatf("completed with PSLVERR %b", slverr));
  check(macro_addr == word, $sformatf(
        "%s: macro wrote word %0d, expected %0d", label, macro_addr, word));

  check_watches(label);
  new_hidden = old_hidden;
  check_tables(label, old_window, new_window, old_hidden, new_hidden);
endtask

// Table write by a TAP access command
task automatic reset_in_tap_write(input macro_e macro, input time lead);
  window_image_t old_window;
  window_image_t new_window;
  hidden_image_t old_hidden;
  hidden_image_t new_hidden;
  logic [63:0] status;
  logic [11:0] addr;
  logic [31:0] data;
  int unsigned word;
  int unsigned macro_addr;
  bit found;
  string label;

  pick_table_word(macro, word, addr);
  label = $sformatf("%s TAP write 0x%03h, rst_ni %0d ps before the write edge", macro_name(macro),
                    addr, lead);
  $display("table_write_reset_bus: %s", label);

  read_windows(old_window);
  data = $urandom;
  if (data == old_window[window_index(addr)]) data = ~data;
  new_window = old_window;
  new_window[window_index(addr)] = data;

  // Send, with the reset in the macro write cycle after the Update-DR
  fork
    u_tap.send_access(1'b1, addr, data, status);
    begin
      @(posedge tap_update_dr);
      assert_reset_in_write(macro, lead, 0, 400, found, macro_addr, old_hidden);
      if (found) release_core_reset();
    end
  join
  check(found, $sformatf("%s: no macro write cycle seen", label));
  if (!found) return;

  // The command was in flight when the core logic entered reset
  for (int unsigned poll = 0; poll < 16; poll++) begin
    u_tap.access_status(status);
    if (!status[32]) break;
  end
  $display("table_write_reset_bus: %s: macro word %0d, access result %0d", label, macro_addr,
           status[34:33]);
  check(!status[32] && status[34:33] == u_tap.ResultDropped, $sformatf(
        "%s: access capture 0x%016h, expected the command dropped", label, status));
  check(macro_addr == word, $sformatf(
        "%s: macro wrote word %0d, expected %0d", label, macro_addr, word));

  check_watches(label);
  new_hidden = old_hidden;
  check_tables(label, old_window, new_window, old_hidden, new_hidden);
endtask

task automatic test_table_write_reset_bus();
  // Leads around the falling edge, 1176 ps before the write edge
  time leads[6] = '{300ps, 800ps, 1130ps, 1160ps, 1220ps, 2000ps};
  time delays[2] = '{0ps, 100ps};
  macro_e macros[3] = '{MacroSeed, MacroMask, MacroGolden};

  set_watchdog(2_500_000);
  u_apb.reset_release_edges = CoreReleaseEdge;
  measure_clock_period();
  $display("table_write_reset_bus: clock period %0d ps", clock_period);
  fill_tables();
  check_watches("table fill");

  foreach (macros[m]) begin
    foreach (leads[p]) begin
      foreach (delays[d]) bus_reset_in_apb_write(macros[m], leads[p], delays[d]);
    end
  end
  $display("table_write_reset_bus: %0d APB transfers dropped by the master", u_apb.dropped_count);
  check(u_apb.dropped_count > 0, "the master dropped no transfer at the reset");

  foreach (macros[m]) begin
    reset_in_tap_write(macros[m], 300ps);
    reset_in_tap_write(macros[m], 1220ps);
  end

  check_watches("end of the test");
  $display("table_write_reset_bus: write cycles seen: seed %0d, mask %0d, golden %0d",
           u_seed_watch.write_cycles, u_mask_watch.write_cycles, u_golden_watch.write_cycles);
endtask

// Short pulses of rst_ni in a scan run

// Program a run and wait until it shifts
task automatic start_shifting(input run_cfg_t cfg, output signature_t sigs[$]);
  model::predict(cfg, sigs);
  program_config(cfg);
  program_tables(cfg);
  write_goldens(sigs);
  start_run(cfg);
  while (u_cc.shift_count < 100) @(posedge clk);
  do @(negedge clk); while (!scan_shift_en);
endtask

// Release checks shared by both pulses, then a new run against the model
task automatic check_after_pulse(input run_cfg_t cfg, input string label);
  signature_t sigs[$];
  fork
    watch_reset(label);
    begin
      wait (rst_n);
      read_at_release(label);
    end
  join
  check_run_stopped(label, 200);
  $display("%s: reading the registers", label);
  check_register_resets(label);
  u_part.reset_stretch = 0;

  // Reset a block that kept running with a held rst_ni, so that the new run shows its own result
  if (scan_mode || quiesce_req || iso_en) begin
    $display("%s: block still running, holding rst_ni for %0d cycles", label, ResetHoldCycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (ResetHoldCycles) @(negedge clk);
    rst_n = 1'b1;
    repeat (CoreReleaseEdge + 2) @(posedge clk);
  end
  u_apb.write_check(RegIrqEnable, 32'h7);
  scan_in_armed = 1'b0;
  run_hold_compare(cfg, {label, ", new run"}, sigs);
endtask

task automatic test_reset_glitch();
  run_cfg_t cfg;
  signature_t sigs[$];
  string label;

  set_watchdog(800_000);
  u_apb.reset_release_edges = CoreReleaseEdge;
  measure_clock_period();
  cfg = base_cfg(8, 64, 8);
  cfg.seed_count = 2;
  cfg.reseed_start = 20;
  cfg.seeds.push_back({$urandom, $urandom});

  // Pulse of 1 ns after the falling edge, seen by no rising edge
  label = "reset_glitch: 1 ns pulse between edges";
  start_shifting(cfg, sigs);
  $display("%s: pulse after %0d shifts", label, u_cc.shift_count);
  u_part.reset_stretch = CoreReleaseEdge;
  #100ps;
  rst_n = 1'b0;
  fork
    begin
      #1ns;
      rst_n = 1'b1;
    end
    check_after_pulse(cfg, label);
  join

  // Pulse of 20 ns while clk_i is stopped low
  label = "reset_glitch: 20 ns pulse with clk_i stopped";
  start_shifting(cfg, sigs);
  $display("%s: clock stopped after %0d shifts", label, u_cc.shift_count);
  u_part.reset_stretch = CoreReleaseEdge;
  #100ps;
  clk_stop = 1'b1;
  #10ns;
  rst_n = 1'b0;
  fork
    begin
      #20ns;
      rst_n = 1'b1;
      #10ns;
      clk_stop = 1'b0;
    end
    check_after_pulse(cfg, label);
  join
endtask

// Core reset against the seed loads of a reseeding run

// Find the edges that load a seed, counted from the first shift edge
task automatic find_seed_loads(input run_cfg_t cfg, output int unsigned loads[$]);
  logic [NumChains-1:0] previous;
  bit shifting;
  longint unsigned cycles;
  longint unsigned anchor;

  prepare_models(cfg);
  u_apb.write_check(RegCtrl, CtrlStart);
  do @(negedge clk); while (!scan_shift_en);
  anchor = clk_edges + 1;
  loads.delete();
  while (!bist_done && clk_edges < anchor + 200) begin
    previous = scan_in;
    shifting = scan_shift_en;
    @(negedge clk);
    if (!shifting && scan_in != previous) loads.push_back(int'(clk_edges - anchor));
  end
  wait_run_end(cycles, 20_000);
  u_apb.write_check(RegIrqStatus, 32'h7);
endtask

task automatic test_reset_reseed_edge();
  run_cfg_t cfg;
  signature_t sigs[$];
  int unsigned loads[$];
  int unsigned target;
  int unsigned first;
  time anchor_at;
  string label;

  set_watchdog(600_000);
  u_apb.reset_release_edges = CoreReleaseEdge;
  measure_clock_period();

  // Own seed for every pattern
  cfg = base_cfg(4, 24, 4);
  cfg.seed_count = 24;
  cfg.reseed_start = 1;
  cfg.reseed_period = 1;
  for (int unsigned k = 1; k < cfg.seed_count; k++) cfg.seeds.push_back({$urandom, $urandom});
  model::predict(cfg, sigs);
  program_config(cfg);
  program_tables(cfg);
  write_goldens(sigs);

  // Locate the seed loads in an uncut run
  find_seed_loads(cfg, loads);
  $display("reset_reseed_edge: %0d seed loads, first at edges %p after the first shift edge",
           loads.size(), loads[0:loads.size() > 4 ? 3 : loads.size() - 1]);
  check(loads.size() >= cfg.seed_count - 1, $sformatf(
        "found %0d seed loads, expected %0d", loads.size(), cfg.seed_count - 1));
  target = 0;
  foreach (loads[i]) begin
    if (loads[i] >= 11) begin
      target = loads[i];
      break;
    end
  end
  check(target != 0, "no seed load 11 edges or more after the first shift edge");
  if (target == 0) return;
  first = target - 10;

  // Sweep rst_ni over 20 edges around one load
  for (int unsigned offset = first; offset < first + 20; offset++) begin
    label = $sformatf("reset_reseed_edge: rst_ni 400 ps before edge %0d, seed load at edge %0d",
                      offset, target);
    program_config(cfg, 1'b0);

    // Start a new run, which may drive scan_in_o again
    scan_in_armed = 1'b0;
    prepare_models(cfg);
    u_apb.write_check(RegCtrl, CtrlStart);
    do @(negedge clk); while (!scan_shift_en);
    @(posedge clk);
    anchor_at = $time;
    #(anchor_at + offset * clock_period - 400ps - $time);
    rst_n = 1'b0;
    fork
      watch_reset(label);
      begin
        repeat (ResetHoldCycles) @(negedge clk);
        rst_n = 1'b1;
        read_at_release(label);
      end
    join
    repeat (20) @(posedge clk);
    u_apb.write_check(RegIrqEnable, 32'h7);
  end
  scan_in_armed = 1'b0;

  // Full run afterwards
  run_hold_compare(cfg, "reset_reseed_edge: run after the sweep", sigs);
endtask

// Core reset released at several phases of clk_i

task automatic test_reset_release();
  time phases[6] = '{50ps, 600ps, 1130ps, 1220ps, 1700ps, 2300ps};
  run_cfg_t cfg;
  signature_t sigs[$];
  string label;
  time edge_at;

  set_watchdog(400_000);
  u_apb.reset_release_edges = CoreReleaseEdge;
  measure_clock_period();
  cfg = base_cfg(8, 64, 8);

  foreach (phases[p]) begin
    label = $sformatf("reset_release: rst_ni rises %0d ps after a rising edge", phases[p]);
    scan_in_armed = 1'b0;
    if (p % 2 == 1) begin
      start_shifting(cfg, sigs);
      label = {label, ", in a run"};
    end
    @(negedge clk);
    rst_n = 1'b0;
    fork
      watch_reset(label);
      begin
        repeat (ResetHoldCycles - 1) @(negedge clk);
        @(posedge clk);
        edge_at = $time;
        #(phases[p]);
        rst_n = 1'b1;
        read_at_release(label);
      end
    join
    check_run_stopped(label, 50);
    u_apb.read_expect(RegStatus, 32'h0);
    u_apb.write_check(RegIrqEnable, 32'h7);
  end
  scan_in_armed = 1'b0;
  run_hold_compare(cfg, "reset_release: run after the resets", sigs);
endtask
