// Core reset inside table writes

typedef enum int unsigned {
  MacroSeed,
  MacroMask,
  MacroGolden
} macro_e;

// Window words in the order golden, seed, mask
localparam int unsigned GoldenWindowWords = 128;
localparam int unsigned SeedWindowWords = 128;
localparam int unsigned MaskWindowWords = 512;
localparam int unsigned WindowWords = GoldenWindowWords + SeedWindowWords + MaskWindowWords;

// Macro words that no window shows: seed words 64 to 127 (the TAP seed FIFO), then golden
// words 64 to 127
localparam int unsigned HiddenWords = 128;

typedef logic [31:0] window_image_t[WindowWords];
typedef logic [63:0] hidden_image_t[HiddenWords];

// Look at the watches after their own settle time of 100 ps
localparam time WatchLook = 150ps;
localparam int unsigned ResetHoldCycles = 8;

time clock_period;
int unsigned watch_reported[3] = '{0, 0, 0};

function automatic string macro_name(input macro_e macro);
  case (macro)
    MacroSeed: return "seed";
    MacroMask: return "mask";
    default: return "golden";
  endcase
endfunction

function automatic logic [11:0] window_addr(input int unsigned index);
  if (index < GoldenWindowWords) return WinGoldenBase + 12'(4 * index);
  if (index < GoldenWindowWords + SeedWindowWords) begin
    return WinSeedBase + 12'(4 * (index - GoldenWindowWords));
  end
  return WinMaskBase + 12'(4 * (index - GoldenWindowWords - SeedWindowWords));
endfunction

function automatic int unsigned window_index(input logic [11:0] addr);
  int unsigned offset = 32'(addr[11:2]);
  if (addr >= WinMaskBase) begin
    return GoldenWindowWords + SeedWindowWords + offset - 32'(WinMaskBase[11:2]);
  end
  if (addr >= WinSeedBase) return GoldenWindowWords + offset - 32'(WinSeedBase[11:2]);
  return offset - 32'(WinGoldenBase[11:2]);
endfunction

function automatic string hidden_name(input int unsigned index);
  if (index < 64) return $sformatf("seed macro word %0d", 64 + index);
  return $sformatf("golden macro word %0d", index);
endfunction

// Watched pins of the three macros

function automatic bit watch_write_cycle(input macro_e macro);
  case (macro)
    MacroSeed: return u_seed_watch.write_cycle;
    MacroMask: return u_mask_watch.write_cycle;
    default: return u_golden_watch.write_cycle;
  endcase
endfunction

function automatic int unsigned watch_write_addr(input macro_e macro);
  case (macro)
    MacroSeed: return 32'(u_seed_watch.write_addr);
    MacroMask: return 32'(u_mask_watch.write_addr);
    default: return 32'(u_golden_watch.write_addr);
  endcase
endfunction

// Report every pin change in a write cycle that has not been reported yet
function automatic void check_watches(input string label);
  int unsigned counts[3];
  string messages[3];
  counts = '{u_seed_watch.violations, u_mask_watch.violations, u_golden_watch.violations};
  messages = '{
      u_seed_watch.last_violation,
      u_mask_watch.last_violation,
      u_golden_watch.last_violation
  };
  for (int unsigned m = 0; m < 3; m++) begin
    if (counts[m] > watch_reported[m] + 1) begin
      messages[m] = $sformatf("%s, last of %0d such write cycles", messages[m],
                              counts[m] - watch_reported[m]);
    end
    check(counts[m] == watch_reported[m], $sformatf("%s: %s", label, messages[m]));
    watch_reported[m] = counts[m];
  end
endfunction

// Read the macro words that no window shows, straight from the macro models
function automatic void read_hidden(output hidden_image_t image);
  for (int unsigned k = 0; k < 64; k++) begin
    image[k] = u_dut.u_prpg.u_seed_ram.gen_128x64.u_macro.mem[64+k];
    image[64+k] = u_dut.u_diag.u_golden_ram.gen_128x64.u_macro.mem[64+k];
  end
endfunction

// Read every word of the three windows
task automatic read_windows(output window_image_t image);
  int unsigned idle = u_apb.idle_max;
  logic slverr;
  u_apb.idle_max = 0;
  for (int unsigned index = 0; index < WindowWords; index++) begin
    u_apb.read(window_addr(index), image[index], slverr);
    check(!slverr, $sformatf("table read 0x%03h ended with PSLVERR", window_addr(index)));
  end
  u_apb.idle_max = idle;
