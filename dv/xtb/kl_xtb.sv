// Four-state top-level harness

`timescale 1ns / 1ps

module kl_xtb;
  import kl_pkg::*;

  localparam int unsigned MaxLen = 512;
  localparam int unsigned SampleLen = 8;
  localparam int unsigned DriveWidth = 13;

  // STATUS bits
  localparam int unsigned StDone = 1;
  localparam int unsigned StPass = 2;
  localparam int unsigned StFail = 3;

  typedef logic [NumChains-1:0] chain_vec_t;

  // Clocks and resets
  logic clk = 1'b0;
  logic tck = 1'b0;
  logic rst_n;
  logic trst_n;

  always begin
    #1.176 clk = 1'b1;
    #1.177 clk = 1'b0;
  end

  always #10 tck = ~tck;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbAddrWidth-1:0] paddr;
  logic [ApbDataWidth-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [ApbDataWidth-1:0] prdata;
  logic pready;
  logic pslverr;

  // TAP
  logic tdi;
  logic tdo;
  logic tap_capture_dr;
  logic tap_shift_dr;
  logic tap_update_dr;
  logic tap_sel_access;
  logic tap_sel_seed;

  // Scan
  chain_vec_t scan_in;
  chain_vec_t scan_out;
  chain_vec_t ring_out;
  chain_vec_t sample_out;
  logic scan_en;
  logic scan_shift_en;
  logic scan_mode;

  // Clock controller and partition
  logic cc_req;
  logic cc_loc;
  logic cc_ack;
  logic capture;
  logic quiesce_req;
  logic quiesce_ack;
  logic iso_en;
  logic part_rst_req;
  logic part_rst_ack;
  logic part_reset;

  // Status
  logic irq;
  logic bist_done;
  logic bist_fail;

  kl_top u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .tck_i           (tck),
      .trst_ni         (trst_n),
      .test_en_i       (1'b0),
      .psel_i          (psel),
      .penable_i       (penable),
      .pwrite_i        (pwrite),
      .paddr_i         (paddr),
      .pwdata_i        (pwdata),
      .pstrb_i         (pstrb),
      .pprot_i         (pprot),
      .prdata_o        (prdata),
      .pready_o        (pready),
      .pslverr_o       (pslverr),
      .tdi_i           (tdi),
      .tdo_o           (tdo),
      .tap_capture_dr_i(tap_capture_dr),
      .tap_shift_dr_i  (tap_shift_dr),
      .tap_update_dr_i (tap_update_dr),
      .tap_sel_access_i(tap_sel_access),
      .tap_sel_seed_i  (tap_sel_seed),
      .scan_in_o       (scan_in),
      .scan_out_i      (scan_out),
      .scan_en_o       (scan_en),
      .scan_shift_en_o (scan_shift_en),
      .scan_mode_o     (scan_mode),
      .cc_req_o        (cc_req),
      .cc_loc_o        (cc_loc),
      .cc_ack_i        (cc_ack),
      .quiesce_req_o   (quiesce_req),
      .quiesce_ack_i   (quiesce_ack),
      .iso_en_o        (iso_en),
      .part_rst_req_o  (part_rst_req),
      .part_rst_ack_i  (part_rst_ack),
      .part_reset_i    (part_reset),
      .irq_o           (irq),
      .bist_done_o     (bist_done),
      .bist_fail_o     (bist_fail)
  );

  // Sample circuit, its logic picked at build time
  kl_sample_circuit u_sample (
      .clk_i     (clk),
      .shift_i   (scan_shift_en),
      .capture_i (capture),
      .scan_in_i (scan_in),
      .scan_out_o(sample_out)
  );

  bit use_sample = 1'b0;
  assign scan_out = use_sample ? sample_out : ring_out;

  // Clock controller responder
  logic pulse_second;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture <= 1'b0;
      cc_ack <= 1'b0;
      pulse_second <= 1'b0;
    end else begin
      capture <= 1'b0;
      if (pulse_second) begin
        pulse_second <= 1'b0;
        capture <= 1'b1;
        cc_ack <= 1'b1;
      end else if (cc_req && !cc_ack && !capture) begin
        capture <= 1'b1;
        pulse_second <= cc_loc;
        cc_ack <= !cc_loc;
      end else if (!cc_req && cc_ack) begin
        cc_ack <= 1'b0;
      end
    end
  end

  // Partition responder
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiesce_ack  <= 1'b0;
      part_rst_ack <= 1'b0;
    end else begin
      quiesce_ack  <= quiesce_req;
      part_rst_ack <= part_rst_req;
    end
  end

  assign part_reset = 1'b0;

  // Ring-buffer chains, position 0 of every chain at ring[head]
  chain_vec_t ring[MaxLen];
  int unsigned ring_len = 8;
  int unsigned head = 0;
  chain_vec_t forced_chains = '0;
  logic forced_value = 1'bx;

  assign ring_out = (ring[head] & ~forced_chains) | (forced_chains & {NumChains{forced_value}});

  // Shift in, or on a capture fill the forced chains with their value
  always @(posedge clk) begin
    if (scan_shift_en) begin
      ring[head] <= scan_in;
      head <= (head + 1 == ring_len) ? 0 : head + 1;
    end else if (capture) begin
      for (int unsigned i = 0; i < ring_len; i++) begin
        ring[i] <= (ring[i] & ~forced_chains) | (forced_chains & {NumChains{forced_value}});
      end
    end
  end

  task automatic ring_setup(input int unsigned length, input chain_vec_t chains, input logic value);
    ring_len = length;
    head = 0;
    forced_chains = chains;
    forced_value = value;
    for (int unsigned i = 0; i < MaxLen; i++) begin
      ring[i] = '0;
    end
  endtask

  // Results
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned apb_errors = 0;

  function automatic void report(input string name, input bit ok, input string detail);
    if (ok) begin
      passed++;
      $display("xtb: PASS %s", name);
    end else begin
      failed++;
      $display("xtb: FAIL %s: %s", name, detail);
    end
  endfunction

  // Stop a hung run
  longint unsigned cycle = 0;
  longint unsigned max_cycles = 400_000;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == max_cycles) begin
      $display("xtb: FAIL watchdog: no end after %0d cycles", cycle);
      $display("xtb: %0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  // One APB transfer, driven just after the rising edge that it follows
  task automatic apb_access(input logic write, input logic [ApbAddrWidth-1:0] addr,
                            input logic [31:0] wdata, output logic [31:0] rdata,
                            output logic error);
    int unsigned waits = 0;
    @(posedge clk);
    #0.2;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? wdata : '0;
    pstrb = write ? 4'hF : 4'h0;
    @(posedge clk);
    #0.2;
    penable = 1'b1;
    forever begin
      @(posedge clk);
      if (pready === 1'b1) begin
        break;
      end
      waits++;
      if (waits > 100) begin
        $display("xtb: APB access to 0x%03h never completed", addr);
        apb_errors++;
        break;
      end
    end
    rdata = prdata;
    error = pslverr;
    #0.2;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(input logic [ApbAddrWidth-1:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    logic error;
    apb_access(1'b1, addr, data, unused, error);
    if (error !== 1'b0) begin
      $display("xtb: APB write 0x%03h ended with pslverr %b", addr, error);
      apb_errors++;
    end
  endtask

  task automatic apb_read(input logic [ApbAddrWidth-1:0] addr, output logic [31:0] data);
    logic error;
    apb_access(1'b0, addr, '0, data, error);
    if (error !== 1'b0) begin
      $display("xtb: APB read 0x%03h ended with pslverr %b", addr, error);
      apb_errors++;
    end
  endtask

  task automatic apb_write64(input logic [ApbAddrWidth-1:0] addr, input logic [63:0] data);
    apb_write(addr, data[31:0]);
    apb_write(addr + 4, data[63:32]);
  endtask

  task automatic apb_read64(input logic [ApbAddrWidth-1:0] addr, output logic [63:0] data);
    logic [31:0] low;
    logic [31:0] high;
    apb_read(addr, low);
    apb_read(addr + 4, high);
    data = {high, low};
  endtask

  // Run configuration
  int unsigned chain_len = 8;
  int unsigned pattern_count = 8;
  int unsigned interval_len = 1;
  int unsigned seed_count = 1;
  int unsigned reseed_start = 0;
  int unsigned reseed_period = 1;
  int unsigned mask_ranges = 1;
  logic capture_pair = 1'b0;
  logic dump_mode = 1'b1;
  logic [63:0] seeds[TableSeeds];
  int unsigned range_first[MaskRanges];
  int unsigned range_set[MaskRanges];

  function automatic int unsigned intervals();
    return (pattern_count + interval_len - 1) / interval_len;
  endfunction

  task automatic program_config();
    logic [31:0] mode;
    mode = 32'h100;
    mode[2] = capture_pair;
    mode[4] = dump_mode;
    apb_write(RegMode, mode);
    apb_write(RegChainLen, chain_len);
    apb_write(RegPatternCount, pattern_count);
    apb_write(RegIntervalLen, interval_len);
    apb_write(RegReseedStart, reseed_start);
    apb_write(RegReseedPeriod, reseed_period);
    apb_write(RegSeedCount, seed_count);
    apb_write(RegMaskRanges, mask_ranges);
    for (int unsigned k = 0; k < seed_count; k++) begin
      apb_write64(WinSeedBase + 12'(8 * k), seeds[k]);
    end
  endtask

  // Write mask set s, bit c blocks chain c
  task automatic write_mask_set(input int unsigned set, input chain_vec_t blocked);
    logic [255:0] word;
    word = blocked[255:0];
    for (int unsigned b = 0; b < 8; b++) begin
      apb_write(WinMaskBase + 12'(32 * (2 * set) + 4 * b), word[32*b+:32]);
    end
    word = '0;
    word[NumChains-257:0] = blocked[NumChains-1:256];
    for (int unsigned b = 0; b < 5; b++) begin
      apb_write(WinMaskBase + 12'(32 * (2 * set + 1) + 4 * b), word[32*b+:32]);
    end
  endtask

  task automatic clear_descriptors();
    for (int unsigned d = 0; d < MaskRanges; d++) begin
      range_first[d] = 0;
      range_set[d]   = 0;
    end
  endtask

  task automatic write_descriptors();
    logic [31:0] descriptor;
    for (int unsigned d = 0; d < MaskRanges; d++) begin
      descriptor = '0;
      descriptor[20:0] = range_first[d];
      descriptor[27:24] = range_set[d];
      apb_write(WinMaskBase + 12'h400 + 12'(4 * d), descriptor);
    end
  endtask

  // Start a run and wait for DONE
  task automatic run_block(output logic [31:0] status);
    longint unsigned started;
    apb_write(RegIrqStatus, 32'h7);
    apb_write(RegCtrl, 32'h1);
    repeat (2) @(posedge clk);
    started = cycle;
    while (bist_done !== 1'b1) begin
      @(posedge clk);
    end
    $display("xtb: run ended after %0d cycles", cycle - started);
    apb_read(RegStatus, status);
  endtask

  // Dump run: fill the golden table with a marker, run, read the table into dumped
  logic [63:0] dumped[MaxIntervals];

  task automatic dump_run(output logic [63:0] last_sig, output logic [31:0] status,
                          output int unsigned stale);
    logic [63:0] marker;
    logic [63:0] value;
    marker = 64'hDEAD_BEEF_0000_0000 | 64'(cycle);
    for (int unsigned i = 0; i < intervals(); i++) begin
      apb_write64(WinGoldenBase + 12'(8 * i), marker + i);
    end
    run_block(status);
    apb_read64(RegLastSigLo, last_sig);
    stale = 0;
    for (int unsigned i = 0; i < intervals(); i++) begin
      apb_read64(WinGoldenBase + 12'(8 * i), value);
      dumped[i] = value;
      if (value === marker + i) begin
        stale++;
      end
    end
  endtask

  // Reset from X
  task automatic reset_from_x();
    logic [DriveWidth-1:0] outputs;
    rst_n  = 1'bx;
    trst_n = 1'bx;
    repeat (4) @(negedge clk);

    // Release both resets before asserting them
    rst_n  = 1'b1;
    trst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Assert both resets with the inputs idle
    rst_n = 1'b0;
    trst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    tdi = 1'b0;
    tap_capture_dr = 1'b0;
    tap_shift_dr = 1'b0;
    tap_update_dr = 1'b0;
    tap_sel_access = 1'b0;
    tap_sel_seed = 1'b0;
    repeat (8) @(negedge clk);
    outputs = control_outputs();
    report("reset_from_x_in_reset", !$isunknown(outputs), $sformatf("outputs %b in reset", outputs
           ));
    report("reset_from_x_values", outputs[DriveWidth-1:2] === '0, $sformatf(
           "outputs %b in reset, expected zeros", outputs));

    // Release and look again
    rst_n  = 1'b1;
    trst_n = 1'b1;
    repeat (4) @(negedge clk);
    outputs = control_outputs();
    report("reset_from_x_released", !$isunknown(outputs), $sformatf(
           "outputs %b after the release", outputs));
  endtask

  // scan_en to bist_fail, then pready and pslverr
  function automatic logic [DriveWidth-1:0] control_outputs();
    return {
      scan_en,
      scan_shift_en,
      scan_mode,
      cc_req,
      cc_loc,
      quiesce_req,
      iso_en,
      part_rst_req,
      irq,
      bist_done,
      bist_fail,
      pready,
      pslverr
    };
  endfunction

  // Masked X chains on ring chains of one length, signatures kept per forced value
  logic [63:0] sigs[3] [MaxIntervals];
  logic [63:0] last[3];

  task automatic x_mask_case(input int unsigned length, input int unsigned patterns,
                             input int unsigned interval);
    chain_vec_t x_chains;
    chain_vec_t leaky;
    logic [63:0] open_last[3];
    logic [63:0] last_sig;
    logic [31:0] status;
    logic fills[3];
    string name;
    int unsigned stale;
    bit known;
    bit same;

    // Chains at both ends of each mask word
    x_chains = '0;
    x_chains[0] = 1'b1;
    x_chains[1] = 1'b1;
    x_chains[137] = 1'b1;
    x_chains[255] = 1'b1;
    x_chains[256] = 1'b1;
    x_chains[399] = 1'b1;
    leaky = x_chains;
    leaky[137] = 1'b0;

    // Two ranges, each with its own copy of the mask
    chain_len = length;
    pattern_count = patterns;
    interval_len = interval;
    seed_count = 1;
    reseed_start = 0;
    seeds[0] = 64'h0123_4567_89AB_CDEF ^ 64'(length);
    mask_ranges = 2;
    dump_mode = 1'b1;
    clear_descriptors();
    range_first[1] = patterns / 2;
    range_set[0]   = 2;
    range_set[1]   = 5;
    program_config();
    write_mask_set(2, x_chains);
    write_mask_set(5, x_chains);
    write_descriptors();
    $display("xtb: L %0d P %0d I %0d, chains 0 1 137 255 256 399 forced", length, patterns,
             interval);

    // Forced chains at X, 0 and 1
    fills = '{1'bx, 1'b0, 1'b1};
    for (int f = 0; f < 3; f++) begin
      ring_setup(length, x_chains, fills[f]);
      dump_run(last_sig, status, stale);
      last[f] = last_sig;
      for (int unsigned i = 0; i < intervals(); i++) begin
        sigs[f][i] = dumped[i];
      end
      name  = $sformatf("L%0d_masked_%b", length, fills[f]);
      known = !$isunknown(last[f]);
      for (int unsigned i = 0; i < intervals(); i++) begin
        known &= !$isunknown(sigs[f][i]);
      end
      report({name, "_known"}, known, $sformatf("LAST_SIG %h, golden 0 %h", last[f], sigs[f][0]));
      report({name, "_written"}, stale == 0 && last[f] === sigs[f][intervals()-1], $sformatf(
             "%0d entries not written, LAST_SIG %h, last entry %h",
             stale,
             last[f],
             sigs[f][intervals()-1]
             ));
      report({name, "_status"}, status[StDone] === 1'b1 && status[StPass] === 1'b1, $sformatf(
             "STATUS %h", status));
    end
    for (int f = 1; f < 3; f++) begin
      same = 1'b1;
      for (int unsigned i = 0; i < intervals(); i++) begin
        same &= sigs[f][i] === sigs[0][i];
      end
      report($sformatf("L%0d_masked_x_equals_%b", length, fills[f]), same, $sformatf(
             "golden 0 %h with X, %h with %b", sigs[0][0], sigs[f][0], fills[f]));
    end

    // Chain 137 left open, so the signature must follow it
    write_mask_set(2, leaky);
    write_mask_set(5, leaky);
    for (int f = 0; f < 3; f++) begin
      ring_setup(length, x_chains, fills[f]);
      dump_run(last_sig, status, stale);
      open_last[f] = last_sig;
    end
    $display("xtb: L %0d chain 137 open, LAST_SIG %h with X, %h with 0, %h with 1", length,
             open_last[0], open_last[1], open_last[2]);
    report($sformatf("L%0d_open_x_seen", length), open_last[0] !== open_last[1], $sformatf(
           "LAST_SIG %h with X, %h with 0", open_last[0], open_last[1]));
    report($sformatf("L%0d_open_chain_counts", length),
           open_last[1] !== open_last[2] && open_last[1] === last[1], $sformatf(
           "LAST_SIG %h with 0, %h with 1, %h masked", open_last[1], open_last[2], last[1]));
    report($sformatf("L%0d_masked_sig_nonzero", length), last[1] !== '0, "LAST_SIG is 0");
  endtask

  // Every chain masked and driving X, 0 or 1 at every edge
  task automatic all_masked_case(input int unsigned length, input int unsigned patterns,
                                 input int unsigned interval);
    logic [63:0] last_sig;
    logic [63:0] value;
    logic [31:0] status;
    logic fills[3];
    string name;
    int unsigned stale;
    bit known;
    bit zero;
    bit same;

    // Two ranges, both blocking all 400 chains
    chain_len = length;
    pattern_count = patterns;
    interval_len = interval;
    seed_count = 1;
    reseed_start = 0;
    seeds[0] = 64'hFEDC_BA98_7654_3210 ^ 64'(length);
    mask_ranges = 2;
    dump_mode = 1'b1;
    clear_descriptors();
    range_first[1] = patterns / 2;
    range_set[0]   = 3;
    range_set[1]   = 9;
    program_config();
    write_mask_set(3, '1);
    write_mask_set(9, '1);
    write_descriptors();
    $display("xtb: L %0d P %0d I %0d, all 400 chains masked and forced", length, patterns,
             interval);

    // Dump with the chains at X, 0 and 1
    fills = '{1'bx, 1'b0, 1'b1};
    for (int f = 0; f < 3; f++) begin
      ring_setup(length, '1, fills[f]);
      dump_run(last_sig, status, stale);
      last[f] = last_sig;
      for (int unsigned i = 0; i < intervals(); i++) begin
        sigs[f][i] = dumped[i];
      end
      name  = $sformatf("L%0d_all_masked_%b", length, fills[f]);
      known = !$isunknown(last[f]);
      zero  = last[f] === '0;
      for (int unsigned i = 0; i < intervals(); i++) begin
        known &= !$isunknown(sigs[f][i]);
        zero &= sigs[f][i] === '0;
      end
      report({name, "_known"}, known, $sformatf("LAST_SIG %h, golden 0 %h", last[f], sigs[f][0]));
      report({name, "_zero"}, zero, $sformatf("LAST_SIG %h, golden 0 %h", last[f], sigs[f][0]));
      report({name, "_written"}, stale == 0 && last[f] === sigs[f][intervals()-1], $sformatf(
             "%0d entries not written, LAST_SIG %h", stale, last[f]));
      report({name, "_status"}, status[StDone] === 1'b1 && status[StPass] === 1'b1, $sformatf(
             "STATUS %h", status));
    end
    for (int f = 1; f < 3; f++) begin
      same = 1'b1;
      for (int unsigned i = 0; i < intervals(); i++) begin
        same &= sigs[f][i] === sigs[0][i];
      end
      report($sformatf("L%0d_all_masked_x_equals_%b", length, fills[f]), same, $sformatf(
             "golden 0 %h with X, %h with %b", sigs[0][0], sigs[f][0], fills[f]));
    end

    // Compare against zero goldens with the chains at X
    dump_mode = 1'b0;
    program_config();
    for (int unsigned i = 0; i < intervals(); i++) begin
      apb_write64(WinGoldenBase + 12'(8 * i), 64'h0);
    end
    ring_setup(length, '1, 1'bx);
    run_block(status);
    apb_read64(RegLastSigLo, last_sig);
    report($sformatf("L%0d_all_masked_x_compare", length),
           status[StDone] === 1'b1 && status[StPass] === 1'b1 && status[StFail] === 1'b0 &&
           last_sig === '0,
           $sformatf("STATUS %h, LAST_SIG %h", status, last_sig));
    apb_read64(WinGoldenBase, value);
    report($sformatf("L%0d_all_masked_golden_kept", length), value === '0, $sformatf(
           "golden 0 %h after a compare run", value));
  endtask

  // Sample circuit run for the fault verdicts and the top-off seeds
  task automatic sample_case();
    string golden_path;
    string sig_path;
    string seed_path;
    logic [63:0] golden[MaxIntervals];
    logic [63:0] last_sig;
    logic [63:0] seed;
    logic [31:0] status;
    chain_vec_t masked;
    int unsigned stale;
    int fd;

    use_sample = 1'b1;
    chain_len = SampleLen;
    interval_len = 1;
    mask_ranges = 1;
    clear_descriptors();
    if (!$value$plusargs("seed0=%h", seed)) begin
      seed = 64'hace1246895bd1357;
    end
    seeds[0] = seed;
    if (!$value$plusargs("patterns=%d", pattern_count)) begin
      pattern_count = 8;
    end

    // Top-off seeds, one pattern each from pattern 1 on
    seed_count   = 1;
    reseed_start = 0;
    if ($value$plusargs("seeds=%s", seed_path)) begin
      fd = $fopen(seed_path, "r");
      if (fd == 0) begin
        report("sample", 1'b0, {"cannot open ", seed_path});
        return;
      end
      while (seed_count < TableSeeds && $fscanf(
          fd, "%h", seed
      ) == 1) begin
        seeds[seed_count] = seed;
        seed_count++;
      end
      $fclose(fd);
      reseed_start = 1;
    end
    if (!$value$plusargs("interval=%d", interval_len)) begin
      interval_len = (pattern_count + MaxIntervals - 1) / MaxIntervals;
    end

    masked = '0;
    void'($value$plusargs("masked=%h", masked));
    dump_mode = !$value$plusargs("golden=%s", golden_path);
    program_config();
    write_mask_set(0, masked);
    write_descriptors();
    $display("xtb: sample circuit, P %0d I %0d N %0d, %s", pattern_count, interval_len, seed_count,
             dump_mode ? "dump" : "compare");

    // Dump the signatures to a file
    if (dump_mode) begin
      dump_run(last_sig, status, stale);
      report("sample_dump", stale == 0 && status[StPass] === 1'b1 && !$isunknown(last_sig),
             $sformatf("STATUS %h, %0d entries not written", status, stale));
      if ($value$plusargs("sig_out=%s", sig_path)) begin
        fd = $fopen(sig_path, "w");
        for (int unsigned i = 0; i < intervals(); i++) begin
          $fdisplay(fd, "%h", dumped[i]);
        end
        $fclose(fd);
      end
      return;
    end

    // Compare against the given goldens and report the verdict
    $readmemh(golden_path, golden, 0, intervals() - 1);
    for (int unsigned i = 0; i < intervals(); i++) begin
      apb_write64(WinGoldenBase + 12'(8 * i), golden[i]);
    end
    run_block(status);
    if (status[StDone] !== 1'b1 || $isunknown(status[StFail:StPass])) begin
      report("sample_verdict", 1'b0, $sformatf("STATUS %h", status));
    end else begin
      $display("xtb: verdict %s, STATUS %h", status[StPass] ? "PASS" : "FAIL", status);
      report("sample_verdict", 1'b1, "");
    end
  endtask

  string test = "xmask";

  initial begin
    void'($value$plusargs("test=%s", test));

    reset_from_x();
    repeat (4) @(posedge clk);

    if (test == "xmask") begin
      x_mask_case(8, 12, 4);
      x_mask_case(1, 24, 8);
      all_masked_case(8, 12, 4);
      all_masked_case(3, 40, 1);
    end else if (test == "sample") begin
      sample_case();
    end else begin
      report("test", 1'b0, {"unknown test ", test});
    end

    report("apb", apb_errors == 0, $sformatf("%0d APB errors", apb_errors));
    $display("xtb: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
