// kl_mbist model and solver self-test

module tb_kl_mbist_model;
  import kl_mbist_pkg::*;
  import kl_mbist_fault_pkg::*;
  import kl_mbist_model_pkg::*;
  import kl_mbist_solver_pkg::*;

  localparam int unsigned RandomSets = 2000;
  localparam int unsigned RandomFaultRuns = 60;

  logic clk;
  logic ce;
  logic we;
  logic [5:0] macro_addr;
  logic [255:0] wdata;
  logic [255:0] rdata;

  int errors;
  int case_errors;
  int cases_passed;
  int cases_failed;
  string case_name;

  fakeram7_64x256 u_macro (
      .rd_out (rdata),
      .addr_in(macro_addr),
      .we_in  (we),
      .wd_in  (wdata),
      .clk    (clk),
      .ce_in  (ce)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Checks and cases

  function automatic void fail(input string message);
    $display("ERROR: %s", message);
    errors++;
  endfunction

  function automatic void expect_int(input string name, input longint actual,
                                     input longint expected);
    if (actual != expected) fail($sformatf("%s is %0d, expected %0d", name, actual, expected));
  endfunction

  function automatic void expect_word(input string name, input word_t actual,
                                      input word_t expected);
    if (actual != expected) fail($sformatf("%s is %h, expected %h", name, actual, expected));
  endfunction

  function automatic word_t tiny(input logic [7:0] value);
    return word_t'(value);
  endfunction

  function automatic void close_case();
    if (case_name == "") return;
    if (errors == case_errors) begin
      cases_passed++;
      $display("tb_kl_mbist_model: PASS %s", case_name);
    end else begin
      cases_failed++;
      $display("tb_kl_mbist_model: FAIL %s", case_name);
    end
  endfunction

  function automatic void open_case(input string name);
    close_case();
    case_name   = name;
    case_errors = errors;
    $display("tb_kl_mbist_model: %s", name);
  endfunction

  function automatic prog_regs_t no_user_program();
    prog_regs_t user;
    foreach (user[index]) user[index] = '0;
    return user;
  endfunction

  function automatic program_t builtin(input int unsigned prog);
    return program_of(prog, no_user_program(), 0);
  endfunction

  function automatic pass_cfg_t raw_pass(input int unsigned mem, input int unsigned prog,
                                         input logic [3:0] bg_mask);
    pass_cfg_t pass;
    pass.mem = mem;
    pass.geom = ref_geom(mem);
    pass.march = builtin(prog);
    pass.bg_mask = bg_mask;
    pass.pause_cycles = 4096;
    pass.repaired = 1'b0;
    pass.repair = reset_repair(pass.geom);
    pass.early_stop = 1'b0;
    pass.first_edge = 1;
    pass.keep_accesses = 1'b0;
    return pass;
  endfunction

  function automatic mem_state_t blank_state(input int unsigned mem);
    mem_state_t state;
    state_init(state, ref_geom(mem).words, ref_geom(mem).cols, '0, 0);
    return state;
  endfunction

  function automatic record_t hand_record(input int unsigned mem, input int unsigned addr,
                                          input int unsigned count, input int unsigned col0,
                                          input int unsigned col1);
    record_t record = make_record(mem, 1'b0, addr, '0);
    record.count = count;
    record.col0  = col0;
    record.col1  = col1;
    return record;
  endfunction

  function automatic void expect_record(input string name, input record_t actual,
                                        input record_t expected);
    if (actual.mem != expected.mem || actual.repaired != expected.repaired ||
        actual.addr != expected.addr || actual.count != expected.count ||
        actual.col0 != expected.col0 || actual.col1 != expected.col1 ||
        actual.bg != expected.bg || actual.element != expected.element ||
        actual.op != expected.op || actual.slot != expected.slot) begin
      fail($sformatf("%s is %s, expected %s", name, record_text(actual), record_text(expected)));
    end
  endfunction

  // Operation counts and slot counts

  function automatic void check_program_sizes();
    int unsigned expected_ops[4] = '{5, 10, 22, 4};
    int unsigned expected_pauses[4] = '{0, 0, 0, 2};
    int unsigned expected_elements[4] = '{3, 6, 6, 5};
    prog_regs_t user = no_user_program();
    program_t march;
    open_case("operations per word and slots per pass");
    for (int unsigned prog = 0; prog < 4; prog++) begin
      march = builtin(prog);
      expect_int($sformatf("elements of program %0d", prog), march.elems.size(),
                 expected_elements[prog]);
      expect_int($sformatf("operations of program %0d", prog), ops_per_word(march),
                 expected_ops[prog]);
      expect_int($sformatf("pauses of program %0d", prog), pause_elements(march),
                 expected_pauses[prog]);
    end

    // The shared package tables agree with the program table
    for (int unsigned prog = 0; prog < 4; prog++) begin
      march = builtin(prog);
      expect_int($sformatf("shared length of program %0d", prog), builtin_length(
                 kl_mbist_prog_e'(prog)), march.elems.size());
      foreach (march.elems[index]) begin
        kl_mbist_elem_t shared = builtin_element(kl_mbist_prog_e'(prog), 4'(index));
        expect_int($sformatf("shared program %0d element %0d", prog, index), 32'(shared),
                   user_value(march.elems[index]));
      end
    end

    // March C- element 3 is d(r0,w1)
    march = builtin(1);
    expect_int("March C- element 3 down", march.elems[3].down, 1);
    expect_int("March C- element 3 op 0 write", march.elems[3].write[0], 0);
    expect_int("March C- element 3 op 0 data", march.elems[3].data[0], 0);
    expect_int("March C- element 3 op 1 write", march.elems[3].write[1], 1);
    expect_int("March C- element 3 op 1 data", march.elems[3].data[1], 1);

    // Two backgrounds, 4096-cycle pauses
    expect_int("S MATS+ mem 0", pass_slots(builtin(0), 256, 4'b0011, 4096), 2560);
    expect_int("S March C- mem 0", pass_slots(builtin(1), 256, 4'b0011, 4096), 5120);
    expect_int("S March SS mem 0", pass_slots(builtin(2), 256, 4'b0011, 4096), 11264);
    expect_int("S retention mem 0", pass_slots(builtin(3), 256, 4'b0011, 4096), 18432);
    expect_int("S March C- mem 1", pass_slots(builtin(1), 2048, 4'b0011, 4096), 40960);
    expect_int("S March SS mem 2 four backgrounds", pass_slots(builtin(2), 64, 4'b1111, 4096),
               5632);
    expect_int("S retention mem 2 one background", pass_slots(builtin(3), 64, 4'b1000, 10), 276);

    // User program u(w1,r1); P; d(r1) from register values
    user[0] = 32'h0002_0007;
    user[1] = 32'h0020_0000;
    user[2] = 32'h0011_0001;
    march   = program_of(4, user, 3);
    expect_int("user elements", march.elems.size(), 3);
    expect_int("user operations", ops_per_word(march), 3);
    expect_int("user pauses", pause_elements(march), 1);
    expect_int("user element 2 down", march.elems[2].down, 1);
    expect_int("user element 0 op 1 write", march.elems[0].write[1], 0);
    expect_int("user element 0 op 1 data", march.elems[0].data[1], 1);
    expect_int("user element round trip", user_value(march.elems[0]), 32'h0002_0007);
    expect_int("S user mem 0", pass_slots(march, 256, 4'b0101, 100), 2 * (3 * 256 + 100));
  endfunction

  // Hand-worked March C- records of a stuck-at-0 cell at (3, 5) of memory 0
  function automatic void check_stuck_march_cm();
    pass_cfg_t pass = raw_pass(0, 1, 4'b0001);
    mem_state_t state = blank_state(0);
    spare_t spare;
    pass_out_t out;
    record_t expected;
    open_case("stuck-at-0 cell under March C-");
    state_add_fault(state, fault_stuck_at(3, 5, 1'b0));
    run_pass(pass, state, spare, out);
    expect_int("slots", out.slots, 2560);
    expect_int("records", out.records.size(), 2);

    // u(r1,w0) reads word 3 in slot 256 + 512 + 2 x 3
    expected = hand_record(0, 3, 1, 5, 5);
    expected.element = 2;
    expected.slot = 774;
    if (out.records.size() > 0) expect_record("record 0", out.records[0], expected);

    // d(r1,w0) reaches word 3 after 252 words, from slot 1792
    expected.element = 4;
    expected.slot = 2296;
    if (out.records.size() > 1) expect_record("record 1", out.records[1], expected);

    // The checkerboard expects 0 in (3, 5) too, as the second background
    pass.bg_mask = 4'b0011;
    state = blank_state(0);
    state_add_fault(state, fault_stuck_at(3, 5, 1'b0));
    run_pass(pass, state, spare, out);
    expect_int("records with two backgrounds", out.records.size(), 4);
    expected.bg = 1;
    expected.element = 2;
    expected.slot = 2560 + 774;
    if (out.records.size() > 2) expect_record("record 2", out.records[2], expected);

    // A stuck-at-1 cell fails the r0 reads, elements 1, 3 and 5
    pass.bg_mask = 4'b0001;
    state = blank_state(0);
    state_add_fault(state, fault_stuck_at(3, 5, 1'b1));
    run_pass(pass, state, spare, out);
    expect_int("stuck-at-1 records", out.records.size(), 3);
    if (out.records.size() == 3) begin
      expect_int("stuck-at-1 slot 0", out.records[0].slot, 256 + 6);
      expect_int("stuck-at-1 slot 1", out.records[1].slot, 1280 + 252 * 2);
      expect_int("stuck-at-1 slot 2", out.records[2].slot, 2304 + 3);
    end
  endfunction

  // Solution fill of the specification example
  function automatic void check_fill();
    geom_t geom = make_geom(256, 32, 2, 2);
    record_t records[$];
    analysis_t result;
    open_case("column fill");
    records.push_back(hand_record(0, 7, 3, 0, 1));
    records.push_back(hand_record(0, 9, 3, 0, 1));
    records.push_back(hand_record(0, 20, 1, 5, 5));
    result = analyze(records, geom);
    expect_int("verdict", result.verdict, VerdictRepairable);
    expect_int("column 5 first", result.solution.col[0], 5);
    expect_int("column 5 second", result.solution.col[1], 33);
    expect_int("rows used", result.rows_used, 2);
    expect_int("IOs used", result.ios_used, 1);
    expect_int("row 0", result.solution.row_addr[0], 7);
    expect_int("row 1", result.solution.row_addr[1], 9);
    records[2] = hand_record(0, 20, 1, 33, 33);
    result = analyze(records, geom);
    expect_int("column 33 first", result.solution.col[0], 32);
    expect_int("column 33 second", result.solution.col[1], 33);

    // No column used: the spare IOs
    records.delete();
    records.push_back(hand_record(0, 4, 3, 0, 1));
    result = analyze(records, geom);
    expect_int("row only first", result.solution.col[0], 32);
    expect_int("row only second", result.solution.col[1], 33);
    expect_int("row only chosen", result.chosen, 0);

    // Two columns chosen over a row and a column: CCRR needs 2, RCRC 2, lowest index wins
    records.delete();
    records.push_back(hand_record(0, 4, 2, 10, 12));
    result = analyze(records, geom);
    expect_int("two-column chosen", result.chosen, 0);
    expect_int("two-column row", result.solution.row_addr[0], 4);
    records.push_back(hand_record(0, 5, 2, 10, 12));
    records.push_back(hand_record(0, 6, 2, 10, 12));
    result = analyze(records, geom);
    expect_int("shared columns chosen", result.chosen, 3);
    expect_int("shared columns first", result.solution.col[0], 10);
    expect_int("shared columns second", result.solution.col[1], 12);
    expect_int("shared columns rows", result.rows_used, 0);
    expect_int("shared columns row valid", result.solution.row_valid[0], 0);
  endfunction

  // Steering is a bijection of the data bits onto the kept columns
  function automatic void check_steering();
    geom_t geom;
    repair_t repair;
    bit used[256];
    open_case("steering bijection");
    for (int unsigned ios = 1; ios <= 2; ios++) begin
      geom = make_geom(256, 34 - ios, 2, ios);
      for (int unsigned r0 = 0; r0 < 34; r0++) begin
        for (int unsigned r1 = r0 + 1; r1 < (ios == 2 ? 34 : r0 + 2); r1++) begin
          repair = reset_repair(geom);
          repair.col[0] = r0;
          if (ios == 2) repair.col[1] = r1;
          foreach (used[col]) used[col] = 1'b0;
          for (int unsigned bit_index = 0; bit_index < geom.data_bits; bit_index++) begin
            int unsigned col = steer_column(bit_index, ios, repair);
            if (col >= 34 || col == r0 || (ios == 2 && col == r1) || used[col]) begin
              fail($sformatf("removed %0d %0d: bit %0d goes to column %0d", r0, r1, bit_index, col
                   ));
            end else begin
              used[col] = 1'b1;
            end
            if (write_source(col, geom, repair) != int'(bit_index)) begin
              fail($sformatf(
                   "removed %0d %0d: column %0d is written from bit %0d, expected %0d",
                   r0,
                   r1,
                   col,
                   write_source(
                       col, geom, repair
                   ),
                   bit_index
                   ));
            end
          end
          for (int unsigned data = 0; data < 4; data++) begin
            word_t word = random_word(geom.data_bits);
            if (steer_read(steer_write(word, geom, repair), geom, repair) != word) begin
              fail($sformatf("removed %0d %0d: write and read do not round trip", r0, r1));
            end
          end
        end
      end
    end

    // Removed columns at the top drive 0
    geom   = make_geom(256, 32, 2, 2);
    repair = reset_repair(geom);
    expect_int("top column 32 source", write_source(32, geom, repair), -1);
    expect_int("top column 33 source", write_source(33, geom, repair), -1);
    repair.col[0] = 5;
    repair.col[1] = 6;
    expect_int("removed column 5 source", write_source(5, geom, repair), 5);
    expect_int("removed column 6 source", write_source(6, geom, repair), 5);
    expect_int("bit 5 column", steer_column(5, 2, repair), 7);
  endfunction

  // Fault semantics on a tiny memory
  function automatic void check_faults();
    mem_state_t state;
    open_case("fault semantics");

    state_init(state, 4, 8, '0, 0);
    state_add_fault(state, fault_stuck_at(1, 2, 1'b1));
    state_write(state, 1, tiny(8'h00), 1);
    expect_word("stuck-at-1", state_read(state, 1, 2), tiny(8'h04));
    state_write(state, 1, tiny(8'hFF), 3);
    expect_word("stuck-at-1 after ones", state_read(state, 1, 4), tiny(8'hFF));

    state_init(state, 4, 8, '0, 0);
    state_add_fault(state, fault_transition(0, 2, 1'b1));
    state_write(state, 0, tiny(8'h00), 1);
    state_write(state, 0, tiny(8'hFF), 2);
    expect_word("failed rise", state_read(state, 0, 3), tiny(8'hFB));
    state_init(state, 4, 8, '1, 0);
    state_add_fault(state, fault_transition(0, 2, 1'b1));
    state_write(state, 0, tiny(8'h00), 1);
    expect_word("fall works", state_read(state, 0, 2), tiny(8'h00));
    state_add_fault(state, fault_transition(0, 6, 1'b0));
    state_write(state, 0, tiny(8'hFF), 3);
    state_write(state, 0, tiny(8'h00), 4);
    expect_word("failed fall", state_read(state, 0, 5), tiny(8'h40));

    state_init(state, 4, 8, '0, 0);
    state_add_fault(state, fault_coupling(FaultCouplingInv, 1, 0, 1'b1, 2, 5, 1'b0));
    state_write(state, 1, tiny(8'h01), 1);
    expect_word("inversion", state_read(state, 2, 2), tiny(8'h20));
    expect_word("aggressor", state_read(state, 1, 2), tiny(8'h01));
    state_write(state, 1, tiny(8'h03), 3);
    expect_word("no transition, no inversion", state_read(state, 2, 4), tiny(8'h20));
    state_write(state, 1, tiny(8'h00), 5);
    state_write(state, 1, tiny(8'h01), 6);
    expect_word("second inversion", state_read(state, 2, 7), tiny(8'h00));

    state_init(state, 4, 8, '0, 0);
    state_add_fault(state, fault_coupling(FaultCouplingIdem, 1, 0, 1'b0, 2, 5, 1'b1));
    state_write(state, 1, tiny(8'h01), 1);
    expect_word("idempotent, wrong direction", state_read(state, 2, 2), tiny(8'h00));
    state_write(state, 1, tiny(8'h00), 3);
    expect_word("idempotent", state_read(state, 2, 4), tiny(8'h20));
    state_write(state, 1, tiny(8'h01), 5);
    state_write(state, 1, tiny(8'h00), 6);
    expect_word("idempotent again", state_read(state, 2, 7), tiny(8'h20));

    state_init(state, 4, 8, '0, 0);
    state_add_fault(state, fault_coupling(FaultCouplingState, 1, 0, 1'b1, 2, 5, 1'b0));
    state_write(state, 2, tiny(8'hFF), 1);
    expect_word("state coupling idle", state_read(state, 2, 2), tiny(8'hFF));
    state_write(state, 1, tiny(8'h01), 3);
    expect_word("state coupling", state_read(state, 2, 4), tiny(8'hDF));
    expect_word("state coupling stored", state.data[2], tiny(8'hFF));
    state_write(state, 1, tiny(8'h00), 5);
    expect_word("state coupling released", state_read(state, 2, 6), tiny(8'hFF));

    state_init(state, 4, 8, '0, 0);
    state_add_fault(state, fault_decoder_alias(0, 3));
    state_write(state, 0, tiny(8'hF0), 1);
    expect_word("alias write", state_read(state, 3, 2), tiny(8'hF0));
    state_write(state, 3, tiny(8'h3C), 3);
    expect_word("alias read", state_read(state, 0, 4), tiny(8'h30));
    expect_word("aliased word", state_read(state, 3, 4), tiny(8'h3C));

    state_init(state, 4, 8, '0, 0);
    state_add_fault(state, fault_decoder_none(1, 1'b1));
    state_write(state, 1, tiny(8'h5A), 1);
    expect_word("unreached read", state_read(state, 1, 2), tiny(8'hFF));
    expect_word("unreached word kept", state.data[1], tiny(8'h00));

    state_init(state, 4, 8, '0, 0);
    state_add_fault(state, fault_retention(2, 4, 1'b0, 10));
    state_write(state, 2, tiny(8'hFF), 100);
    expect_word("retention holds", state_read(state, 2, 109), tiny(8'hFF));
    expect_word("retention lost", state_read(state, 2, 110), tiny(8'hEF));
    state_write(state, 2, tiny(8'hFF), 111);
    expect_word("retention rewritten", state_read(state, 2, 115), tiny(8'hFF));
    state_write(state, 3, tiny(8'h00), 125);
    expect_word("retention lost before a write", state.data[2], tiny(8'hEF));

    // Spare IO columns of the live package
    clear_faults(0);
    add_fault(0, fault_stuck_at(7, 33, 1'b1));
    expect_int("fault count", fault_count(0), 1);
    poke(0, 7, '0);
    expect_word("poke keeps a stuck cell", peek(0, 7), word_t'(1) << 33);
    fill(0, '1);
    expect_word("fill", peek(0, 8), width_mask(34));
    clear_faults(0);
    expect_int("fault count cleared", fault_count(0), 0);
  endfunction

  // Analysis against the exhaustive solver on random records
  function automatic void check_analysis_random();
    int unsigned repairable_seen[3][3];
    open_case("analysis against the solver on random cell sets");
    for (int unsigned rows = 0; rows <= 2; rows++) begin
      for (int unsigned ios = 0; ios <= 2; ios++) begin
        geom_t geom = make_geom(16, 10 - ios, rows, ios);
        repairable_seen[rows][ios] = 0;
        for (int unsigned trial = 0; trial < RandomSets; trial++) begin
          int unsigned word_pool[5];
          int unsigned col_pool[5];
          word_t masks[int unsigned];
          record_t records[$];
          cell_t cells[$];
          analysis_t result;
          solve_t solved;
          int unsigned sol_rows[$];
          int unsigned sol_cols[$];
          int unsigned cell_count = $urandom_range(0, 10);
          foreach (word_pool[index]) word_pool[index] = $urandom_range(0, 15);
          foreach (col_pool[index]) col_pool[index] = $urandom_range(0, 9);

          // Cells drawn from few words and columns, so that many sets repair
          for (int unsigned draw = 0; draw < cell_count; draw++) begin
            int unsigned word = word_pool[$urandom_range(0, 4)];
            int unsigned col = col_pool[$urandom_range(0, 4)];
            if ($urandom_range(0, 4) == 0) col = $urandom_range(0, 9);
            if (!masks.exists(word)) masks[word] = '0;
            masks[word] |= word_t'(1) << col;
          end

          // Each failing word is read one to three times, each read failing part of its cells
          foreach (masks[word]) begin
            word_t left = masks[word];
            int unsigned reads = $urandom_range(1, 3);
            for (int unsigned read = 0; read < reads; read++) begin
              word_t part = read == reads - 1 ? left : masks[word] & random_word(10);
              if (part == '0) part = masks[word];
              left &= ~part;
              records.push_back(make_record(0, 1'b0, word, part));
            end
          end
          records.shuffle();

          foreach (records[index])
          add_word(cells, records[index].addr, records[index].mismatch, 10);
          result = analyze(records, geom);
          solved = solve_repair(cells, rows, ios, geom.cols);
          if (solved.found) repairable_seen[rows][ios]++;

          if (cells.size() == 0) begin
            expect_int("verdict without cells", result.verdict, VerdictNoFail);
            expect_int("solver without cells", solved.found, 1);
            continue;
          end
          if (solved.found && result.verdict != VerdictRepairable) begin
            fail($sformatf(
                 "R %0d C %0d trial %0d: solver repairs, analysis says %0d",
                 rows,
                 ios,
                 trial,
                 result.verdict
                 ));
          end
          if (!solved.found && result.verdict != VerdictUnrepairable) begin
            fail($sformatf(
                 "R %0d C %0d trial %0d: solver finds no repair, analysis says %0d",
                 rows,
                 ios,
                 trial,
                 result.verdict
                 ));
          end
          if (solved.found && !repair_valid(
                  cells, solved.rows, solved.cols, rows, ios, geom.cols
              )) begin
            fail($sformatf(
                 "R %0d C %0d trial %0d: solver repair fails its own check", rows, ios, trial));
          end
          if (result.verdict == VerdictRepairable) begin
            for (int unsigned row = 0; row < MaxSpareRows; row++) begin
              if (result.solution.row_valid[row]) sol_rows.push_back(result.solution.row_addr[row]);
              if (row >= rows && result.solution.row_valid[row]) fail("row beyond R");
            end
            for (int unsigned index = 0; index < ios; index++) begin
              sol_cols.push_back(result.solution.col[index]);
            end
            if (ios == 2 && sol_cols[0] >= sol_cols[1]) fail("solution columns not ascending");
            if (!repair_valid(cells, sol_rows, sol_cols, rows, ios, geom.cols)) begin
              fail($sformatf(
                   "R %0d C %0d trial %0d: analysis solution %s does not cover the cells",
                   rows,
                   ios,
                   trial,
                   repair_text(
                       result.solution
                   )
                   ));
            end
            expect_int("rows used", result.rows_used, sol_rows.size());
          end
        end
        $display("tb_kl_mbist_model: R %0d C %0d, %0d of %0d sets repairable", rows, ios,
                 repairable_seen[rows][ios], RandomSets);
        if (rows + ios > 0 && (repairable_seen[rows][ios] == 0 ||
                               repairable_seen[rows][ios] == RandomSets)) begin
          fail($sformatf("R %0d C %0d: random sets not mixed", rows, ios));
        end
      end
    end
  endfunction

  // Analysis against the solver on fault lists through the pass simulator
  function automatic void check_analysis_faults();
    open_case("analysis against the solver on random fault lists");
    for (int unsigned trial = 0; trial < RandomFaultRuns; trial++) begin
      int unsigned mem = trial % 2 == 0 ? 0 : 2;
      geom_t geom = ref_geom(mem);
      pass_cfg_t pass = raw_pass(mem, 0, 4'(1 << (trial % 4)));
      mem_state_t state = blank_state(mem);
      spare_t spare;
      pass_out_t out;
      cell_t cells[$];
      analysis_t result;
      solve_t solved;
      int unsigned faults = $urandom_range(1, 4);
      for (int unsigned fault = 0; fault < faults; fault++) begin
        int unsigned word = $urandom_range(0, 3) * 5;
        int unsigned col = $urandom_range(0, 3) == 0 ? geom.cols - 1 : $urandom_range(0, 2) * 7;
        case ($urandom_range(
            0, 2
        ))
          0: state_add_fault(state, fault_stuck_at(word, col, 1'($urandom)));
          1: state_add_fault(state, fault_transition(word, col, 1'($urandom)));
          default:
          state_add_fault(state, fault_coupling(
                          FaultCouplingIdem,
                          $urandom_range(
                              0, 3
                          ) * 5,
                          col,
                          1'($urandom),
                          word,
                          col,
                          1'($urandom)
                          ));
        endcase
      end
      run_pass(pass, state, spare, out);
      foreach (out.records[index])
      add_word(cells, out.records[index].addr, out.records[index].mismatch, geom.cols);
      result = analyze(out.records, geom);
      solved = solve_repair(cells, geom.rows, geom.ios, geom.cols);
      if (out.records.size() == 0) begin
        expect_int("verdict without fails", result.verdict, VerdictNoFail);
      end else if (solved.found != (result.verdict == VerdictRepairable)) begin
        fail($sformatf(
             "trial %0d memory %0d: solver %0d, verdict %0d",
             trial,
             mem,
             solved.found,
             result.verdict
             ));
      end
    end
  endfunction

  // Early stop of a raw test on memory 1, which has no spare IO
  function automatic void check_early_stop();
    pass_cfg_t pass = raw_pass(1, 1, 4'b0001);
    mem_state_t state = blank_state(1);
    spare_t spare;
    pass_out_t out;
    run_cfg_t cfg = key_on_cfg();
    run_state_t run;
    run_result_t result;
    repair_t repairs[RefNumMems];
    open_case("early stop");
    pass.early_stop = 1'b1;
    for (int unsigned word = 1; word <= 3; word++)
    state_add_fault(state, fault_stuck_at(word, 0, 0));
    run_pass(pass, state, spare, out);
    expect_int("records", out.records.size(), 3);
    expect_int("kill index", out.kill_index, 2);
    if (out.records.size() == 3) expect_int("killing slot", out.records[2].slot, 6150);
    expect_int("slots", out.slots, 6155);

    // Without early stop the pass runs to its end
    pass.early_stop = 1'b0;
    state = blank_state(1);
    for (int unsigned word = 1; word <= 3; word++)
    state_add_fault(state, fault_stuck_at(word, 0, 0));
    run_pass(pass, state, spare, out);
    expect_int("records without early stop", out.records.size(), 6);
    expect_int("slots without early stop", out.slots, 20480);
    expect_int("kill index without early stop", analyze(out.records, ref_geom(1)).kill_index, 2);

    // Whole run of memory 1 alone
    cfg.mem_select = 8'b0000_0010;
    cfg.bg_mask = 4'b0001;
    cfg.early_stop = 1'b1;
    cfg.fail_index = 3;
    for (int unsigned mem = 0; mem < RefNumMems; mem++) repairs[mem] = reset_repair(ref_geom(mem));
    for (int unsigned mem = 0; mem < RefNumMems; mem++) run.mems[mem] = blank_state(mem);
    for (int unsigned word = 1; word <= 3; word++)
    state_add_fault(run.mems[1], fault_stuck_at(word, 0, 0));
    run.repairs = repairs;
    predict_run(cfg, run, 1000, result);
    expect_int("status", result.mems[1].status, StatusUnrepairable);
    expect_int("verdict", result.mems[1].repair_analysis.verdict, VerdictUnrepairable);
    expect_int("fail count", result.fail_count, 3);
    expect_int("capture valid", result.capture_valid, 1);
    expect_int("capture addr", result.capture.addr, 3);
    expect_int("pass", result.pass, 0);
    expect_int("passes", result.slot0.size(), 1);
    expect_int("release", result.release_edge, 2 + 6155 + 4);
    expect_int("memory 0 untested", result.mems[0].status, StatusNotTested);
    expect_int("RESULT", result_value(result.mems[1]), 32'h34);
  endfunction

  // A whole stuck column of memory 1, which has no spare IO
  function automatic void check_stuck_column();
    run_cfg_t cfg = key_on_cfg();
    run_state_t run;
    run_result_t result;
    open_case("stuck column of memory 1");
    for (int unsigned mem = 0; mem < RefNumMems; mem++) begin
      run.mems[mem] = blank_state(mem);
      run.repairs[mem] = reset_repair(ref_geom(mem));
    end
    for (int unsigned word = 0; word < 2048; word++) begin
      state_add_fault(run.mems[1], fault_stuck_at(word, 5, 1'b1));
    end
    cfg.mem_select = 8'b0000_0010;
    predict_run(cfg, run, 0, result);
    expect_int("status", result.mems[1].status, StatusUnrepairable);
    expect_int("fail count", result.fail_count, 6144 + 5120);
    expect_int("kill index", result.mems[1].repair_analysis.kill_index, 2);

    // Early stop after the third failing word
    for (int unsigned word = 0; word < 2048; word++) run.mems[1].data[word] = '0;
    cfg.early_stop = 1'b1;
    predict_run(cfg, run, 0, result);
    expect_int("early stop fail count", result.fail_count, 3);
    expect_int("early stop slots", result.mems[1].raw_slots, 2052 + 5);
    expect_int("early stop release", result.release_edge, 2 + 2057 + 4);
  endfunction

  // Key-on run with one stuck cell in memory 0
  function automatic void check_run();
    run_cfg_t cfg = key_on_cfg();
    run_state_t run;
    run_result_t result;
    repair_t repairs[RefNumMems];
    open_case("key-on run prediction");
    for (int unsigned mem = 0; mem < RefNumMems; mem++) begin
      repairs[mem]  = reset_repair(ref_geom(mem));
      run.mems[mem] = blank_state(mem);
    end
    run.repairs = repairs;
    state_add_fault(run.mems[0], fault_stuck_at(3, 5, 1'b0));
    cfg.mem_select = 8'b0000_0001;
    predict_run(cfg, run, 50, result);
    expect_int("status", result.mems[0].status, StatusRepaired);
    expect_int("verdict", result.mems[0].repair_analysis.verdict, VerdictRepairable);
    expect_int("row 0 valid", result.mems[0].repair.row_valid[0], 1);
    expect_int("row 0", result.mems[0].repair.row_addr[0], 3);
    expect_int("row 1 valid", result.mems[0].repair.row_valid[1], 0);
    expect_int("column 0", result.mems[0].repair.col[0], 32);
    expect_int("column 1", result.mems[0].repair.col[1], 33);
    expect_int("fail count", result.fail_count, 4);
    expect_int("verify records", result.mems[0].verify_records.size(), 0);
    expect_int("pass", result.pass, 1);
    expect_int("passes", result.slot0.size(), 2);
    if (result.slot0.size() == 2) begin
      expect_int("raw slot 0", result.slot0[0], 2);
      expect_int("verify slot 0", result.slot0[1], 2 + 5120 + 10);
    end
    expect_int("release", result.release_edge, 5132 + 5120 + 4);
    expect_int("RESULT", result_value(result.mems[0]), 32'h0000_0122);
    expect_int("SOL_ROW0", row_value(result.mems[0].repair_analysis.solution, 0), 32'h8000_0003);
    expect_int("SOL_COLS", cols_value(result.mems[0].repair_analysis.solution), 32'h0021_0020);
    expect_int("CAPTURE_ADDR", capture_addr_value(result.capture_valid, result.capture),
               32'h8000_0003);
    expect_int("CAPTURE_COLS", capture_cols_value(result.capture_valid, result.capture),
               32'h1005_0005);
    expect_int("CAPTURE_TAG", capture_tag_value(result.capture_valid, result.capture), 32'h20);

    // All three memories, the stuck cell in a spare IO of memory 2 and a
    // column of memory 1, which cannot take columns
    for (int unsigned mem = 0; mem < RefNumMems; mem++) run.mems[mem] = blank_state(mem);
    run.repairs = repairs;
    state_add_fault(run.mems[1], fault_stuck_at(0, 3, 1'b1));
    state_add_fault(run.mems[1], fault_stuck_at(9, 3, 1'b1));
    state_add_fault(run.mems[1], fault_stuck_at(17, 3, 1'b1));
    state_add_fault(run.mems[2], fault_stuck_at(10, 255, 1'b1));
    cfg = key_on_cfg();
    cfg.fail_index = 0;
    predict_run(cfg, run, 50, result);
    expect_int("all: memory 0", result.mems[0].status, StatusPassed);
    expect_int("all: memory 1", result.mems[1].status, StatusUnrepairable);
    expect_int("all: memory 2", result.mems[2].status, StatusRepaired);
    expect_int("all: memory 2 IOs used", result.mems[2].repair_analysis.ios_used, 0);
    expect_int("all: memory 2 rows used", result.mems[2].repair_analysis.rows_used, 1);
    expect_int("all: capture", result.capture_valid, 0);
    expect_int("all: pass", result.pass, 0);
    expect_int("all: passes", result.slot0.size(), 4);
    if (result.slot0.size() == 4) begin
      expect_int("all: memory 1 slot 0", result.slot0[1], 2 + 5120 + 6);
      expect_int("all: memory 2 slot 0", result.slot0[2], 5128 + 40960 + 6);
      expect_int("all: verify slot 0", result.slot0[3], 46094 + 1280 + 10);
    end
  endfunction

  // Retention faults under the retention program
  function automatic void check_retention();
    pass_cfg_t pass = raw_pass(0, 3, 4'b0001);
    mem_state_t state;
    spare_t spare;
    pass_out_t out;
    open_case("retention program");
    state = blank_state(0);
    state_add_fault(state, fault_retention(10, 3, 1'b1, 4362));
    run_pass(pass, state, spare, out);
    expect_int("records at the limit", out.records.size(), 1);
    if (out.records.size() == 1) begin
      expect_int("record slot", out.records[0].slot, 256 + 4096 + 20);
      expect_int("record element", out.records[0].element, 2);
      expect_int("record column", out.records[0].col0, 3);
    end
    state = blank_state(0);
    state_add_fault(state, fault_retention(10, 3, 1'b1, 4363));
    run_pass(pass, state, spare, out);
    expect_int("records past the limit", out.records.size(), 0);
  endfunction

  // Verify test through the steering and spare rows
  function automatic void check_verify();
    geom_t geom = ref_geom(0);
    pass_cfg_t pass = raw_pass(0, 1, 4'b0011);
    mem_state_t state = blank_state(0);
    spare_t spare;
    pass_out_t out;
    open_case("verify test through the repair");
    state_add_fault(state, fault_stuck_at(40, 7, 1'b1));
    state_add_fault(state, fault_stuck_at(41, 20, 1'b0));
    state_add_fault(state, fault_stuck_at(99, 7, 1'b0));
    pass.repaired = 1'b1;
    pass.repair = reset_repair(geom);
    pass.repair.col[0] = 7;
    pass.repair.col[1] = 20;
    run_pass(pass, state, spare, out);
    expect_int("repaired records", out.records.size(), 0);

    // Without the column of (41, 20) the data bit that lands there fails
    pass.repair.col[1] = 33;
    state = blank_state(0);
    state_add_fault(state, fault_stuck_at(40, 7, 1'b1));
    state_add_fault(state, fault_stuck_at(41, 20, 1'b0));
    run_pass(pass, state, spare, out);
    expect_int("unrepaired records", out.records.size(), 4);
    if (out.records.size() > 0) begin
      expect_int("data bit", out.records[0].col0, 19);
      expect_int("verify mode", out.records[0].repaired, 1);
    end

    // A spare row hides the word
    pass.repair.row_valid[1] = 1'b1;
    pass.repair.row_addr[1] = 41;
    state = blank_state(0);
    state_add_fault(state, fault_stuck_at(41, 20, 1'b0));
    run_pass(pass, state, spare, out);
    expect_int("spare row records", out.records.size(), 0);
    expect_int("spare row certain", out.uncertain, 0);
  endfunction

  // Live macro, timed by the clock
  task automatic check_live_macro();
    pass_cfg_t pass = raw_pass(2, 0, 4'b0010);
    mem_state_t state;
    spare_t spare;
    pass_out_t out;
    longint unsigned first_edge;
    open_case("live macro against the pass simulator");

    // Plain write, read and hold
    clear_faults(2);
    clear_log(2);
    log_on(2, 1'b1);
    @(negedge clk);
    ce = 1'b1;
    we = 1'b1;
    macro_addr = 6'd9;
    wdata = {8{32'hA5C3_0F96}};
    @(negedge clk);
    we = 1'b0;
    @(negedge clk);
    ce = 1'b0;
    expect_word("read data", rdata, {8{32'hA5C3_0F96}});
    @(negedge clk);
    expect_word("read data held", rdata, {8{32'hA5C3_0F96}});
    expect_int("log entries", log_size(2), 2);
    if (log_size(2) == 2) begin
      expect_int("log write", log_entry(2, 0).write, 1);
      expect_int("log read", log_entry(2, 1).write, 0);
      expect_int("log cycles", log_entry(2, 1).cycle - log_entry(2, 0).cycle, 1);
      expect_int("log cycle", log_entry(2, 1).cycle, cycle_now() - 1);
    end

    // Drive one pass slot per cycle and compare with the predicted accesses
    add_fault(2, fault_stuck_at(10, 255, 1'b1));
    add_fault(2, fault_coupling(FaultCouplingInv, 12, 3, 1'b1, 13, 3, 1'b0));
    add_fault(2, fault_decoder_alias(20, 21));
    state = snapshot(2);
    clear_log(2);
    @(negedge clk);
    first_edge = cycle_now() + 1;
    pass.first_edge = longint'(first_edge);
    pass.keep_accesses = 1'b1;
    run_pass(pass, state, spare, out);
    foreach (out.accesses[index]) begin
      ce = 1'b1;
      we = out.accesses[index].write;
      macro_addr = 6'(out.accesses[index].addr);
      wdata = out.accesses[index].data;
      @(negedge clk);
    end
    ce = 1'b0;
    expect_int("pass accesses", out.accesses.size(), 5 * 64);
    expect_int("logged accesses", log_size(2), out.accesses.size());
    for (int unsigned index = 0; index < log_size(2) && index < out.accesses.size(); index++) begin
      access_t seen = log_entry(2, index);
      access_t wanted = out.accesses[index];
      if (seen.cycle != wanted.cycle || seen.write != wanted.write || seen.addr != wanted.addr ||
          seen.data != wanted.data) begin
        fail($sformatf(
             "access %0d: cycle %0d addr %0d data %h, expected cycle %0d addr %0d data %h",
             index,
             seen.cycle,
             seen.addr,
             seen.data,
             wanted.cycle,
             wanted.addr,
             wanted.data
             ));
        break;
      end
    end
    expect_int("faulty pass records", out.records.size() > 0, 1);
    log_on(2, 1'b0);
    clear_faults(2);
  endtask

  initial begin
    errors = 0;
    cases_passed = 0;
    cases_failed = 0;
    case_name = "";
    ce = 1'b0;
    we = 1'b0;
    macro_addr = '0;
    wdata = '0;
    repeat (2) @(posedge clk);

    check_program_sizes();
    check_stuck_march_cm();
    check_fill();
    check_steering();
    check_faults();
    check_retention();
    check_verify();
    check_early_stop();
    check_run();
    check_stuck_column();
    check_analysis_random();
    check_analysis_faults();
    check_live_macro();

    close_case();
    $display("%0d passed, %0d failed", cases_passed, cases_failed);
    if (cases_failed != 0) $fatal(1, "tb_kl_mbist_model: %0d errors", errors);
    $finish;
  end

  // Cycle watchdog
  localparam longint unsigned WatchdogCycles = 100_000;
  `include "kl_watchdog.svh"

endmodule