endtask

// Compare the tables after the reset with the images before and after the write
task automatic check_tables(input string label, input window_image_t old_window,
                            input window_image_t new_window, input hidden_image_t old_hidden,
                            input hidden_image_t new_hidden);
  window_image_t window;
  hidden_image_t hidden;
  int unsigned off_old = 0;
  int unsigned off_new = 0;
  int unsigned shown = 0;

  read_windows(window);
  read_hidden(hidden);
  foreach (window[i]) begin
    if (window[i] !== old_window[i]) off_old++;
    if (window[i] !== new_window[i]) off_new++;
  end
  foreach (hidden[i]) begin
    if (hidden[i] !== old_hidden[i]) off_old++;
    if (hidden[i] !== new_hidden[i]) off_new++;
  end
  if (off_old == 0 || off_new == 0) begin
    $display("table_write_reset: %s: tables kept, written word holds its %s value", label,
             off_old == 0 ? "old" : "new");
    return;
  end

  // Name the first words that moved
  foreach (window[i]) begin
    if (window[i] !== old_window[i] && shown < 8) begin
      $display("table_write_reset: %s: 0x%03h reads 0x%08h, %s 0x%08h, %s 0x%08h", label,
               window_addr(i), window[i], "before the write", old_window[i], "after it",
               new_window[i]);
      shown++;
    end
  end
  foreach (hidden[i]) begin
    if (hidden[i] !== old_hidden[i] && shown < 8) begin
      $display("table_write_reset: %s: %s holds 0x%016h, %s 0x%016h, %s 0x%016h", label,
               hidden_name(i), hidden[i], "before the write", old_hidden[i], "after it",
               new_hidden[i]);
      shown++;
    end
  end
  check(1'b0, $sformatf(
        "%s: %0d table words differ from the tables before the write, %0d from those after it",
        label,
        off_old,
        off_new
        ));
endtask

// Find a write cycle of a macro and assert rst_ni the given lead before its write edge
// The hidden words are read in the write cycle, before the macro takes the data on the
// write edge. Skip names how many write cycles go by first.
task automatic assert_reset_in_write(input macro_e macro, input time lead,
                                     input int unsigned skip, input int unsigned limit,
                                     output bit found, output int unsigned macro_addr,
                                     output hidden_image_t hidden);
  time edge_at;
  int unsigned seen = 0;
  found = 1'b0;
  check(lead > 0 && lead < clock_period - WatchLook, $sformatf(
        "reset lead of %0d ps does not fit in a write cycle", lead));
  for (int unsigned n = 0; n < limit && !found; n++) begin
    @(posedge clk);
    edge_at = $time;
    #(WatchLook);
    if (watch_write_cycle(macro)) begin
      if (seen == skip) found = 1'b1;
      seen++;
    end
  end
  if (!found) return;
  macro_addr = watch_write_addr(macro);
  read_hidden(hidden);
  #(edge_at + clock_period - lead - $time);
  rst_n = 1'b0;
endtask

