// kl_mbist_bira unit testbench

// The model and the checks work in integers and cut them to the field widths
// of the records, so width and unused-bit warnings are off in this file.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */

module tb_kl_mbist_bira;
  import kl_mbist_pkg::*;

  localparam int unsigned NumOrders = 6;
  localparam int unsigned NumDecisions = 4;
  localparam int unsigned MaxCount = 65535;
  localparam int unsigned MaxGridWords = 64;
  localparam int unsigned MaxGridCols = 256;
  localparam int unsigned MaxErrorPrints = 30;
  localparam int unsigned StreamsPerConfig = 160;

  logic                     clk;
  logic                     rst_n;
  logic                     run_start;
  logic              [15:0] fail_index;
  logic                     early_stop_en;
  logic                     pass_start;
  logic                     pass_repaired;
  kl_mbist_geom_t           geom;
  kl_mbist_fail_t           record;
  logic                     stop;
  logic                     valid;
  kl_mbist_verdict_e        verdict;
  kl_mbist_repair_t         solution;
  logic              [ 1:0] rows_used;
  logic              [ 1:0] ios_used;
  logic                     pass_fail;
  logic              [15:0] fail_count;
  logic                     capture_valid;
  kl_mbist_fail_t           capture;

  kl_mbist_bira dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .run_start_i    (run_start),
      .fail_index_i   (fail_index),
      .early_stop_en_i(early_stop_en),
      .pass_start_i   (pass_start),
      .pass_repaired_i(pass_repaired),
      .geom_i         (geom),
      .record_i       (record),
      .stop_o         (stop),
      .valid_o        (valid),
      .verdict_o      (verdict),
      .solution_o     (solution),
      .rows_used_o    (rows_used),
      .ios_used_o     (ios_used),
      .pass_fail_o    (pass_fail),
      .fail_count_o   (fail_count),
      .capture_valid_o(capture_valid),
      .capture_o      (capture)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int cycle;
  int errors;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string msg);
    errors++;
    if (errors <= MaxErrorPrints) $display("[%0d] ERROR: %s", cycle, msg);
    else if (errors == MaxErrorPrints + 1) $display("[%0d] further errors not printed", cycle);
  endtask

  // The pure helpers are kept out of line, because inlining them at every
  // call makes the build many times larger.

  // Random numbers
  // A bench-local xorshift keeps every stream the same on any simulator.
  int unsigned rng_state;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned rand_below(input int unsigned limit);
    return (limit == 0) ? 0 : rand32() % limit;
  endfunction

  function automatic int unsigned rand_range(input int unsigned low, input int unsigned high);
    return low + rand_below(high - low + 1);
  endfunction

  function automatic bit chance(input int unsigned percent);
    return rand_below(100) < percent;
  endfunction

  function automatic bit in_list(input int unsigned value, input int unsigned list[$]);
    /* verilator no_inline_task */
    foreach (list[i]) if (list[i] == value) return 1'b1;
    return 1'b0;
  endfunction

  // Reference analysis
  // Written from the decision rules of the specification: six orders of two
  // row and two column decisions, each applied to the records in order.
  bit          ref_alive    [NumOrders];
  int unsigned ref_rows     [NumOrders] [$];
  int unsigned ref_cols     [NumOrders] [$];
  int          ref_decisions[NumOrders];

  function automatic string order_name(input int index);
    /* verilator no_inline_task */
    case (index)
      0: return "RRCC";
      1: return "RCRC";
      2: return "RCCR";
      3: return "CRRC";
      4: return "CRCR";
      default: return "CCRR";
    endcase
  endfunction

  function automatic void ref_clear();
    for (int i = 0; i < NumOrders; i++) begin
      ref_alive[i] = 1'b1;
      ref_rows[i].delete();
      ref_cols[i].delete();
      ref_decisions[i] = 0;
    end
  endfunction

  function automatic bit ref_covers(input int index, input kl_mbist_fail_t rec);
    if (in_list(int'(rec.addr), ref_rows[index])) return 1'b1;
    if (rec.count == 3) return 1'b0;
    return in_list(int'(rec.col0), ref_cols[index]) && in_list(int'(rec.col1), ref_cols[index]);
  endfunction

  function automatic void ref_feed(input kl_mbist_fail_t rec, input int spare_rows,
                                   input int spare_ios);
    string       order;
    byte         decision;
    int unsigned wanted   [$];
    for (int i = 0; i < NumOrders; i++) begin
      if (!ref_alive[i] || ref_covers(i, rec)) continue;
      if (ref_decisions[i] == NumDecisions) begin
        ref_alive[i] = 1'b0;
        continue;
      end
      order = order_name(i);
      decision = order.getc(ref_decisions[i]);
      ref_decisions[i]++;
      if (decision == "R") begin
        if (ref_rows[i].size() < spare_rows) ref_rows[i].push_back(int'(rec.addr));
        else ref_alive[i] = 1'b0;
      end else if (rec.count == 3) begin
        ref_alive[i] = 1'b0;
      end else begin
        wanted = ref_cols[i];
        if (!in_list(int'(rec.col0), wanted)) wanted.push_back(int'(rec.col0));
        if (!in_list(int'(rec.col1), wanted)) wanted.push_back(int'(rec.col1));
        if (wanted.size() <= spare_ios) ref_cols[i] = wanted;
        else ref_alive[i] = 1'b0;
      end
    end
  endfunction

  function automatic bit ref_any_alive();
    foreach (ref_alive[i]) if (ref_alive[i]) return 1'b1;
    return 1'b0;
  endfunction

  // Verdict, spares and solution at the pass end
  function automatic void ref_result(
      input bit raw, input bit had_fail, input int spare_ios, input int unsigned last_col,
      output kl_mbist_verdict_e result_verdict, output kl_mbist_repair_t result_solution,
      output int result_rows, output int result_ios);
    int          best;
    int unsigned cols [$];
    result_solution = '0;
    result_rows = 0;
    result_ios = 0;
    if (!raw) begin
      result_verdict = VerdictNone;
      return;
    end
    if (!had_fail) begin
      result_verdict = VerdictNoFail;
      return;
    end
    best = -1;
    for (int i = 0; i < NumOrders; i++) begin
      if (!ref_alive[i]) continue;
      if (best < 0 || ref_rows[i].size() + ref_cols[i].size() <
          ref_rows[best].size() + ref_cols[best].size()) begin
        best = i;
      end
    end
    if (best < 0) begin
      result_verdict = VerdictUnrepairable;
      return;
    end
    result_verdict = VerdictRepairable;
    result_rows = ref_rows[best].size();
    result_ios = ref_cols[best].size();
    for (int k = 0; k < ref_rows[best].size(); k++) begin
      result_solution.rows[k].valid = 1'b1;
      result_solution.rows[k].addr  = AddrWidth'(ref_rows[best][k]);
    end
    cols = ref_cols[best];
    for (int c = int'(last_col); c >= 0 && cols.size() < spare_ios; c--) begin
      if (!in_list(c, cols)) cols.push_back(c);
    end
    cols.sort();
    foreach (cols[k]) result_solution.cols[k] = ColWidth'(cols[k]);
  endfunction

  // Exhaustive repair search
  // A column without a fail covers nothing, so the candidate columns are the
  // failing ones; every set of at most R rows and at most C columns is tried.
  function automatic bit exhaustive_repairable(input kl_mbist_fail_t recs[$], input int spare_rows,
                                               input int spare_ios);
    /* verilator no_inline_task */
    int unsigned addrs       [$];
    int unsigned cols        [$];
    int          rec_addr    [$];
    int          rec_col0    [$];
    int          rec_col1    [$];
    bit          rec_wide    [$];
    bit          seen        [bit [AddrWidth+2*ColWidth+1:0]];
    bit          all_covered;
    int          row_count;
    int          col_count;
    int          index;
    foreach (recs[i]) begin
      if (seen.exists({recs[i].addr, recs[i].count, recs[i].col0, recs[i].col1})) continue;
      seen[{recs[i].addr, recs[i].count, recs[i].col0, recs[i].col1}] = 1'b1;
      if (!in_list(int'(recs[i].addr), addrs)) addrs.push_back(int'(recs[i].addr));
      if (!in_list(int'(recs[i].col0), cols)) cols.push_back(int'(recs[i].col0));
      if (!in_list(int'(recs[i].col1), cols)) cols.push_back(int'(recs[i].col1));
      index = 0;
      while (addrs[index] != recs[i].addr) index++;
      rec_addr.push_back(index);
      index = 0;
      while (cols[index] != recs[i].col0) index++;
      rec_col0.push_back(index);
      index = 0;
      while (cols[index] != recs[i].col1) index++;
      rec_col1.push_back(index);
      rec_wide.push_back(recs[i].count == 3);
    end
    for (int r0 = -1; r0 < addrs.size(); r0++) begin
      for (int r1 = -1; r1 < addrs.size(); r1++) begin
        if (r1 >= 0 && (r0 < 0 || r1 <= r0)) continue;
        row_count = (r0 >= 0) + (r1 >= 0);
        if (row_count > spare_rows) continue;
        for (int c0 = -1; c0 < cols.size(); c0++) begin
          for (int c1 = -1; c1 < cols.size(); c1++) begin
            if (c1 >= 0 && (c0 < 0 || c1 <= c0)) continue;
            col_count = (c0 >= 0) + (c1 >= 0);
            if (col_count > spare_ios) continue;
            all_covered = 1'b1;
            foreach (rec_addr[k]) begin
              if (rec_addr[k] == r0 || rec_addr[k] == r1) continue;
              if (!rec_wide[k] && (rec_col0[k] == c0 || rec_col0[k] == c1) &&
                  (rec_col1[k] == c0 || rec_col1[k] == c1)) begin
                continue;
              end
              all_covered = 1'b0;
              break;
            end
            if (all_covered) return 1'b1;
          end
        end
      end
    end
    return 1'b0;
  endfunction

  // Check that a solution is well formed and covers every record
  function automatic string solution_problem(input kl_mbist_repair_t sol,
                                             input kl_mbist_fail_t recs[$], input int spare_rows,
                                             input int spare_ios, input int unsigned last_col);
    /* verilator no_inline_task */
    int unsigned rows[$];
    int unsigned cols[$];
    for (int k = 0; k < MaxSpareRows; k++) begin
      if (sol.rows[k].valid) rows.push_back(int'(sol.rows[k].addr));
      else if (sol.rows[k] != '0) return $sformatf("row %0d invalid but not zero", k);
      if (k > 0 && sol.rows[k].valid && !sol.rows[k-1].valid) return "row 1 without row 0";
    end
    if (rows.size() > spare_rows)
      return $sformatf("%0d rows with R = %0d", rows.size(), spare_rows);
    for (int k = 0; k < MaxSpareIos; k++) begin
      if (k < spare_ios) begin
        if (sol.cols[k] > last_col) return $sformatf("column %0d beyond the last", sol.cols[k]);
        if (k > 0 && sol.cols[k] <= sol.cols[k-1]) return "columns not ascending";
        cols.push_back(int'(sol.cols[k]));
      end else if (sol.cols[k] != '0) begin
        return $sformatf("column entry %0d set with C = %0d", k, spare_ios);
      end
    end
    foreach (recs[i]) begin
      if (in_list(int'(recs[i].addr), rows)) continue;
      if (recs[i].count != 3 && in_list(
              int'(recs[i].col0), cols
          ) && in_list(
              int'(recs[i].col1), cols
          )) begin
        continue;
      end
      return $sformatf(
          "record at 0x%04h columns %0d,%0d count %0d not covered",
          recs[i].addr,
          recs[i].col0,
          recs[i].col1,
          recs[i].count
      );
    end
    return "";
  endfunction

  // Cycle model
  // The expected outputs of the current cycle, advanced at every edge from
  // the inputs of the cycle.
  bit                exp_valid;
  kl_mbist_verdict_e exp_verdict;
  kl_mbist_repair_t  exp_solution;
  int                exp_rows_used;
  int                exp_ios_used;
  bit                exp_pass_fail;
  int unsigned       exp_count;
  bit                exp_capture_valid;
  kl_mbist_fail_t    exp_capture;
  bit                model_raw;
  int                model_rows;
  int                model_ios;
  int unsigned       model_last_col;
  bit                model_had_fail;
  int                model_kill_index;
  int                model_fed;
  int                valid_cycles;

  // Outputs taken at valid_o
  kl_mbist_verdict_e got_verdict;
  kl_mbist_repair_t  got_solution;
  int                got_rows_used;
  int                got_ios_used;
  bit                got_pass_fail;

  function automatic bit model_stop();
    return early_stop_en && model_raw && !ref_any_alive();
  endfunction

  function automatic void model_reset();
    exp_valid = 1'b0;
    exp_verdict = VerdictNone;
    exp_solution = '0;
    exp_rows_used = 0;
    exp_ios_used = 0;
    exp_pass_fail = 1'b0;
    exp_count = 0;
    exp_capture_valid = 1'b0;
    exp_capture = '0;
    model_raw = 1'b1;
    model_rows = 0;
    model_ios = 0;
    model_last_col = 0;
    model_had_fail = 1'b0;
    model_kill_index = -1;
    model_fed = 0;
    ref_clear();
  endfunction

  function automatic void model_edge();
    bit                stopped;
    bit                counted;
    kl_mbist_verdict_e next_verdict;
    kl_mbist_repair_t  next_solution;
    int                next_rows;
    int                next_ios;

    stopped = model_stop();
    counted = record.valid && !stopped;

    // Fail count and capture
    if (run_start) begin
      exp_count = 0;
      exp_capture_valid = 1'b0;
      exp_capture = '0;
    end else if (counted && exp_count < MaxCount) begin
      exp_count++;
      if (exp_count == fail_index) begin
        exp_capture_valid = 1'b1;
        exp_capture = record;
      end
    end

    // Results at the marker, from the state before this edge
    exp_valid = record.last && !pass_start;
    if (pass_start) begin
      exp_verdict   = VerdictNone;
      exp_solution  = '0;
      exp_rows_used = 0;
      exp_ios_used  = 0;
      exp_pass_fail = 1'b0;
    end else if (record.last) begin
      ref_result(model_raw, model_had_fail, model_ios, model_last_col, next_verdict, next_solution,
                 next_rows, next_ios);
      exp_verdict   = next_verdict;
      exp_solution  = next_solution;
      exp_rows_used = next_rows;
      exp_ios_used  = next_ios;
      exp_pass_fail = model_had_fail;
    end

    // Pass state
    if (pass_start) begin
      ref_clear();
      model_raw = !pass_repaired;
      model_rows = int'(geom.spare_rows);
      model_ios = int'(geom.spare_ios);
      model_last_col = int'(geom.last_col);
      model_had_fail = 1'b0;
      model_kill_index = -1;
      model_fed = 0;
    end else if (record.valid) begin
      model_had_fail = 1'b1;
      if (model_raw) begin
        ref_feed(record, model_rows, model_ios);
        if (model_kill_index < 0 && !ref_any_alive()) model_kill_index = model_fed;
        model_fed++;
      end
    end
  endfunction

  // Compare the outputs of the current cycle
  task automatic check_outputs();
    if (stop !== model_stop()) fail($sformatf("stop_o is %0b, expected %0b", stop, model_stop()));
    if (valid !== exp_valid) fail($sformatf("valid_o is %0b, expected %0b", valid, exp_valid));
    if (verdict !== exp_verdict) begin
      fail($sformatf("verdict_o is %0d, expected %0d", verdict, exp_verdict));
    end
    if (solution !== exp_solution) begin
      fail($sformatf("solution_o is %h, expected %h", solution, exp_solution));
    end
    if (rows_used !== 2'(exp_rows_used) || ios_used !== 2'(exp_ios_used)) begin
      fail($sformatf(
           "spares used %0d rows %0d IOs, expected %0d and %0d",
           rows_used,
           ios_used,
           exp_rows_used,
           exp_ios_used
           ));
    end
    if (pass_fail !== exp_pass_fail) begin
      fail($sformatf("pass_fail_o is %0b, expected %0b", pass_fail, exp_pass_fail));
    end
    if (fail_count !== 16'(exp_count)) begin
      fail($sformatf("fail_count_o is %0d, expected %0d", fail_count, exp_count));
    end
    if (capture_valid !== exp_capture_valid || capture !== exp_capture) begin
      fail($sformatf(
           "capture %0b %h, expected %0b %h", capture_valid, capture, exp_capture_valid, exp_capture
           ));
    end
    if (valid) begin
      valid_cycles++;
      got_verdict   = verdict;
      got_solution  = solution;
      got_rows_used = int'(rows_used);
      got_ios_used  = int'(ios_used);
      got_pass_fail = pass_fail;
    end
  endtask

  // Check every cycle at the falling edge, then advance the model
  always @(negedge clk) begin
    if (rst_n) begin
      check_outputs();
      model_edge();
    end
  end

  // Drive one cycle, with the inputs set just after the edge
  task automatic drive_cycle(input kl_mbist_fail_t rec, input bit start_of_run = 1'b0,
                             input bit start_of_pass = 1'b0);
    record = rec;
    run_start = start_of_run;
    pass_start = start_of_pass;
    @(posedge clk);
    #1;
  endtask

  task automatic idle(input int count = 1);
    repeat (count) drive_cycle('0);
  endtask

  // Start a run: run_start is high in the cycle before the edge S
  task automatic start_run(input int unsigned index, input bit stop_en);
    fail_index = 16'(index);
    early_stop_en = stop_en;
    drive_cycle('0, 1'b1);
  endtask

  function automatic kl_mbist_geom_t make_geom(input int spare_rows, input int spare_ios,
                                               input int unsigned last_col);
    kl_mbist_geom_t result;
    result.last_addr  = '1;
    result.last_col   = ColWidth'(last_col);
    result.spare_rows = SpareWidth'(spare_rows);
    result.spare_ios  = SpareWidth'(spare_ios);
    return result;
  endfunction

  function automatic kl_mbist_fail_t make_record(input int unsigned addr, input int count,
                                                 input int unsigned col0, input int unsigned col1);
    kl_mbist_fail_t result;
    result = '0;
    result.valid = 1'b1;
    result.addr = AddrWidth'(addr);
    result.count = 2'(count);
    result.col0 = ColWidth'(col0);
    result.col1 = ColWidth'(col1);
    return result;
  endfunction

  // Pass with its timing: pass_start in cycle s, the records from cycle
  // s + 1 + lead, the marker after the last record, valid_o one cycle later
  int pass_lead;
  int pass_gap_percent;
  int pass_tail;
  int marker_cycle;
  int valid_cycle;

  task automatic run_pass(input kl_mbist_fail_t recs[$], input bit repaired,
                          input kl_mbist_geom_t pass_geom, input int mem = 0);
    kl_mbist_fail_t marker;
    int             valid_before;
    string          problem;
    bit             exhaustive;

    geom = pass_geom;
    pass_repaired = repaired;
    drive_cycle('0, 1'b0, 1'b1);
    idle(pass_lead);
    foreach (recs[i]) begin
      recs[i].mem = MemIdxWidth'(mem);
      recs[i].repaired = repaired;
      drive_cycle(recs[i]);
      if (pass_gap_percent != 0 && chance(pass_gap_percent)) idle(rand_range(1, 3));
    end
    idle(pass_tail);
    marker = '0;
    marker.last = 1'b1;
    marker.mem = MemIdxWidth'(mem);
    marker.repaired = repaired;
    valid_before = valid_cycles;
    marker_cycle = cycle;
    drive_cycle(marker);
    valid_cycle = cycle;
    drive_cycle('0);
    if (valid_cycles != valid_before + 1) begin
      fail($sformatf("%0d valid_o cycles after the marker", valid_cycles - valid_before));
      return;
    end

    // Check the verdict against the exhaustive search
    if (repaired || recs.size() == 0) return;
    exhaustive = exhaustive_repairable(recs, int'(pass_geom.spare_rows), int'(pass_geom.spare_ios));
    if (exhaustive != (got_verdict == VerdictRepairable)) begin
      fail($sformatf(
           "verdict %0d but the exhaustive search %s a repair (R %0d, C %0d, %0d records)",
           got_verdict,
           exhaustive ? "finds" : "finds no",
           pass_geom.spare_rows,
           pass_geom.spare_ios,
           recs.size()
           ));
    end
    if (got_verdict == VerdictRepairable) begin
      problem = solution_problem(
          got_solution,
          recs,
          int'(pass_geom.spare_rows),
          int'(pass_geom.spare_ios),
          int'(pass_geom.last_col)
      );
      if (problem != "") fail({"solution: ", problem});
    end
  endtask

  task automatic set_timing(input int lead, input int gap_percent, input int tail);
    pass_lead = lead;
    pass_gap_percent = gap_percent;
    pass_tail = tail;
  endtask

  // Fail streams
  // A grid of failing cells per read polarity, read back in March C- order.
  logic [MaxGridCols-1:0] grid[2][MaxGridWords];

  function automatic int unsigned pick_col(input int unsigned columns, input int spare_ios);
    int unsigned choice;
    choice = rand_below(100);
    if (choice < 25 && spare_ios > 0) return columns - 1 - rand_below(spare_ios);
    if (choice < 35) return 0;
    if (choice < 45) return columns - 1;
    return rand_below(columns);
  endfunction

  function automatic void set_cell(input int unsigned addr, input int unsigned col,
                                   input int unsigned polarity);
    if (polarity != 1) grid[0][addr][col] = 1'b1;
    if (polarity != 0) grid[1][addr][col] = 1'b1;
  endfunction

  function automatic void gen_stream(input int spare_ios, input int unsigned last_col,
                                     output kl_mbist_fail_t recs[$]);
    int unsigned    columns;
    int unsigned    words;
    int unsigned    base;
    int unsigned    faults;
    int unsigned    addr;
    int unsigned    col;
    int unsigned    polarity;
    int unsigned    low;
    int unsigned    high;
    int unsigned    reads;
    int unsigned    found;
    kl_mbist_fail_t rec;
    kl_mbist_bg_e   background;

    columns = last_col + 1;
    words = 4 << rand_below(5);
    base = chance(30) ? rand_below(65536 - words + 1) : 0;
    background = kl_mbist_bg_e'(rand_below(4));
    for (int a = 0; a < MaxGridWords; a++) begin
      grid[0][a] = '0;
      grid[1][a] = '0;
    end

    // Place the faults
    faults = rand_below(100) < 10 ? 0 : rand_range(1, 4);
    repeat (faults) begin
      addr = rand_below(words);
      polarity = rand_below(3);
      case (rand_below(
          9
      ))
        0, 1: set_cell(addr, pick_col(columns, spare_ios), polarity);
        2: for (int c = 0; c < columns; c++) set_cell(addr, c, polarity);
        3: repeat (rand_range(3, 6)) set_cell(addr, rand_below(columns), polarity);
        4: begin
          col  = pick_col(columns, spare_ios);
          low  = chance(50) ? 0 : rand_below(words);
          high = chance(50) ? words - 1 : rand_range(low, words - 1);
          for (int a = low; a <= high; a++) set_cell(a, col, polarity);
        end
        5: begin
          set_cell(addr, pick_col(columns, spare_ios), polarity);
          set_cell(addr, pick_col(columns, spare_ios), polarity);
        end
        6: begin
          col = columns - 1 - rand_below(spare_ios > 0 ? spare_ios : 1);
          for (int a = 0; a < words; a++) if (chance(60)) set_cell(a, col, polarity);
        end
        7: begin
          col = rand_below(columns - 1);
          set_cell(addr, col, polarity);
          set_cell(addr, col + 1, polarity);
        end
        default: repeat (rand_range(1, 3)) set_cell(rand_below(words), rand_below(columns), 2);
      endcase
    end

    // Read the grid back: r0 up, r1 up, r0 down, r1 down, r0 up
    recs.delete();
    reads = rand_range(1, 5);
    for (int element = 1; element <= reads; element++) begin
      for (int step = 0; step < words; step++) begin
        addr = (element == 3 || element == 4) ? words - 1 - step : step;
        if (grid[element%2==0][addr] == '0) continue;
        rec = '0;
        rec.valid = 1'b1;
        rec.addr = AddrWidth'(base + addr);
        rec.tag.bg = background;
        rec.tag.element = ElemIdxWidth'(element);
        found = 0;
        for (int c = 0; c < columns && found < 3; c++) begin
          if (!grid[element%2==0][addr][c]) continue;
          if (found == 0) rec.col0 = ColWidth'(c);
          rec.col1 = ColWidth'(c);
          found++;
        end
        rec.count = 2'(found);
        recs.push_back(rec);
      end
    end
  endfunction

  // Cases
  int    case_errors;
  int    cases_passed;
  int    cases_failed;
  string case_name;

  task automatic close_case();
    if (case_name == "") return;
    if (errors == case_errors) begin
      cases_passed++;
      $display("tb_kl_mbist_bira: PASS %s", case_name);
    end else begin
      cases_failed++;
      $display("tb_kl_mbist_bira: FAIL %s (%0d errors)", case_name, errors - case_errors);
    end
  endtask

  task automatic open_case(input string name);
    close_case();
    case_name   = name;
    case_errors = errors;
    $display("tb_kl_mbist_bira: %s", name);
  endtask

  task automatic expect_int(input string name, input int actual, input int expected);
    if (actual != expected) fail($sformatf("%s is %0d, expected %0d", name, actual, expected));
  endtask

  // Random streams of one geometry
  task automatic random_config(input int spare_rows, input int spare_ios,
                               input int unsigned last_col, input int unsigned seed);
    kl_mbist_fail_t recs    [$];
    int             tally   [4];
    int             records;
    rng_state = seed;
    records = 0;
    tally = '{default: 0};
    for (int n = 0; n < StreamsPerConfig; n++) begin
      if (n % 40 == 0) start_run(rand_below(60), 1'b0);
      gen_stream(spare_ios, last_col, recs);
      set_timing(rand_below(4), chance(50) ? 20 : 0, rand_below(3));
      run_pass(recs, 1'b0, make_geom(spare_rows, spare_ios, last_col), rand_below(3));
      tally[got_verdict]++;
      records += recs.size();
    end
    $display(
        "  R %0d C %0d last_col %0d: %0d streams, %0d records, %0d no fail, %0d repairable, %0d unrepairable",
        spare_rows, spare_ios, last_col, StreamsPerConfig, records, tally[VerdictNoFail],
        tally[VerdictRepairable], tally[VerdictUnrepairable]);
  endtask

  initial begin
    kl_mbist_fail_t recs     [$];
    kl_mbist_fail_t extra    [$];
    int unsigned    last_cols[3];

    last_cols = '{33, 38, 255};
    errors = 0;
    cases_passed = 0;
    cases_failed = 0;
    case_name = "";
    cycle = 0;
    valid_cycles = 0;
    rng_state = 32'h1234_5678;
    rst_n = 1'b1;
    run_start = 1'b0;
    fail_index = 16'd1;
    early_stop_en = 1'b0;
    pass_start = 1'b0;
    pass_repaired = 1'b0;
    geom = make_geom(2, 2, 33);
    record = '0;
    model_reset();
    set_timing(3, 0, 0);

    // Reset on a quiet edge
    #1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(posedge clk);
    #1;

    open_case("reset values");
    idle(3);

    // Worked example: P = 34, C = 2
    open_case("worked example, P = 34");
    start_run(1, 1'b0);
    recs.delete();
    for (int a = 0; a < 8; a++) recs.push_back(make_record(a, 1, 5, 5));
    run_pass(recs, 1'b0, make_geom(2, 2, 33));
    expect_int("verdict", got_verdict, VerdictRepairable);
    expect_int("COL0", got_solution.cols[0], 5);
    expect_int("COL1", got_solution.cols[1], 33);
    expect_int("ios used", got_ios_used, 1);
    expect_int("rows used", got_rows_used, 0);
    recs.delete();
    for (int a = 0; a < 8; a++) recs.push_back(make_record(a, 1, 33, 33));
    run_pass(recs, 1'b0, make_geom(2, 2, 33));
    expect_int("COL0", got_solution.cols[0], 32);
    expect_int("COL1", got_solution.cols[1], 33);
    recs.delete();
    recs.push_back(make_record(17, 3, 0, 1));
    run_pass(recs, 1'b0, make_geom(2, 2, 33));
    expect_int("row 0 valid", got_solution.rows[0].valid, 1);
    expect_int("row 0", got_solution.rows[0].addr, 17);
    expect_int("COL0", got_solution.cols[0], 32);
    expect_int("COL1", got_solution.cols[1], 33);
    run_pass(recs, 1'b0, make_geom(1, 1, 33));
    expect_int("COL0", got_solution.cols[0], 33);
    expect_int("COL1", got_solution.cols[1], 0);

    // Decision orders and the choice
    open_case("decision orders");
    recs.delete();
    recs.push_back(make_record(3, 2, 4, 9));
    recs.push_back(make_record(7, 1, 12, 12));
    recs.push_back(make_record(9, 3, 0, 1));
    run_pass(recs, 1'b0, make_geom(2, 2, 38));
    expect_int("verdict", got_verdict, VerdictRepairable);
    expect_int("rows used", got_rows_used, 2);
    recs.delete();
    recs.push_back(make_record(3, 2, 4, 9));
    recs.push_back(make_record(5, 2, 4, 9));
    recs.push_back(make_record(6, 1, 20, 20));
    recs.push_back(make_record(8, 1, 21, 21));
    run_pass(recs, 1'b0, make_geom(2, 2, 38));
    expect_int("verdict", got_verdict, VerdictRepairable);
    expect_int("rows used", got_rows_used, 2);
    expect_int("ios used", got_ios_used, 2);
    recs.push_back(make_record(11, 1, 22, 22));
    run_pass(recs, 1'b0, make_geom(2, 2, 38));
    expect_int("verdict", got_verdict, VerdictUnrepairable);
    expect_int("rows used", got_rows_used, 0);
    recs.delete();
    recs.push_back(make_record(16'hFFFF, 1, 2, 2));
    recs.push_back(make_record(16'h7FFF, 1, 2, 2));
    recs.push_back(make_record(16'hFFFE, 1, 3, 3));
    run_pass(recs, 1'b0, make_geom(1, 2, 255));
    expect_int("verdict", got_verdict, VerdictRepairable);
    expect_int("rows used", got_rows_used, 1);
    expect_int("row 0", got_solution.rows[0].addr, 16'hFFFE);
    expect_int("COL0", got_solution.cols[0], 2);
    expect_int("COL1", got_solution.cols[1], 255);

    open_case("no fail");
    recs.delete();
    run_pass(recs, 1'b0, make_geom(2, 2, 33));
    expect_int("verdict", got_verdict, VerdictNoFail);
    expect_int("pass_fail", got_pass_fail, 0);
    run_pass(recs, 1'b0, make_geom(0, 0, 38));
    expect_int("verdict", got_verdict, VerdictNoFail);

    // Random streams over every geometry
    for (int rows = 0; rows <= 2; rows++) begin
      for (int ios = 0; ios <= 2; ios++) begin
        open_case($sformatf("random streams, R %0d C %0d", rows, ios));
        foreach (last_cols[k]) begin
          random_config(rows, ios, last_cols[k], 32'h9E37_79B9 ^ (rows * 97 + ios * 13 + k));
        end
      end
    end

    // Early stop with directed timing
    open_case("early stop timing");
    start_run(2, 1'b1);
    recs.delete();
    for (int a = 0; a < 12; a++) recs.push_back(make_record(a, 1, 7, 7));
    set_timing(3, 0, 0);
    run_pass(recs, 1'b0, make_geom(0, 0, 33));
    expect_int("verdict", got_verdict, VerdictUnrepairable);
    expect_int("fail count", fail_count, 1);
    expect_int("capture valid", capture_valid, 0);
    start_run(3, 1'b1);
    recs.delete();
    recs.push_back(make_record(1, 1, 7, 7));
    recs.push_back(make_record(2, 1, 7, 7));
    recs.push_back(make_record(3, 1, 8, 8));
    recs.push_back(make_record(4, 1, 9, 9));
    recs.push_back(make_record(5, 1, 10, 10));
    recs.push_back(make_record(6, 1, 11, 11));
    set_timing(3, 0, 0);
    run_pass(recs, 1'b0, make_geom(1, 1, 38));
    expect_int("kill record", model_kill_index, 3);
    expect_int("fail count", fail_count, 4);
    expect_int("capture valid", capture_valid, 1);
    expect_int("capture address", capture.addr, 3);
    expect_int("stop_o until the next pass_start", stop, 1);
    set_timing(3, 0, 0);
    recs.delete();
    recs.push_back(make_record(1, 1, 7, 7));
    run_pass(recs, 1'b0, make_geom(1, 1, 38));
    expect_int("verdict after a stopped pass", got_verdict, VerdictRepairable);

    // A dead analysis without early stop keeps counting
    open_case("no early stop");
    start_run(0, 1'b0);
    recs.delete();
    for (int a = 0; a < 20; a++) recs.push_back(make_record(a, 3, 0, 1));
    run_pass(recs, 1'b0, make_geom(2, 2, 255));
    expect_int("verdict", got_verdict, VerdictUnrepairable);
    expect_int("fail count", fail_count, 20);
    expect_int("capture valid", capture_valid, 0);

    // Early stop on random streams
    open_case("early stop on random streams");
    rng_state = 32'hC0FF_EE11;
    for (int n = 0; n < 600; n++) begin
      if (n % 50 == 0) start_run(rand_below(80), 1'b1);
      gen_stream(int'(n % 3), last_cols[(n/9)%3], recs);
      set_timing(rand_below(4), 20, rand_below(3));
      run_pass(recs, 1'b0, make_geom(int'((n / 3) % 3), int'(n % 3), last_cols[(n/9)%3]));
    end

    // Verify passes: pass_fail only
    open_case("verify passes");
    start_run(5, 1'b1);
    recs.delete();
    for (int a = 0; a < 9; a++) recs.push_back(make_record(a, 3, 0, 1));
    set_timing(3, 0, 0);
    run_pass(recs, 1'b1, make_geom(0, 0, 33), 2);
    expect_int("verdict", got_verdict, VerdictNone);
    expect_int("pass_fail", got_pass_fail, 1);
    expect_int("fail count", fail_count, 9);
    expect_int("capture repaired", capture.repaired, 1);
    expect_int("capture memory", capture.mem, 2);
    recs.delete();
    run_pass(recs, 1'b1, make_geom(2, 2, 33), 1);
    expect_int("verdict", got_verdict, VerdictNone);
    expect_int("pass_fail", got_pass_fail, 0);
    rng_state = 32'h5EED_0042;
    for (int n = 0; n < 200; n++) begin
      gen_stream(2, 255, recs);
      set_timing(rand_below(4), 20, rand_below(3));
      run_pass(recs, n % 2 == 1, make_geom(1, 2, 255), rand_below(3));
    end

    // Nth capture
    open_case("capture N = 0, 1 and large N");
    start_run(0, 1'b0);
    recs.delete();
    for (int a = 0; a < 30; a++) recs.push_back(make_record(a, 1, a % 9, a % 9));
    run_pass(recs, 1'b0, make_geom(2, 2, 38));
    expect_int("capture valid, N = 0", capture_valid, 0);
    start_run(1, 1'b0);
    run_pass(recs, 1'b0, make_geom(2, 2, 38));
    expect_int("capture valid, N = 1", capture_valid, 1);
    expect_int("capture address, N = 1", capture.addr, 0);
    start_run(2000, 1'b0);
    for (int n = 0; n < 70; n++) run_pass(recs, n % 2 == 1, make_geom(2, 2, 38));
    expect_int("capture valid, N = 2000", capture_valid, 1);
    expect_int("capture address, N = 2000", capture.addr, 1999 % 30);
    expect_int("capture mode, N = 2000", capture.repaired, (1999 / 30) % 2);
    start_run(2101, 1'b0);
    expect_int("capture cleared at the run start", capture_valid, 0);
    expect_int("count cleared at the run start", fail_count, 0);
    run_pass(recs, 1'b0, make_geom(2, 2, 38));
    expect_int("capture valid, N beyond the run", capture_valid, 0);

    // A record in the cycle of run_start belongs to no run
    open_case("run start meeting a record");
    fail_index = 16'd1;
    drive_cycle(make_record(4, 1, 2, 2), 1'b1);
    expect_int("fail count", fail_count, 0);
    expect_int("capture valid", capture_valid, 0);
    drive_cycle(make_record(5, 1, 2, 2));
    expect_int("fail count", fail_count, 1);
    expect_int("capture address", capture.addr, 5);

    // Saturation and capture at the last count
    open_case("count saturation");
    start_run(MaxCount, 1'b0);
    recs.delete();
    for (int n = 0; n < 70000; n++) recs.push_back(make_record(n % 3 == 0 ? 12 : 40, 1, 6, 6));
    set_timing(3, 0, 0);
    run_pass(recs, 1'b0, make_geom(2, 2, 38));
    expect_int("fail count", fail_count, MaxCount);
    expect_int("capture valid", capture_valid, 1);
    expect_int("capture address", capture.addr, (MaxCount - 1) % 3 == 0 ? 12 : 40);
    expect_int("verdict", got_verdict, VerdictRepairable);
    recs.delete();
    recs.push_back(make_record(1, 1, 2, 2));
    run_pass(recs, 1'b1, make_geom(2, 2, 38));
    expect_int("fail count held", fail_count, MaxCount);

    // valid_o timing with every spacing of markers and passes
    open_case("valid_o timing and hold");
    start_run(1, 1'b0);
    rng_state = 32'h7111_0001;
    for (int n = 0; n < 40; n++) begin
      gen_stream(2, 33, recs);
      set_timing(int'(n % 4), 30, int'(n % 5));
      run_pass(recs, 1'b0, make_geom(2, 2, 33));
      expect_int("valid_o delay", valid_cycle - marker_cycle, 1);
      idle(n % 3);
    end
    idle(2);
    extra.delete();
    set_timing(0, 0, 0);
    run_pass(extra, 1'b0, make_geom(2, 2, 33));
    expect_int("valid_o delay", valid_cycle - marker_cycle, 1);

    idle(5);
    close_case();
    $display("%0d passed, %0d failed", cases_passed, cases_failed);
    if (cases_failed != 0) $fatal(1, "tb_kl_mbist_bira: %0d errors", errors);
    $finish;
  end

  // Cycle watchdog
  localparam longint unsigned WatchdogCycles = 3_000_000;
  `include "kl_watchdog.svh"

endmodule

/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHEXPAND */
