// Collar testbench environment for one geometry

// The reference model updates its state in order inside one clocked
// process, so blocking assignments are intended there.
/* verilator lint_off BLKSEQ */

// The helpers take plain integers and whole structs and use only some bits
/* verilator lint_off UNUSEDSIGNAL */

module tb_collar_env
  import kl_mbist_pkg::*;
#(
    parameter int unsigned MemIndex = 0,
    parameter int unsigned Words = 256,
    parameter int unsigned DataBits = 32,
    parameter int unsigned SpareRows = 2,
    parameter int unsigned SpareIos = 2,
    parameter string Name = "collar"
) (
    input  logic clk,
    input  logic start_i,
    output logic done_o,
    output int   passed_o,
    output int   failed_o
);

  localparam int unsigned Columns = DataBits + SpareIos;
  localparam int unsigned WordAddrWidth = $clog2(Words);
  localparam int unsigned MarchWords = (Words > 256) ? 256 : Words;
  localparam int unsigned PairsPerFirst = (Columns > 64) ? 6 : Columns;

  typedef logic [Columns-1:0] word_t;
  typedef logic [DataBits-1:0] data_t;

  // DUT ports
  logic                                 rst_n;
  logic                                 por_n;
  kl_mbist_op_t                         op;
  kl_mbist_fail_t                       record;
  logic                                 bist_sel;
  logic                                 stage_we;
  kl_mbist_repair_t                     stage_data;
  logic                                 commit;
  kl_mbist_repair_t                     repair;
  logic                                 func_ce;
  logic                                 func_we;
  logic             [WordAddrWidth-1:0] func_addr;
  data_t                                func_wdata;
  data_t                                func_rdata;
  logic                                 busy;

  kl_mbist_collar #(
      .MemIndex (MemIndex),
      .Words    (Words),
      .DataBits (DataBits),
      .SpareRows(SpareRows),
      .SpareIos (SpareIos)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .por_ni      (por_n),
      .test_en_i   (1'b0),
      .op_i        (op),
      .record_o    (record),
      .bist_sel_i  (bist_sel),
      .stage_we_i  (stage_we),
      .stage_data_i(stage_data),
      .commit_i    (commit),
      .repair_o    (repair),
      .func_ce_i   (func_ce),
      .func_we_i   (func_we),
      .func_addr_i (func_addr),
      .func_wdata_i(func_wdata),
      .func_rdata_o(func_rdata),
      .busy_o      (busy)
  );

  // Reach the macro model behind kl_ram_sp
  if (Words == 256) begin : gen_macro
    function automatic void set_stuck(input int unsigned addr, input int unsigned col,
                                      input logic value);
      dut.u_ram.gen_256x34.u_macro.set_stuck(addr, col, value);
    endfunction
    function automatic void clear_stuck();
      dut.u_ram.gen_256x34.u_macro.clear_stuck();
    endfunction
    function automatic word_t peek(input int unsigned addr);
      return dut.u_ram.gen_256x34.u_macro.peek(addr);
    endfunction
    function automatic void poke(input int unsigned addr, input word_t value);
      dut.u_ram.gen_256x34.u_macro.poke(addr, value);
    endfunction
    function automatic int unsigned accesses();
      return dut.u_ram.gen_256x34.u_macro.accesses;
    endfunction
  end else if (Words == 2048) begin : gen_macro
    function automatic void set_stuck(input int unsigned addr, input int unsigned col,
                                      input logic value);
      dut.u_ram.gen_2048x39.u_macro.set_stuck(addr, col, value);
    endfunction
    function automatic void clear_stuck();
      dut.u_ram.gen_2048x39.u_macro.clear_stuck();
    endfunction
    function automatic word_t peek(input int unsigned addr);
      return dut.u_ram.gen_2048x39.u_macro.peek(addr);
    endfunction
    function automatic void poke(input int unsigned addr, input word_t value);
      dut.u_ram.gen_2048x39.u_macro.poke(addr, value);
    endfunction
    function automatic int unsigned accesses();
      return dut.u_ram.gen_2048x39.u_macro.accesses;
    endfunction
  end else begin : gen_macro
    function automatic void set_stuck(input int unsigned addr, input int unsigned col,
                                      input logic value);
      dut.u_ram.gen_64x256.u_macro.set_stuck(addr, col, value);
    endfunction
    function automatic void clear_stuck();
      dut.u_ram.gen_64x256.u_macro.clear_stuck();
    endfunction
    function automatic word_t peek(input int unsigned addr);
      return dut.u_ram.gen_64x256.u_macro.peek(addr);
    endfunction
    function automatic void poke(input int unsigned addr, input word_t value);
      dut.u_ram.gen_64x256.u_macro.poke(addr, value);
    endfunction
    function automatic int unsigned accesses();
      return dut.u_ram.gen_64x256.u_macro.accesses;
    endfunction
  end

  int cycle;
  int errors;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string msg);
    $display("[%0d] %s: ERROR: %s", cycle, Name, msg);
    errors++;
  endtask

  // Advance to just after the next edge
  task automatic tick(input int count = 1);
    repeat (count) begin
      @(posedge clk);
      #1;
    end
  endtask

  // Steering, background and record functions

  function automatic int removed(input kl_mbist_repair_t value, input int k);
    return (k < int'(SpareIos)) ? int'(value.cols[k]) : Columns + 8;
  endfunction

  // Physical column of data bit i
  function automatic int column_of(input int i, input kl_mbist_repair_t value);
    int column;
    column = i;
    if (SpareIos >= 1 && i >= removed(value, 0)) column++;
    if (SpareIos >= 2 && i >= removed(value, 1) - 1) column++;
    return column;
  endfunction

  // Data bit driven onto column c by a write
  function automatic int bit_of(input int c, input kl_mbist_repair_t value);
    int index;
    index = c;
    if (SpareIos >= 1 && c > removed(value, 0)) index--;
    if (SpareIos >= 2 && c > removed(value, 1)) index--;
    return index;
  endfunction

  function automatic word_t steer_write(input data_t data, input kl_mbist_repair_t value);
    word_t word;
    for (int c = 0; c < Columns; c++) begin
      int index;
      index   = bit_of(c, value);
      word[c] = (index < int'(DataBits)) ? data[index] : 1'b0;
    end
    return word;
  endfunction

  function automatic data_t steer_read(input word_t word, input kl_mbist_repair_t value);
    data_t data;
    for (int i = 0; i < DataBits; i++) begin
      data[i] = word[column_of(i, value)];
    end
    return data;
  endfunction

  function automatic logic background_bit(input kl_mbist_bg_e background, input int addr,
                                          input int col);
    case (background)
      BgChecker: return 1'((addr ^ col) & 1);
      BgRow: return 1'(addr & 1);
      BgColumn: return 1'(col & 1);
      default: return 1'b0;
    endcase
  endfunction

  // Word of a background and polarity over the first width columns
  function automatic word_t background_word(input kl_mbist_bg_e background, input int addr,
                                            input logic data, input int width);
    word_t word;
    word = '0;
    for (int c = 0; c < width; c++) begin
      word[c] = background_bit(background, addr, c) ^ data;
    end
    return word;
  endfunction

  // Spare row used for an address, -1 for none
  function automatic int spare_of(input kl_mbist_repair_t value, input int addr);
    for (int r = 0; r < int'(SpareRows); r++) begin
      if (value.rows[r].valid && int'(value.rows[r].addr) == addr) return r;
    end
    return -1;
  endfunction

  function automatic kl_mbist_repair_t reset_repair();
    kl_mbist_repair_t value;
    value = '0;
    if (SpareIos == 1) value.cols[0] = ColWidth'(Columns - 1);
    if (SpareIos == 2) begin
      value.cols[0] = ColWidth'(Columns - 2);
      value.cols[1] = ColWidth'(Columns - 1);
    end
    return value;
  endfunction

  function automatic kl_mbist_repair_t present(input kl_mbist_repair_t value);
    kl_mbist_repair_t kept;
    kept = '0;
    for (int r = 0; r < int'(SpareRows); r++) kept.rows[r] = value.rows[r];
    for (int k = 0; k < int'(SpareIos); k++) kept.cols[k] = value.cols[k];
    return kept;
  endfunction

  // Fail record of a read with the given failing columns
  function automatic kl_mbist_fail_t make_record(input word_t fails, input kl_mbist_op_t read_op);
    kl_mbist_fail_t made;
    int found;
    made  = '0;
    found = 0;
    for (int c = 0; c < Columns; c++) begin
      if (fails[c]) begin
        if (found == 0) begin
          made.col0 = ColWidth'(c);
          made.col1 = ColWidth'(c);
        end else if (found == 1) begin
          made.col1 = ColWidth'(c);
        end
        found++;
      end
    end
    if (found == 0) return '0;
    made.valid = 1'b1;
    made.mem = MemIdxWidth'(MemIndex);
    made.repaired = read_op.repaired;
    made.addr = read_op.addr;
    made.count = (found >= 3) ? 2'd3 : 2'(found);
    made.tag = read_op.tag;
    return made;
  endfunction

  // Reference model

  word_t            cells        [       Words];
  bit               cell_known   [       Words];
  word_t            stuck_mask   [       Words];
  word_t            stuck_value  [       Words];
  data_t            spare        [MaxSpareRows];
  bit               spare_known  [MaxSpareRows];
  kl_mbist_repair_t model_repair;
  kl_mbist_repair_t model_stage;
  bit               commit_meta;
  bit               commit_sync;
  kl_mbist_op_t     model_op;
  kl_mbist_fail_t   record_pipe  [           2];
  bit               record_check [           2];
  bit               read_pending;
  bit               read_check;
  data_t            read_accept  [           $];
  int               records_seen;
  int               markers_seen;
  int               either_reads;
  kl_mbist_fail_t   record_log   [           $];
  int               record_cycles[           $];

  function automatic word_t stored(input int addr);
    return (cells[addr] & ~stuck_mask[addr]) | (stuck_value[addr] & stuck_mask[addr]);
  endfunction

  // Data that a read returns through a repair, or the row select of one
  // repair with the steering of another
  function automatic data_t read_through(input int addr, input kl_mbist_repair_t rows,
                                         input kl_mbist_repair_t steering, output bit known);
    int row;
    row = spare_of(rows, addr);
    if (row >= 0) begin
      known = spare_known[row];
      return spare[row];
    end
    known = cell_known[addr];
    return steer_read(stored(addr), steering);
  endfunction

  function automatic void model_reset_bist();
    model_op = '0;
    for (int k = 0; k < 2; k++) begin
      record_pipe[k]  = '0;
      record_check[k] = 1'b1;
    end
  endfunction

  function automatic void model_reset_func();
    model_repair = reset_repair();
    model_stage  = reset_repair();
    commit_meta  = 1'b0;
    commit_sync  = 1'b0;
    read_pending = 1'b0;
  endfunction

  // Write a word through the repair
  function automatic void model_write(input int addr, input data_t data);
    int row;
    cells[addr] = steer_write(data, model_repair);
    cell_known[addr] = 1'b1;
    row = spare_of(model_repair, addr);
    if (row >= 0) begin
      spare[row] = data;
      spare_known[row] = 1'b1;
    end
  endfunction

  // Step the model by one cycle
  task automatic model_step();
    kl_mbist_fail_t next_record;
    bit             next_check;
    bit             next_pending;
    int             addr;

    // Resets act at once
    if (!por_n) model_reset_func();
    if (!rst_n) model_reset_bist();

    // Check the outputs of this cycle
    if (record_check[0] && record !== record_pipe[0]) begin
      fail($sformatf("record_o is %h, expected %h", record, record_pipe[0]));
    end
    if (busy !== (!por_n || bist_sel)) fail($sformatf("busy_o is %b", busy));
    if (repair !== model_repair) begin
      fail($sformatf("repair_o is %h, expected %h", repair, model_repair));
    end
    if (!read_pending) begin
      if (func_rdata !== '0) fail($sformatf("func_rdata_o is %h without a read", func_rdata));
    end else if (read_check) begin
      bit accepted;
      accepted = 1'b0;
      foreach (read_accept[k]) if (func_rdata === read_accept[k]) accepted = 1'b1;
      if (!accepted) begin
        fail($sformatf("func_rdata_o is %h, expected %h", func_rdata, read_accept[0]));
      end
    end
    if (record.valid) records_seen++;
    if (record.last) markers_seen++;
    if (record.valid || record.last) begin
      record_log.push_back(record);
      record_cycles.push_back(cycle);
    end

    // Access of this cycle
    next_record  = '0;
    next_check   = 1'b1;
    next_pending = 1'b0;
    if (bist_sel && model_op.valid) begin
      addr = int'(model_op.addr);
      if (model_op.write) begin
        if (!model_op.repaired) begin
          cells[addr] = background_word(model_op.tag.bg, addr, model_op.data, Columns);
          cell_known[addr] = 1'b1;
        end else begin
          model_write(addr, data_t'(background_word(model_op.tag.bg, addr, model_op.data, DataBits
                      )));
        end
      end else begin
        word_t fails;
        if (!model_op.repaired) begin
          fails = stored(addr) ^ background_word(model_op.tag.bg, addr, model_op.data, Columns);
          next_check = cell_known[addr];
        end else begin
          data_t data;
          data  = read_through(addr, model_repair, model_repair, next_check);
          data  = data ^ data_t'(background_word(model_op.tag.bg, addr, model_op.data, DataBits));
          fails = word_t'(data);
        end
        next_record = make_record(fails, model_op);
      end
    end
    if (model_op.last) begin
      next_record.last = 1'b1;
      next_record.mem = MemIdxWidth'(MemIndex);
      next_record.repaired = model_op.repaired;
    end
    if (!bist_sel && por_n && func_ce) begin
      addr = int'(func_addr);
      if (func_we) begin
        model_write(addr, func_wdata);
      end else begin
        data_t data;
        bit    known;
        next_pending = 1'b1;
        read_accept.delete();
        data = read_through(addr, model_repair, model_repair, known);
        read_accept.push_back(data);
        read_check = known;

        // A repair that lands at the next edge may steer the read data
        if (commit_sync && model_stage != model_repair) begin
          either_reads++;
          data = read_through(addr, model_stage, model_stage, known);
          read_accept.push_back(data);
          read_check = read_check && known;
          data = read_through(addr, model_repair, model_stage, known);
          read_accept.push_back(data);
          read_check = read_check && known;
        end
      end
    end
    read_pending = next_pending && por_n;

    // Advance the record pipe and the op register
    record_pipe[0] = record_pipe[1];
    record_pipe[1] = next_record;
    record_check[0] = record_check[1];
    record_check[1] = next_check;
    model_op = '0;
    if (op.mem == MemIdxWidth'(MemIndex)) begin
      model_op = op;
    end
    if (!rst_n) model_reset_bist();

    // Stage, synchronize the commit and load the repair
    if (por_n) begin
      if (commit_sync) model_repair = model_stage;
      commit_sync = commit_meta;
      commit_meta = commit;
      if (stage_we) model_stage = present(stage_data);
    end
  endtask

  always @(negedge clk) model_step();

  // Stimulus

  task automatic set_stuck(input int addr, input int col, input logic value);
    gen_macro.set_stuck(addr, col, value);
    stuck_mask[addr][col]  = 1'b1;
    stuck_value[addr][col] = value;
  endtask

  task automatic clear_faults();
    gen_macro.clear_stuck();
    for (int a = 0; a < Words; a++) begin
      stuck_mask[a]  = '0;
      stuck_value[a] = '0;
    end
  endtask

  task automatic poke(input int addr, input word_t value);
    gen_macro.poke(addr, value);
    cells[addr] = value;
    cell_known[addr] = 1'b1;
  endtask

  function automatic word_t random_word();
    word_t word;
    for (int c = 0; c < Columns; c++) word[c] = 1'($urandom());
    return word;
  endfunction

  function automatic data_t random_data();
    return data_t'(random_word());
  endfunction

  function automatic int random_addr();
    return int'($urandom_range(Words - 1));
  endfunction

  task automatic power_on_reset();
    por_n = 1'b0;
    rst_n = 1'b0;
    bist_sel = 1'b0;
    op = '0;
    stage_we = 1'b0;
    commit = 1'b0;
    func_ce = 1'b0;
    tick(3);
    por_n = 1'b1;
    rst_n = 1'b1;
  endtask

  task automatic func_write(input int addr, input data_t data);
    func_ce = 1'b1;
    func_we = 1'b1;
    func_addr = WordAddrWidth'(addr);
    func_wdata = data;
    tick();
    func_ce = 1'b0;
    func_wdata = random_data();
  endtask

  task automatic func_read(input int addr);
    func_ce = 1'b1;
    func_we = 1'b0;
    func_addr = WordAddrWidth'(addr);
    func_wdata = random_data();
    tick();
    func_ce = 1'b0;
  endtask

  // Read and compare with an explicit value in the next cycle
  task automatic func_read_expect(input int addr, input data_t expected, input string what);
    func_read(addr);
    if (func_rdata !== expected) begin
      fail($sformatf("%s: read of word %0d gave %h, expected %h", what, addr, func_rdata, expected
           ));
    end
  endtask

  function automatic kl_mbist_op_t make_op(
      input logic write, input logic data, input int addr, input kl_mbist_bg_e background,
      input logic repaired, input int element = 0, input int index = 0, input int mem = MemIndex);
    kl_mbist_op_t made;
    made = '0;
    made.valid = 1'b1;
    made.mem = MemIdxWidth'(mem);
    made.repaired = repaired;
    made.write = write;
    made.data = data;
    made.addr = AddrWidth'(addr);
    made.tag.bg = background;
    made.tag.element = ElemIdxWidth'(element);
    made.tag.op = OpIdxWidth'(index);
    return made;
  endfunction

  task automatic issue(input kl_mbist_op_t value);
    op = value;
    tick();
    op = '0;
  endtask

  task automatic issue_marker(input logic repaired, input int mem = MemIndex);
    kl_mbist_op_t marker;
    marker = '0;
    marker.last = 1'b1;
    marker.mem = MemIdxWidth'(mem);
    marker.repaired = repaired;
    issue(marker);
  endtask

  task automatic bist_begin();
    bist_sel = 1'b1;
    tick();
  endtask

  task automatic bist_end();
    tick(4);
    bist_sel = 1'b0;
    tick();
  endtask

  // One March C- pass over a range of words, then the pass-end marker
  task automatic march_pass(input logic repaired, input kl_mbist_bg_e background, input int base,
                            input int count);
    for (int e = 0; e < int'(builtin_length(ProgMarchCm)); e++) begin
      kl_mbist_elem_t element;
      element = builtin_element(ProgMarchCm, ElemIdxWidth'(e));
      for (int w = 0; w < count; w++) begin
        int addr;
        addr = element.down ? base + count - 1 - w : base + w;
        for (int k = 0; k < int'(element.count); k++) begin
          issue(make_op(element.ops[k].write, element.ops[k].data, addr, background, repaired, e, k
                ));
        end
      end
    end
    issue_marker(repaired);
  endtask

  task automatic stage(input kl_mbist_repair_t value);
    stage_we   = 1'b1;
    stage_data = value;
    tick();
    stage_we   = 1'b0;
    stage_data = kl_mbist_repair_t'({$urandom(), $urandom(), $urandom()});
  endtask

  task automatic pulse_commit();
    commit = 1'b1;
    tick();
    commit = 1'b0;
  endtask

  // Stage, commit and wait until the repair register holds the value
  task automatic load_repair(input kl_mbist_repair_t value);
    stage(value);
    pulse_commit();
    tick(2);
    if (repair !== present(value)) begin
      fail($sformatf("repair_o is %h after a load of %h", repair, value));
    end
  endtask

  function automatic kl_mbist_repair_t make_repair(input int first, input int second,
                                                   input logic row0_valid, input int row0,
                                                   input logic row1_valid, input int row1);
    kl_mbist_repair_t value;
    value = '0;
    value.cols[0] = ColWidth'(first);
    value.cols[1] = ColWidth'(second);
    value.rows[0].valid = row0_valid;
    value.rows[0].addr = AddrWidth'(row0);
    value.rows[1].valid = row1_valid;
    value.rows[1].addr = AddrWidth'(row1);
    return present(value);
  endfunction

  // Random legal repair
  function automatic kl_mbist_repair_t random_repair();
    int first;
    int second;
    first  = int'($urandom_range(Columns - 2));
    second = int'($urandom_range(Columns - 1, first + 1));
    if (SpareIos == 1) first = int'($urandom_range(Columns - 1));
    return make_repair(first, second, 1'($urandom()), random_addr(), 1'($urandom()), random_addr());
  endfunction

  // Sample the record log between two cycles
  function automatic int count_records(input int from, input int upto, input int addr = -1);
    int found;
    found = 0;
    foreach (record_log[k]) begin
      if (record_cycles[k] >= from && record_cycles[k] <= upto && record_log[k].valid &&
          (addr < 0 || int'(record_log[k].addr) == addr)) begin
        found++;
      end
    end
    return found;
  endfunction

  // Cases

  int    case_errors;
  string case_name;

  task automatic close_case();
    if (case_name == "") return;
    if (errors == case_errors) begin
      passed_o++;
      $display("%s: PASS %s", Name, case_name);
    end else begin
      failed_o++;
      $display("%s: FAIL %s", Name, case_name);
    end
    case_name = "";
  endtask

  task automatic open_case(input string name);
    close_case();
    case_name   = name;
    case_errors = errors;
    $display("%s: %s", Name, name);
    $fflush();
  endtask

  task automatic test_power_on();
    int unsigned baseline;
    open_case("power-on reset, default repair and busy");
    por_n = 1'b0;
    rst_n = 1'b0;
    func_ce = 1'b1;
    func_we = 1'b1;
    func_addr = '0;
    tick();
    if (busy !== 1'b1) fail("busy_o low in reset");
    if (repair !== reset_repair()) fail("repair_o is not the reset repair");
    baseline = gen_macro.accesses();
    tick(2);
    if (gen_macro.accesses() != baseline) fail("the macro was accessed in reset");
    por_n   = 1'b1;
    rst_n   = 1'b1;
    func_ce = 1'b0;
    #1;
    if (busy !== 1'b0) fail("busy_o high after the reset");
    func_write(1, random_data());
    if (gen_macro.accesses() != baseline + 1) fail("first access after the reset not taken");
  endtask

  task automatic test_functional();
    data_t data;
    int    addr;
    open_case("functional writes and reads with the reset repair");
    for (int k = 0; k < 40; k++) begin
      addr = random_addr();
      data = random_data();
      func_write(addr, data);
      if (gen_macro.peek(addr) !== word_t'(data)) begin
        fail($sformatf("word %0d holds %h after a write of %h", addr, gen_macro.peek(addr), data));
      end
      func_read_expect(addr, data, "reset repair");
      tick(k % 3);
    end
    // Back-to-back traffic, checked by the model
    for (int k = 0; k < 300; k++) begin
      func_ce = 1'($urandom());
      func_we = 1'($urandom());
      func_addr = WordAddrWidth'(random_addr());
      func_wdata = random_data();
      tick();
    end
    func_ce = 1'b0;
    tick(2);
  endtask

  task automatic test_busy();
    int    addr;
    data_t old_data;
    int unsigned baseline;
    open_case("busy refusal and zero read data");
    addr = random_addr();
    old_data = random_data();
    func_write(addr, old_data);

    // The access in the cycle baseline busy rises is taken
    func_ce   = 1'b1;
    func_we   = 1'b0;
    func_addr = WordAddrWidth'(addr);
    tick();
    bist_sel = 1'b1;
    func_we = 1'b1;
    func_wdata = ~old_data;
    baseline = gen_macro.accesses();
    #1;
    if (func_rdata !== old_data) fail("read before busy rose lost its data");
    if (busy !== 1'b1) fail("busy_o low with bist_sel_i high");

    // Accesses while busy have no effect
    tick();
    func_we = 1'b0;
    tick();
    if (func_rdata !== '0) fail("refused read returned data");
    func_ce = 1'b0;
    tick(3);
    if (gen_macro.accesses() != baseline) fail("a refused access reached the macro");

    // The access in the cycle busy falls is taken
    bist_sel = 1'b0;
    func_ce  = 1'b1;
    func_we  = 1'b0;
    tick();
    func_ce = 1'b0;
    if (func_rdata !== old_data) fail("read in the cycle busy fell not taken or data changed");
    tick(2);
  endtask

  task automatic test_raw_backgrounds();
    open_case("raw writes of every background");
    bist_begin();
    for (int b = 0; b < NumBackgrounds; b++) begin
      for (int d = 0; d < 2; d++) begin
        for (int a = 0; a < 4; a++) begin
          int addr;
          addr = (a < 2) ? a : Words - 4 + a;
          issue(make_op(1'b1, 1'(d), addr, kl_mbist_bg_e'(b), 1'b0));
          tick();
          if (gen_macro.peek(
                  addr
              ) !== background_word(
                  kl_mbist_bg_e'(b), addr, 1'(d), Columns
              )) begin
            fail($sformatf(
                 "background %0d data %0d word %0d holds %h", b, d, addr, gen_macro.peek(addr)));
          end
          issue(make_op(1'b0, 1'(d), addr, kl_mbist_bg_e'(b), 1'b0));
        end
      end
    end
    bist_end();
  endtask

  // Read one word and find its record exactly three cycles later
  task automatic check_one_read(input int addr, input int count, input int col0, input int col1);
    int issued;
    int found;
    issued = cycle;
    issue(make_op(1'b0, 1'b0, addr, BgSolid, 1'b0, 5, 0));
    tick(4);
    found = 0;
    foreach (record_log[k]) begin
      if (record_cycles[k] > issued && record_log[k].valid) begin
        found++;
        if (record_cycles[k] != issued + OpToRecord) begin
          fail($sformatf("record in cycle %0d for an op in %0d", record_cycles[k], issued));
        end
        if (int'(record_log[k].count) != count || int'(record_log[k].col0) != col0 ||
            int'(record_log[k].col1) != col1 || int'(record_log[k].addr) != addr ||
            int'(record_log[k].mem) != int'(MemIndex) || record_log[k].repaired) begin
          fail($sformatf(
               "record %h, expected count %0d col0 %0d col1 %0d", record_log[k], count, col0, col1
               ));
        end
      end
    end
    if (count != 0 && found != 1) fail($sformatf("%0d records for one failing read", found));
    if (count == 0 && found != 0) fail("record for a passing read");
  endtask

  task automatic test_record_fields();
    int addr;
    open_case("record fields and latency");
    addr = Words / 2 + 1;
    clear_faults();
    bist_begin();
    issue(make_op(1'b1, 1'b0, addr, BgSolid, 1'b0));
    check_one_read(addr, 0, 0, 0);
    set_stuck(addr, 5, 1'b1);
    check_one_read(addr, 1, 5, 5);
    clear_faults();
    set_stuck(addr, 0, 1'b1);
    set_stuck(addr, Columns - 1, 1'b1);
    check_one_read(addr, 2, 0, Columns - 1);
    clear_faults();
    set_stuck(addr, 3, 1'b1);
    set_stuck(addr, 7, 1'b1);
    set_stuck(addr, 9, 1'b1);
    check_one_read(addr, 3, 3, 7);
    clear_faults();
    for (int c = 1; c < Columns; c += 2) set_stuck(addr, c, 1'b1);
    check_one_read(addr, 3, 1, 3);
    clear_faults();
    set_stuck(addr, Columns - 1, 1'b1);
    check_one_read(addr, 1, Columns - 1, Columns - 1);
    clear_faults();
    bist_end();
  endtask

  task automatic test_marker();
    int issued;
    int unsigned baseline;
    open_case("pass-end marker and ops of other memories");
    bist_begin();
    issued = cycle;
    issue_marker(1'b0);
    tick(4);
    if (markers_seen != 1) fail($sformatf("%0d markers returned", markers_seen));
    foreach (record_log[k]) begin
      if (record_log[k].last && record_cycles[k] != issued + OpToRecord) begin
        fail($sformatf("marker returned in cycle %0d for %0d", record_cycles[k], issued));
      end
      if (record_log[k].last && (record_log[k].valid || int'(record_log[k].mem) != int'(MemIndex))) begin
        fail($sformatf("marker record %h", record_log[k]));
      end
    end

    // A marker and ops of another memory leave no trace
    baseline = gen_macro.accesses();
    issue_marker(1'b0, (MemIndex + 1) % MaxMems);
    for (int k = 0; k < 8; k++) begin
      issue(make_op(
            1'(k % 2),
            1'b1,
            random_addr(),
            BgChecker,
            1'(k / 4),
            0,
            0,
            (MemIndex + 1 + k % 7) % MaxMems
            ));
    end
    tick(4);
    if (markers_seen != 1) fail("marker of another memory returned");
    if (gen_macro.accesses() != baseline) fail("an op of another memory reached the macro");
    bist_end();
  endtask

  // Stick a few cells in a range, including the edge columns and the spares
  task automatic add_random_faults(input int base, input int count, input int faults);
    for (int k = 0; k < faults; k++) begin
      int col;
      case (k % 4)
        0: col = 0;
        1: col = Columns - 1;
        default: col = int'($urandom_range(Columns - 1));
      endcase
      set_stuck(base + int'($urandom_range(count - 1)), col, 1'($urandom()));
    end
  endtask

  task automatic test_raw_march();
    int baseline;
    open_case("raw March C- with stuck cells");
    clear_faults();
    add_random_faults(0, MarchWords, 24);
    // Several faults in one word give count 3 and the two lowest columns
    for (int c = 2; c < Columns; c += 5) set_stuck(MarchWords / 3, c, 1'b0);
    baseline = records_seen;
    bist_begin();
    for (int b = 0; b < NumBackgrounds; b++) begin
      march_pass(1'b0, kl_mbist_bg_e'(b), 0, MarchWords);
    end
    if (Words > MarchWords) begin
      set_stuck(Words - 1, Columns / 2, 1'b1);
      march_pass(1'b0, BgChecker, Words - 16, 16);
    end
    bist_end();
    if (records_seen == baseline) fail("no record from a faulty memory");
    $display("%s: %0d records", Name, records_seen - baseline);
    clear_faults();
  endtask

  task automatic test_steering_pairs();
    int pairs;
    open_case("steering over many removed column pairs");
    pairs = 0;
    clear_faults();
    for (int first = 0; first < Columns; first++) begin
      for (int n = 0; n < Columns; n++) begin
        int second;
        int addr;
        data_t data;
        word_t word;
        kl_mbist_repair_t value;
        if (SpareIos == 2) begin
          if (first == Columns - 1) break;
          if (PairsPerFirst >= Columns) begin
            second = first + 1 + n;
            if (second >= Columns) break;
          end else begin
            if (n >= int'(PairsPerFirst)) break;
            second = (n == 0) ?
                first + 1 : (n == 1) ? Columns - 1 : int'($urandom_range(Columns - 1, first + 1));
          end
        end else begin
          if (n > 0) break;
          second = 0;
        end
        value = make_repair(first, second, 1'b0, 0, 1'b0, 0);
        load_repair(value);
        pairs++;

        // Write steering: every data bit lands in its column
        addr = random_addr();
        data = random_data();
        func_write(addr, data);
        word = gen_macro.peek(addr);
        if (word !== steer_write(data, value)) begin
          fail($sformatf("removed %0d %0d: word %h for data %h", first, second, word, data));
        end
        for (int i = 0; i < DataBits; i++) begin
          if (word[column_of(i, value)] !== data[i]) begin
            fail($sformatf(
                 "removed %0d %0d: bit %0d not in column %0d", first, second, i, column_of(i, value)
                 ));
          end
        end

        // Read steering, checked by the model
        poke(addr, random_word());
        func_read(addr);
      end
      if (SpareIos == 0) break;
    end
    $display("%s: %0d column pairs", Name, pairs);
    tick();
  endtask

  task automatic test_removed_invisible();
    open_case("faults in removed columns are invisible in repaired mode");
    for (int trial = 0; trial < 4; trial++) begin
      kl_mbist_repair_t value;
      int               baseline;
      int               victim;
      int               column;
      clear_faults();
      value = random_repair();
      value.rows[0].valid = 1'b0;
      value.rows[1].valid = 1'b0;
      if (trial == 0) value = make_repair(0, 1, 1'b0, 0, 1'b0, 0);
      if (trial == 1) value = make_repair(Columns - 2, Columns - 1, 1'b0, 0, 1'b0, 0);
      if (SpareIos == 1 && trial == 1) value = make_repair(Columns - 1, 0, 1'b0, 0, 1'b0, 0);
      load_repair(value);
      for (int a = 0; a < MarchWords; a++) begin
        for (int k = 0; k < int'(SpareIos); k++) set_stuck(a, removed(value, k), 1'(a + k));
      end
      baseline = records_seen;
      bist_begin();
      march_pass(1'b1, BgSolid, 0, MarchWords);
      march_pass(1'b1, BgChecker, 0, MarchWords);
      bist_end();
      if (records_seen != baseline) fail("a fault in a removed column gave a record");

      // A kept column shows up under its data bit index
      victim = random_addr() % MarchWords;
      column = column_of(int'($urandom_range(DataBits - 1)), value);
      set_stuck(victim, column, 1'b1);
      baseline = cycle;
      bist_begin();
      march_pass(1'b1, BgColumn, 0, MarchWords);
      bist_end();
      if (count_records(baseline, cycle, victim) == 0) fail("a fault in a kept column was missed");
      foreach (record_log[k]) begin
        if (record_cycles[k] > baseline && record_log[k].valid &&
            int'(record_log[k].col0) != bit_of(
                column, value
            )) begin
          fail($sformatf("column %0d reported as %0d", column, record_log[k].col0));
        end
      end
    end
    clear_faults();
  endtask

  task automatic test_spare_functional();
    int               row0;
    int               row1;
    int               shared;
    data_t            data0;
    data_t            data1;
    data_t            data_shared;
    data_t            data_plain;
    kl_mbist_repair_t value;
    open_case("spare rows on the functional path");
    clear_faults();
    row0   = 3;
    row1   = Words - 2;
    shared = Words / 2;
    value  = make_repair(1, Columns - 1, 1'b1, row0, 1'b1, row1);
    load_repair(value);
    for (int c = 0; c < Columns; c += 3) begin
      set_stuck(row0, c, 1'(c / 3));
      set_stuck(row1, c, 1'(c / 3 + 1));
    end
    data0 = random_data();
    data1 = random_data();
    func_write(row0, data0);
    if (gen_macro.peek(row0) !== steer_write(data0, value)) fail("macro not written with the row");
    func_write(row1, data1);
    if (SpareRows >= 1) func_read_expect(row0, data0, "spare row 0");
    if (SpareRows >= 2) func_read_expect(row1, data1, "spare row 1");
    if (SpareRows == 0) func_read(row0);

    // Row 0 wins when both rows hold one address
    if (SpareRows >= 2) begin
      load_repair(make_repair(1, Columns - 1, 1'b1, shared, 1'b1, shared));
      data_shared = random_data();
      func_write(shared, data_shared);
      func_read_expect(shared, data_shared, "shared row");
      load_repair(make_repair(1, Columns - 1, 1'b0, shared, 1'b1, shared));
      func_read_expect(shared, data1, "row 1 untouched by a row 0 write");
    end else begin
      data_shared = data0;
    end

    // An invalid row entry does not match
    load_repair(make_repair(1, Columns - 1, 1'b0, row0, 1'b0, row1));
    clear_faults();
    data_plain = random_data();
    func_write(row0, data_plain);
    func_read_expect(row0, data_plain, "invalid row entry");
    if (SpareRows >= 1) begin
      load_repair(make_repair(1, Columns - 1, 1'b1, row0, 1'b0, row1));
      func_read_expect(row0, data_shared, "spare row kept its word");
    end

    // Random traffic over the repaired words, checked by the model
    load_repair(make_repair(1, Columns - 1, 1'b1, row0, 1'b1, row1));
    for (int c = 0; c < Columns; c += 5) set_stuck(row1, c, 1'b1);
    for (int k = 0; k < 200; k++) begin
      func_ce = 1'($urandom());
      func_we = 1'($urandom());
      func_addr = WordAddrWidth'((k % 3 == 0) ? row0 : (k % 3 == 1) ? row1 : random_addr());
      func_wdata = random_data();
      tick();
    end
    func_ce = 1'b0;
    tick(2);
    clear_faults();
  endtask

  task automatic test_spare_bist();
    int row0;
    int row1;
    int other;
    int baseline;
    kl_mbist_repair_t value;
    open_case("spare rows on the BIST path");
    clear_faults();
    row0 = 5;
    row1 = MarchWords - 3;
    other = MarchWords / 2;
    value = random_repair();
    value.rows[0] = '{valid: 1'b1, addr: AddrWidth'(row0)};
    value.rows[1] = '{valid: 1'b1, addr: AddrWidth'(row1)};
    value = present(value);
    load_repair(value);
    for (int c = 0; c < Columns; c += 2) begin
      set_stuck(row0, c, 1'b1);
      if (SpareRows >= 2) set_stuck(row1, (c + 1 < Columns) ? c + 1 : c, 1'b0);
    end
    set_stuck(other, column_of(0, value), 1'b1);
    baseline = cycle;
    bist_begin();
    march_pass(1'b1, BgSolid, 0, MarchWords);
    march_pass(1'b1, BgRow, 0, MarchWords);
    bist_end();
    if (SpareRows >= 1 && count_records(baseline, cycle, row0) != 0) fail("spare row 0 not used");
    if (SpareRows >= 2 && count_records(baseline, cycle, row1) != 0) fail("spare row 1 not used");
    if (SpareRows == 0 && count_records(baseline, cycle, row0) == 0)
      fail("fault hidden without rows");
    if (count_records(baseline, cycle, other) == 0) fail("fault outside the rows missed");

    // A raw write leaves the spare row alone
    bist_begin();
    issue(make_op(1'b1, 1'b1, row0, BgSolid, 1'b0));
    bist_end();
    func_read(row0);
    clear_faults();
  endtask

  task automatic test_stage_commit();
    kl_mbist_repair_t old_value;
    kl_mbist_repair_t new_value;
    kl_mbist_repair_t garbage;
    int               committed;
    open_case("stage and commit timing");
    old_value = repair;
    for (int wait_cycles = 0; wait_cycles < 4; wait_cycles++) begin
      new_value = random_repair();
      stage(new_value);
      tick(wait_cycles);
      commit = 1'b1;
      committed = cycle;
      tick();
      commit = 1'b0;
      while (cycle < committed + 3) begin
        if (repair !== old_value)
          fail($sformatf("repair changed %0d cycles after commit", cycle - committed));
        tick();
      end
      if (repair !== present(new_value)) fail("repair not loaded three edges after commit");
      old_value = repair;
      tick(2);
    end

    // The last staged value counts, and staging alone changes nothing
    stage(random_repair());
    new_value = random_repair();
    stage(new_value);
    tick(8);
    if (repair !== old_value) fail("staging changed the repair");
    load_repair(new_value);
    old_value = repair;

    // Entries beyond the spares stay zero
    garbage = '1;
    garbage.cols[0] = ColWidth'(Columns - 2);
    garbage.cols[1] = ColWidth'(Columns - 1);
    garbage.rows[0].addr = AddrWidth'(Words - 1);
    garbage.rows[1].addr = AddrWidth'(Words - 1);
    load_repair(garbage);
    for (int r = int'(SpareRows); r < MaxSpareRows; r++) begin
      if (repair.rows[r] !== '0) fail($sformatf("absent row %0d is %h", r, repair.rows[r]));
    end
    for (int k = int'(SpareIos); k < MaxSpareIos; k++) begin
      if (repair.cols[k] !== '0) fail($sformatf("absent column %0d is %h", k, repair.cols[k]));
    end
    load_repair(reset_repair());
  endtask

  // BIST reset in each cycle around a commit at cycle y
  task automatic test_reset_around_commit();
    open_case("rst_ni around a commit keeps the old or the new repair");
    for (int offset = -4; offset <= 3; offset++) begin
      kl_mbist_repair_t old_value;
      kl_mbist_repair_t new_value;
      int               stage_at;
      int               commit_at;
      int               reset_at;
      bit               reset_seen;
      old_value = repair;
      new_value = random_repair();
      // Memories without spares have one repair value only
      for (int k = 0; k < 20 && present(new_value) == old_value; k++) new_value = random_repair();
      stage_at   = cycle + 1;
      commit_at  = stage_at + 3;
      reset_at   = commit_at + offset;
      reset_seen = 1'b0;
      while (cycle < commit_at + 8) begin
        tick();
        rst_n = !(cycle == reset_at || cycle == reset_at + 1);
        if (!rst_n) reset_seen = 1'b1;
        stage_we = rst_n && !reset_seen && cycle == stage_at;
        stage_data = new_value;
        commit = rst_n && !reset_seen && cycle == commit_at;
        #1;
        if (repair !== old_value && repair !== present(new_value)) fail("repair is neither value");
      end
      commit   = 1'b0;
      stage_we = 1'b0;
      tick();
      if (offset >= 1 && repair !== present(new_value)) begin
        fail($sformatf("reset %0d cycles after the commit lost the repair", offset));
      end
      if (offset <= 0 && repair !== old_value) begin
        fail($sformatf("reset %0d cycles before the commit let the repair through", -offset));
      end
    end
    load_repair(reset_repair());
  endtask

  task automatic test_traffic_through_reset();
    int               row;
    data_t            data;
    kl_mbist_repair_t value;
    open_case("functional traffic on a repaired word through rst_ni");
    clear_faults();
    row   = Words - 5;
    value = make_repair(2, Columns - 3, 1'b1, row, 1'b0, 0);
    load_repair(value);
    for (int c = 0; c < Columns; c += 4) set_stuck(row, c, 1'b1);
    data = random_data();
    func_write(row, data);
    for (int k = 0; k < 40; k++) begin
      if (k == 12) rst_n = 1'b0;
      if (k == 19) rst_n = 1'b1;
      if (k % 5 == 4) begin
        data = random_data();
        func_write(row, data);
      end else begin
        func_read_expect(row, (SpareRows > 0) ? data : steer_read(stored(row), value), $sformatf(
                         "access %0d", k));
      end
    end
    clear_faults();
    load_repair(reset_repair());
  endtask

  task automatic test_traffic_across_load();
    open_case("functional reads across repair loads");
    for (int k = 0; k < 24; k++) begin
      kl_mbist_repair_t value;
      for (int w = 0; w < 4; w++) func_write(w, random_data());
      value = random_repair();
      value.rows[0].addr = AddrWidth'(k % 4);
      stage(value);
      commit = 1'b1;
      for (int c = 0; c < 6; c++) begin
        func_read((c + k) % 4);
        commit = 1'b0;
      end
    end
    $display("%s: %0d reads across a load", Name, either_reads);
    load_repair(reset_repair());
  endtask

  task automatic test_random_bist();
    int baseline;
    open_case("random BIST stream over raw and repaired mode");
    clear_faults();
    add_random_faults(0, MarchWords, 16);
    load_repair(random_repair());
    baseline = records_seen;
    bist_begin();
    for (int k = 0; k < int'(MarchWords); k++) begin
      issue(make_op(1'b1, 1'($urandom()), k, kl_mbist_bg_e'($urandom_range(3)), 1'($urandom())));
    end
    for (int k = 0; k < 3000; k++) begin
      case ($urandom_range(
          9
      ))
        0: tick();
        1: issue_marker(1'($urandom()));
        2:
        issue(make_op(
              1'($urandom()),
              1'($urandom()),
              random_addr(),
              BgSolid,
              1'b0,
              0,
              0,
              (MemIndex + 2) % MaxMems
              ));
        default:
        issue(make_op(
              1'($urandom()),
              1'($urandom()),
              int'($urandom_range(
                  MarchWords - 1
              )),
              kl_mbist_bg_e'($urandom_range(
                  3
              )),
              1'($urandom()),
              int'($urandom_range(
                  15
              )),
              int'($urandom_range(
                  7))
              ));
      endcase
    end
    bist_end();
    $display("%s: %0d records", Name, records_seen - baseline);
    clear_faults();
    load_repair(reset_repair());
  endtask

  task automatic test_por_clears_repair();
    open_case("por_ni returns the reset repair");
    load_repair(random_repair());
    por_n = 1'b0;
    rst_n = 1'b0;
    #1;
    if (repair !== reset_repair()) fail("repair not cleared at once");
    if (busy !== 1'b1) fail("busy_o low in reset");
    tick(2);
    por_n = 1'b1;
    rst_n = 1'b1;
    tick(2);
    if (repair !== reset_repair()) fail("repair not the reset value after the reset");
  endtask

  initial begin
    done_o = 1'b0;
    passed_o = 0;
    failed_o = 0;
    errors = 0;
    case_name = "";
    cycle = 0;
    records_seen = 0;
    markers_seen = 0;
    either_reads = 0;
    rst_n = 1'b0;
    por_n = 1'b0;
    op = '0;
    bist_sel = 1'b0;
    stage_we = 1'b0;
    stage_data = '0;
    commit = 1'b0;
    func_ce = 1'b0;
    func_we = 1'b0;
    func_addr = '0;
    func_wdata = '0;
    for (int a = 0; a < Words; a++) begin
      cell_known[a]  = 1'b0;
      stuck_mask[a]  = '0;
      stuck_value[a] = '0;
    end
    for (int r = 0; r < MaxSpareRows; r++) spare_known[r] = 1'b0;
    model_reset_func();
    model_reset_bist();

    wait (start_i);
    tick();
    test_power_on();
    test_functional();
    test_busy();
    test_raw_backgrounds();
    test_record_fields();
    test_marker();
    test_raw_march();
    test_steering_pairs();
    test_removed_invisible();
    test_spare_functional();
    test_spare_bist();
    test_stage_commit();
    test_reset_around_commit();
    test_traffic_through_reset();
    test_traffic_across_load();
    test_random_bist();
    test_por_clears_repair();
    tick(4);
    close_case();
    done_o = 1'b1;
  end

endmodule
