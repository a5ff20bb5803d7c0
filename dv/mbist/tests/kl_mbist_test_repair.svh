// Memory BIST repair and fault tests

// Keep the tests in a class, as the shared steps are, because the simulator
// builds a module task again at every call site
class repair_tests extends mbist_steps;

  // Geometry, from the package table

  static function int words_in(input int m);
    return int'(RefGeometry[m].last_addr) + 1;
  endfunction

  static function int columns_in(input int m);
    return int'(RefGeometry[m].last_col) + 1;
  endfunction

  static function int spare_rows_in(input int m);
    return int'(RefGeometry[m].spare_rows);
  endfunction

  static function int spare_ios_in(input int m);
    return int'(RefGeometry[m].spare_ios);
  endfunction

  static function int data_bits_in(input int m);
    return columns_in(m) - spare_ios_in(m);
  endfunction

  // Fault helpers

  static function void clear_all_faults();
    for (int m = 0; m < RefNumMems; m++) clear_faults(m);
  endfunction

  static function void add_stuck(input int m, input int addr, input int col, input bit value);
    add_fault(m, fault_stuck_at(addr, col, value));
  endfunction

  // Stuck cells over columns first_col to last_col of one word, alternating
  // values when asked so that reads of either polarity fail
  static function void add_stuck_word(input int m, input int addr, input int first_col,
                                      input int last_col, input bit value,
                                      input bit alternate = 1'b0);
    for (int col = first_col; col <= last_col; col++) begin
      add_stuck(m, addr, col, alternate ? value ^ col[0] : value);
    end
  endfunction

  static function void add_stuck_column(input int m, input int col, input bit value);
    for (int addr = 0; addr < words_in(m); addr++) add_stuck(m, addr, col, value);
  endfunction

  // Repair values

  // Repair of the model's form; a row of -1 is invalid, and the columns of
  // spares that a memory lacks stay 0
  static function repair_t repair_value(input int m, input int row0 = -1, input int row1 = -1,
                                        input int col0 = 0, input int col1 = 0);
    repair_t repair;
    repair.row_valid[0] = row0 >= 0;
    repair.row_addr[0] = row0 >= 0 ? row0 : 0;
    repair.row_valid[1] = row1 >= 0;
    repair.row_addr[1] = row1 >= 0 ? row1 : 0;
    repair.col[0] = spare_ios_in(m) >= 1 ? col0 : 0;
    repair.col[1] = spare_ios_in(m) >= 2 ? col1 : 0;
    return repair;
  endfunction

  // The spare IOs removed, as after por_ni
  static function repair_t default_repair(input int m);
    int last = columns_in(m) - 1;
    return repair_value(m, -1, -1, spare_ios_in(m) == 2 ? last - 1 : last, last);
  endfunction

  static function string reg_repair_text(input kl_mbist_repair_t value);
    return repair_text(repair_from_reg(value));
  endfunction

  // Check the repair register of memory m through the REP registers
  static task expect_repair(input int m, input repair_t expected, input string label);
    kl_mbist_repair_t value;
    string seen;
    get_repair(m, value);
    seen = reg_repair_text(value);
    check(value == repair_to_reg(expected), $sformatf(
          "%s: memory %0d repair register %s, expected %s", label, m, seen, repair_text(expected)));
  endtask

  // Runs

  static function run_cfg_t repair_cfg(input logic [7:0] mem_select, input kl_mbist_prog_e prog,
                                       input logic [3:0] bg_mask, input bit repair = 1'b1,
                                       input bit verify = 1'b1, input bit early_stop = 1'b0);
    run_cfg_t cfg = make_cfg(mem_select, int'(prog), bg_mask);
    cfg.repair_en  = repair;
    cfg.verify_en  = verify;
    cfg.early_stop = early_stop;
    return cfg;
  endfunction

  static function string status_text(input kl_mbist_status_e status);
    case (status)
      StatusNotTested: return "not tested";
      StatusPassed: return "passed";
      StatusRepaired: return "repaired";
      StatusNotLoaded: return "repairable, not loaded";
      StatusUnrepairable: return "unrepairable";
      StatusFailedRepair: return "failed after repair";
      StatusAborted: return "aborted";
      default: return "illegal";
    endcase
  endfunction

  static function void report_prediction(input run_result_t result, input string label);
    for (int m = 0; m < RefNumMems; m++) begin
      mem_result_t mem = result.mems[m];
      string status = status_text(mem.status);
      string solution = repair_text(mem.repair_analysis.solution);
      if (!mem.selected) continue;
      note($sformatf(
           "%s: memory %0d %s, %0d raw and %0d verify records",
           label,
           m,
           status,
           mem.raw_records.size(),
           mem.verify_records.size()
           ));
      note($sformatf(
           "%s: memory %0d solution %s, %0d rows and %0d IOs used",
           label,
           m,
           solution,
           mem.repair_analysis.rows_used,
           mem.repair_analysis.ios_used
           ));
    end
  endfunction

  // Repair registers and release edge of a finished run against the model
  static task check_run_repairs(input run_result_t result, input string label);
    for (int m = 0; m < RefNumMems; m++) expect_repair(m, result.mems[m].repair, label);
    check(longint'(u_sys.ack_high_edge) + result.release_edge == longint'(req_fall_edge), $sformatf(
          "%s: mem_req_o fell at edge %0d, the model says E %0d + %0d",
          label,
          req_fall_edge,
          u_sys.ack_high_edge,
          result.release_edge
          ));
  endtask

  // Run a configuration on the present faults and compare every result with
  // the model
  static task model_run(input run_cfg_t cfg, input string label, output run_result_t result);
    bit ok;
    write_config(cfg);
    start_run();
    wait_done(run_bound(cfg), ok);
    check(ok, $sformatf("%s: run did not end", label));
    predict(result);
    report_prediction(result, label);
    check(!result.uncertain, $sformatf("%s: the model reads a spare row before writing it", label));
    check_results(result);
    check_run_repairs(result, label);
  endtask

  // Model outcome of memory m against the one worked out from the analysis rules
  static function void expect_model(
      input run_result_t result, input int m, input kl_mbist_status_e status,
      input kl_mbist_verdict_e verdict, input int rows_used, input int ios_used,
      input repair_t solution, input string label);
    analysis_t outcome = result.mems[m].repair_analysis;
    string where = $sformatf("%s: model gives memory %0d", label, m);
    string seen = status_text(result.mems[m].status);
    check(result.mems[m].status == status, $sformatf(
          "%s status %s, expected %s", where, seen, status_text(status)));
    check(outcome.verdict == verdict, $sformatf(
          "%s verdict %0d, expected %0d", where, outcome.verdict, verdict));
    check(outcome.rows_used == rows_used && outcome.ios_used == ios_used, $sformatf(
          "%s %0d rows %0d IOs, expected %0d and %0d",
          where,
          outcome.rows_used,
          outcome.ios_used,
          rows_used,
          ios_used
          ));
    if (verdict == VerdictRepairable) begin
      seen = repair_text(outcome.solution);
      check(repair_equal(outcome.solution, solution), $sformatf(
            "%s solution %s, expected %s", where, seen, repair_text(solution)));
    end
  endfunction

  static function void expect_repaired(input run_result_t result, input int m, input int rows_used,
                                       input int ios_used, input repair_t solution,
                                       input string label);
    expect_model(result, m, StatusRepaired, VerdictRepairable, rows_used, ios_used, solution,
                 label);
  endfunction

  // Functional write and read of every word of each memory in the mask
  static task sweep_clean(input logic [7:0] mems, input string label);
    int mismatches;
    for (int m = 0; m < RefNumMems; m++) begin
      if (!mems[m]) continue;
      func_sweep_check(m, mismatches);
      check(mismatches == 0, $sformatf("%s: memory %0d sweep after repair", label, m));
    end
  endtask

  // Write a word functionally and read it back, returning the bits that differ
  static task func_probe(input int m, input int addr, input logic [255:0] data,
                         output logic [255:0] diff);
    logic [255:0] seen;
    logic [255:0] mask = width_mask(data_bits_in(m));
    func_write(m, addr, data & mask);
    func_read(m, addr, seen);
    diff = (seen ^ data) & mask;
  endtask

  // Wait for the run to take memory m and return the edge at which its busy_o
  // rose. The timing tests count from that edge, so that a shift of the whole
  // run against mem_ack_i shows once here and not as a wrong meeting case.
  static task wait_for_take(input int m, output longint unsigned e_edge);
    while (busy_rise_count[m] == run_busy_rises[m]) @(negedge clk_i);
    e_edge = busy_rise_edge[m];
    check(e_edge == u_sys.ack_high_edge, $sformatf(
          "memory %0d busy_o rose at edge %0d, but mem_ack_i was first seen high at %0d (E)",
          m,
          e_edge,
          u_sys.ack_high_edge
          ));
    note($sformatf(
         "START at %0d, mem_req_o rose at %0d, E %0d, busy_o rose at %0d",
         run_start_edge,
         req_rise_edge,
         u_sys.ack_high_edge,
         e_edge
         ));
  endtask

  `include "kl_mbist_test_repair_faults.svh"
  `include "kl_mbist_test_repair_random.svh"
  `include "kl_mbist_test_repair_resets.svh"
  `include "kl_mbist_test_extra.svh"

  static task run_repair_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "repair_cell_row": test_repair_cell_row();
      "repair_cell_column": test_repair_cell_column();
      "repair_column": test_repair_column();
      "repair_word": test_repair_word();
      "repair_spare_io": test_repair_spare_io();
      "repair_wide_word": test_repair_wide_word();
      "repair_last_address": test_repair_last_address();
      "unrepairable": test_unrepairable(1'b0);
      "unrepairable_early_stop": test_unrepairable(1'b1);
      "fault_retention": test_fault_retention();
      "fault_coupling": test_fault_coupling();
      "fault_decoder": test_fault_decoder();
      "fail_capture_list": test_fail_capture_list();
      "repair_random": test_repair_random();
      "repair_disabled": test_repair_disabled();
      "repair_restore": test_repair_restore();
      "repair_reset_steps": test_repair_reset_steps();
      "repair_reset_traffic": test_repair_reset_traffic();
      "repair_por": test_repair_por();
      "repair_reset_commit": test_repair_reset_commit();
      "repair_abort_verify": test_repair_abort_verify();
      "repair_abort_analysis": test_repair_abort_analysis();
      default: run_extra_test(name, found);
    endcase
  endtask

endclass

task automatic run_repair_test(input string name, output bit found);
  repair_tests::run_repair_test(name, found);
endtask