// Hold the core reset, release it and wait for both ports
task automatic release_core_reset();
  int unsigned idle = u_apb.idle_max;
  logic [63:0] status;
  repeat (ResetHoldCycles - 1) @(negedge clk);

  // Start a read before the release, so that it waits with pready low like a held access
  u_apb.idle_max = 0;
  fork
    u_apb.read_expect(RegId, BlockId);
    begin
      @(negedge clk);
      rst_n = 1'b1;
    end
  join
  u_apb.idle_max = idle;
  u_apb.write_check(RegIrqEnable, 32'h7);

  // The TAP takes seeds again once PENDING clears
  for (int unsigned poll = 0; poll < 16; poll++) begin
    u_tap.seed_status(status);
    if (!status[0]) break;
  end
  check(!status[0], "seed capture still shows PENDING after the core reset");
endtask

// Fill every table with random words, the TAP seed FIFO included
task automatic fill_tables();
  logic [63:0] status;
  u_apb.idle_max = 0;
  for (int unsigned index = 0; index < WindowWords; index++) begin
    u_apb.write_check(window_addr(index), $urandom);
  end
  u_apb.idle_max = 2;
  for (int unsigned k = 0; k < FifoSeeds; k++) u_tap.send_seed({$urandom, $urandom}, status);
  u_apb.read_expect(RegSeedFifo, FifoSeeds);

  // Empty the FIFO, which keeps its words
  @(negedge clk);
  rst_n = 1'b0;
  release_core_reset();
  u_apb.read_expect(RegSeedFifo, 32'd0);
  $display("table_write_reset: tables and TAP seed FIFO filled with random words");
endtask

// APB write into one window
task automatic reset_in_apb_write(input macro_e macro, input time lead);
  window_image_t old_window;
  window_image_t new_window;
  hidden_image_t old_hidden;
  hidden_image_t new_hidden;
  logic [11:0] addr;
  logic [31:0] data;
  logic slverr;
  int unsigned word;
  int unsigned macro_addr;
  bit found;
  string label;

  // Pick a word of the window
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
  label = $sformatf("%s APB write 0x%03h, rst_ni %0d ps before the write edge", macro_name(macro),
                    addr, lead);
  $display("table_write_reset: %s", label);

  read_windows(old_window);
  data = $urandom;
  if (data == old_window[window_index(addr)]) data = ~data;
  new_window = old_window;
  new_window[window_index(addr)] = data;

  // Write, with the reset in the macro write cycle
  u_apb.idle_max = 0;
  fork
    u_apb.write(addr, data, slverr);
    begin
      assert_reset_in_write(macro, lead, 0, 40, found, macro_addr, old_hidden);
      if (found) release_core_reset();
    end
  join
  u_apb.idle_max = 2;
  check(found, $sformatf("%s: no macro write cycle seen", label));
  if (!found) return;
  $display("table_write_reset: %s: macro word %0d, write done with PSLVERR %0d", label,
           macro_addr, slverr);
  check(macro_addr == word, $sformatf(
        "%s: macro wrote word %0d, expected %0d", label, macro_addr, word));

  check_watches(label);
  new_hidden = old_hidden;
  check_tables(label, old_window, new_window, old_hidden, new_hidden);
endtask

// TAP seed into the FIFO while idle, after queued seeds that are not cut
task automatic reset_in_idle_push(input time lead, input int unsigned queued);
  window_image_t old_window;
  hidden_image_t old_hidden;
  hidden_image_t new_hidden;
  logic [63:0] seed;
  logic [63:0] status;
  int unsigned macro_addr;
  bit found;
  string label;

  label = $sformatf("idle TAP seed after %0d queued, rst_ni %0d ps before the write edge", queued,
                    lead);
  $display("table_write_reset: %s", label);
  for (int unsigned k = 0; k < queued; k++) u_tap.send_seed({$urandom, $urandom}, status);
  read_windows(old_window);
  u_apb.read_expect(RegSeedFifo, queued);

  // Push, with the reset in the FIFO write cycle after the Update-DR
  seed = {$urandom, $urandom};
  fork
    u_tap.send_seed(seed, status);
    begin
      @(posedge tap_update_dr);
      assert_reset_in_write(MacroSeed, lead, 0, 400, found, macro_addr, old_hidden);
      if (found) release_core_reset();
    end
  join
  check(found, $sformatf("%s: no macro write cycle seen", label));
  if (!found) return;
  $display("table_write_reset: %s: macro word %0d", label, macro_addr);
  check(macro_addr >= 64 && macro_addr < 128, $sformatf(
        "%s: FIFO write to macro word %0d", label, macro_addr));
  u_apb.read_expect(RegSeedFifo, 32'd0);

  check_watches(label);
  new_hidden = old_hidden;
  if (macro_addr >= 64 && macro_addr < 128) new_hidden[macro_addr-64] = seed;
  check_tables(label, old_window, old_window, old_hidden, new_hidden);
endtask

// TAP seed into the FIFO during a deterministic run, after sent seeds that are not cut
task automatic reset_in_run_push(input time lead, input int unsigned sent);
  run_cfg_t cfg;
  window_image_t old_window;
  hidden_image_t old_hidden;
  hidden_image_t new_hidden;
  logic [63:0] status;
  int unsigned macro_addr;
  bit found;
  string label;

  label = $sformatf("TAP seed %0d of a deterministic run, rst_ni %0d ps before the write edge",
                    sent + 2, lead);
  $display("table_write_reset: %s", label);
  cfg = tap_cfg(8, 32, 4);
  program_config(cfg);
  read_windows(old_window);

  // Start with two seeds queued and send the others while the run waits for them
  tap_push_seeds(cfg, 0, 2);
  start_run(cfg);
  tap_push_seeds(cfg, 2, sent);
  fork
    u_tap.send_seed(cfg.seeds[2+sent], status);
    begin
      @(posedge tap_update_dr);
      assert_reset_in_write(MacroSeed, lead, 0, 400, found, macro_addr, old_hidden);
      if (found) release_core_reset();
    end
  join
  check(found, $sformatf("%s: no macro write cycle seen", label));
  if (!found) return;
  $display("table_write_reset: %s: macro word %0d, %0d patterns captured", label, macro_addr,
           u_cc.request_count);
  check(macro_addr >= 64 && macro_addr < 128, $sformatf(
        "%s: FIFO write to macro word %0d", label, macro_addr));
  u_apb.read_expect(RegStatus, 32'h0);

  check_watches(label);
  new_hidden = old_hidden;
  if (macro_addr >= 64 && macro_addr < 128) new_hidden[macro_addr-64] = cfg.seeds[2+sent];
  check_tables(label, old_window, old_window, old_hidden, new_hidden);
endtask

// Golden write of the diagnosis unit in dump mode, after dumps that are not cut
task automatic reset_in_dump_write(input time lead, input int unsigned skip);
  run_cfg_t cfg;
  signature_t sigs[$];
  window_image_t old_window;
  window_image_t new_window;
  hidden_image_t old_hidden;
  hidden_image_t new_hidden;
  int unsigned interval;
  int unsigned macro_addr;
  bit found;
  string label;

  label = $sformatf("dump of interval %0d, rst_ni %0d ps before the write edge", skip, lead);
  $display("table_write_reset: %s", label);
  cfg = base_cfg(8, 64, 4);
  cfg.diag_mode = DiagDump;
  model::predict(cfg, sigs);
  program_config(cfg);
  program_tables(cfg);
  read_windows(old_window);

  // Run, with the reset in the dump write of one interval
  start_run(cfg);
  assert_reset_in_write(MacroGolden, lead, skip, 20_000, found, macro_addr, old_hidden);
  check(found, $sformatf("%s: no macro write cycle seen", label));
  if (!found) return;
  interval = u_sb.intervals_done() - 1;
  release_core_reset();
  $display("table_write_reset: %s: macro word %0d, %0d intervals unloaded", label, macro_addr,
           interval + 1);
  check(interval == skip && macro_addr == skip, $sformatf(
        "%s: macro wrote word %0d after %0d intervals", label, macro_addr, interval + 1));
  u_apb.read_expect(RegStatus, 32'h0);

  // Earlier intervals hold their dumped signatures
  for (int unsigned i = 0; i < interval && i < sigs.size(); i++) begin
    old_window[2*i] = sigs[i][31:0];
    old_window[2*i+1] = sigs[i][63:32];
  end
  new_window = old_window;
  if (interval < sigs.size()) begin
    new_window[2*interval] = sigs[interval][31:0];
    new_window[2*interval+1] = sigs[interval][63:32];
  end

  check_watches(label);
  new_hidden = old_hidden;
  check_tables(label, old_window, new_window, old_hidden, new_hidden);
endtask

task automatic test_table_write_reset();
  time leads[5] = '{300ps, 800ps, 1100ps, 1250ps, 2000ps};
  int unsigned queued[5] = '{0, 9, 22, 41, 63};
  int unsigned skips[5] = '{0, 3, 6, 11, 15};
  time edge_at;

  set_watchdog(1_500_000);
  @(posedge clk);
  edge_at = $time;
  @(posedge clk);
  clock_period = $time - edge_at;
  $display("table_write_reset: clock period %0d ps", clock_period);

  fill_tables();
  check_watches("table fill");

  foreach (leads[p]) reset_in_apb_write(MacroSeed, leads[p]);
  foreach (leads[p]) reset_in_apb_write(MacroMask, leads[p]);
  foreach (leads[p]) reset_in_apb_write(MacroGolden, leads[p]);
  foreach (leads[p]) reset_in_idle_push(leads[p], queued[p]);
  foreach (leads[p]) reset_in_run_push(leads[p], p);
  foreach (leads[p]) reset_in_dump_write(leads[p], skips[p]);

  check_watches("end of the test");
  $display("table_write_reset: write cycles seen: seed %0d, mask %0d, golden %0d",
           u_seed_watch.write_cycles, u_mask_watch.write_cycles, u_golden_watch.write_cycles);
endtask
