// Memory BIST register block

`include "kl_assert.svh"

module kl_mbist_regs
  import kl_mbist_pkg::*;
#(
    parameter int unsigned                  NumMems  = RefNumMems,
    parameter kl_mbist_geom_t [MaxMems-1:0] Geometry = RefGeometry
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [ApbAddrWidth-1:0] paddr_i,
    input  logic [ApbDataWidth-1:0] pwdata_i,
    output logic [ApbDataWidth-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,
    output logic                    irq_o,

    // Configuration
    output kl_mbist_cfg_t                    cfg_o,
    output kl_mbist_elem_t [MaxElements-1:0] program_o,

    // Run control
    output logic apb_start_o,
    output logic apb_abort_o,

    // APB repair writes
    output logic                               repair_req_o,
    output logic             [MemIdxWidth-1:0] repair_mem_o,
    output kl_mbist_repair_t                   repair_data_o,
    input  logic                               repair_done_i,
    input  kl_mbist_repair_t [    MaxMems-1:0] repair_i,

    // Run status
    input logic                               busy_i,
    input logic                               done_i,
    input logic                               pass_i,
    input logic             [MemIdxWidth-1:0] mem_i,
    input logic             [            2:0] step_i,
    input logic                               run_start_i,
    input logic                               done_event_i,
    input kl_mbist_errors_t                   errors_i,

    // Results
    input logic             [MemIdxWidth-1:0] result_mem_i,
    input kl_mbist_result_t                   result_i,
    input logic                               result_verdict_we_i,
    input logic                               result_status_we_i,

    // Fail count and capture
    input logic           [FailCountWidth-1:0] fail_count_i,
    input logic                                capture_valid_i,
    input kl_mbist_fail_t                      capture_i
);

  // Address decode
  localparam int unsigned WordLsb = 2;
  localparam int unsigned WordAddrWidth = ApbAddrWidth - WordLsb;
  localparam int unsigned NamedWidth = 4;
  localparam int unsigned NamedCount = 2 ** NamedWidth;
  localparam int unsigned RegSpaceWidth = NamedWidth + 1;
  localparam int unsigned WindowRegWidth = $clog2(MemStride / 4);
  localparam int unsigned WindowRegCount = 2 ** WindowRegWidth;
  localparam int unsigned WindowLsb = WindowRegWidth + MemIdxWidth;
  localparam logic [WordAddrWidth-WindowLsb-1:0] WindowTag =
      RegMemBase[ApbAddrWidth-1:WordLsb+WindowLsb];

  // Register word numbers
  localparam int unsigned WordId = int'(RegId[WordLsb+:NamedWidth]);
  localparam int unsigned WordCtrl = int'(RegCtrl[WordLsb+:NamedWidth]);
  localparam int unsigned WordStatus = int'(RegStatus[WordLsb+:NamedWidth]);
  localparam int unsigned WordIrqEnable = int'(RegIrqEnable[WordLsb+:NamedWidth]);
  localparam int unsigned WordIrqStatus = int'(RegIrqStatus[WordLsb+:NamedWidth]);
  localparam int unsigned WordError = int'(RegError[WordLsb+:NamedWidth]);
  localparam int unsigned WordMemSelect = int'(RegMemSelect[WordLsb+:NamedWidth]);
  localparam int unsigned WordMode = int'(RegMode[WordLsb+:NamedWidth]);
  localparam int unsigned WordPauseCycles = int'(RegPauseCycles[WordLsb+:NamedWidth]);
  localparam int unsigned WordTimeout = int'(RegTimeout[WordLsb+:NamedWidth]);
  localparam int unsigned WordProgLength = int'(RegProgLength[WordLsb+:NamedWidth]);
  localparam int unsigned WordFailIndex = int'(RegFailIndex[WordLsb+:NamedWidth]);
  localparam int unsigned WordFailCount = int'(RegFailCount[WordLsb+:NamedWidth]);
  localparam int unsigned WordCaptureAddr = int'(RegCaptureAddr[WordLsb+:NamedWidth]);
  localparam int unsigned WordCaptureCols = int'(RegCaptureCols[WordLsb+:NamedWidth]);
  localparam int unsigned WordCaptureTag = int'(RegCaptureTag[WordLsb+:NamedWidth]);

  localparam int unsigned WinResult = int'(MemResult[WordLsb+:WindowRegWidth]);
  localparam int unsigned WinSolRow0 = int'(MemSolRow0[WordLsb+:WindowRegWidth]);
  localparam int unsigned WinSolRow1 = int'(MemSolRow1[WordLsb+:WindowRegWidth]);
  localparam int unsigned WinSolCols = int'(MemSolCols[WordLsb+:WindowRegWidth]);
  localparam int unsigned WinRepRow0 = int'(MemRepRow0[WordLsb+:WindowRegWidth]);
  localparam int unsigned WinRepRow1 = int'(MemRepRow1[WordLsb+:WindowRegWidth]);
  localparam int unsigned WinRepCols = int'(MemRepCols[WordLsb+:WindowRegWidth]);
  localparam int unsigned WinGeometry = int'(MemGeometry[WordLsb+:WindowRegWidth]);

  // Register access types
  localparam logic [NamedCount-1:0] ReadOnlyWords = NamedCount'(
      (1 << WordId) | (1 << WordStatus) | (1 << WordFailCount) | (1 << WordCaptureAddr)
      | (1 << WordCaptureCols) | (1 << WordCaptureTag));
  localparam logic [NamedCount-1:0] ConfigWords = NamedCount'(
      (1 << WordMemSelect) | (1 << WordMode) | (1 << WordPauseCycles) | (1 << WordTimeout)
      | (1 << WordProgLength) | (1 << WordFailIndex));
  localparam logic [WindowRegCount-1:0] RepairRegs = WindowRegCount'(
      (1 << WinRepRow0) | (1 << WinRepRow1) | (1 << WinRepCols));

  // Register fields
  localparam int unsigned CtrlStart = 0;
  localparam int unsigned CtrlAbort = 1;
  localparam int unsigned IrqDone = 0;
  localparam int unsigned IrqError = 1;
  localparam int unsigned IrqWidth = 2;
  localparam int unsigned StepWidth = 3;

  localparam logic [MaxMems-1:0] PresentMems = MaxMems'((1 << NumMems) - 1);

  typedef struct packed {
    logic [20:0]            reserved_step;
    logic [StepWidth-1:0]   step;
    logic                   reserved_mem;
    logic [MemIdxWidth-1:0] mem;
    logic                   reserved_pass;
    logic                   pass;
    logic                   done;
    logic                   busy;
  } status_reg_t;

  typedef struct packed {
    logic [20:0]               reserved_flags;
    logic                      early_stop;
    logic                      verify_en;
    logic                      repair_en;
    logic [NumBackgrounds-1:0] bg_mask;
    logic                      reserved_prog;
    kl_mbist_prog_e            prog;
  } mode_reg_t;

  typedef struct packed {
    logic                   valid;
    logic [10:0]            reserved_valid;
    logic                   repaired;
    logic [MemIdxWidth-1:0] mem;
    logic [AddrWidth-1:0]   addr;
  } capture_addr_reg_t;

  typedef struct packed {
    logic [1:0]          reserved_count;
    logic [1:0]          count;
    logic [2:0]          reserved_col1;
    logic [ColWidth-1:0] col1;
    logic [6:0]          reserved_col0;
    logic [ColWidth-1:0] col0;
  } cols_reg_t;

  typedef struct packed {
    logic [21:0]             reserved_bg;
    kl_mbist_bg_e            bg;
    logic [ElemIdxWidth-1:0] element;
    logic                    reserved_op;
    logic [OpIdxWidth-1:0]   op;
  } capture_tag_reg_t;

  typedef struct packed {
    logic [17:0]       reserved_ios;
    logic [1:0]        ios_used;
    logic [1:0]        reserved_rows;
    logic [1:0]        rows_used;
    logic [1:0]        reserved_verdict;
    kl_mbist_verdict_e verdict;
    logic              reserved_status;
    kl_mbist_status_e  status;
  } result_reg_t;

  typedef struct packed {
    logic                 valid;
    logic [14:0]          reserved_addr;
    logic [AddrWidth-1:0] addr;
  } row_reg_t;

  typedef struct packed {
    logic [1:0]            reserved_ios;
    logic [SpareWidth-1:0] spare_ios;
    logic [SpareWidth-1:0] spare_rows;
    logic                  reserved_col;
    logic [ColWidth-1:0]   last_col;
    logic [AddrWidth-1:0]  last_addr;
  } geometry_reg_t;

  // Register a spare row or the removed columns for reading
  function automatic logic [ApbDataWidth-1:0] row_word(input kl_mbist_row_t row,
                                                       input logic present);
    row_reg_t value;
    value = '0;
    if (present) begin
      value.valid = row.valid;
      value.addr  = row.addr;
    end
    return value;
  endfunction

  function automatic logic [ApbDataWidth-1:0] cols_word(
      input logic [MaxSpareIos-1:0][ColWidth-1:0] cols, input logic [SpareWidth-1:0] spare_ios);
    cols_reg_t value;
    value = '0;
    if (spare_ios >= SpareWidth'(1)) value.col0 = cols[0];
    if (spare_ios >= SpareWidth'(2)) value.col1 = cols[1];
    return value;
  endfunction

  // Falling-edge request
  logic                                   psel_q;
  logic                                   penable_q;
  logic                                   pwrite_q;
  logic              [ WordAddrWidth-1:0] word_addr;
  logic              [ WordAddrWidth-1:0] word_addr_q;
  logic              [  ApbDataWidth-1:0] pwdata_q;
  logic                                   unused_byte_addr;
  logic                                   unused_capture;

  // Access decode
  logic                                   setup;
  logic                                   write;
  logic              [    NamedWidth-1:0] named_index;
  logic              [  ElemIdxWidth-1:0] prog_index;
  logic              [   MemIdxWidth-1:0] window_mem;
  logic              [WindowRegWidth-1:0] window_reg;
  logic                                   in_reg_space;
  logic                                   in_named;
  logic                                   in_prog;
  logic                                   in_window;
  logic              [    NamedCount-1:0] named_select;
  logic                                   named_read_only;
  logic                                   named_config;
  logic                                   window_read_only;
  logic                                   window_repair;
  logic                                   ctrl_write;
  logic                                   start_write;
  logic                                   access_error;
  logic                                   write_en;
  logic              [    NamedCount-1:0] named_write;
  logic                                   prog_write;

  // Read data
  logic              [  ApbDataWidth-1:0] named_value       [NamedCount];
  logic              [  ApbDataWidth-1:0] window_value      [   MaxMems] [WindowRegCount];
  logic              [  ApbDataWidth-1:0] read_value;
  status_reg_t                            status_word;
  mode_reg_t                              mode_word;
  capture_addr_reg_t                      capture_addr_word;
  cols_reg_t                              capture_cols_word;
  capture_tag_reg_t                       capture_tag_word;

  // Write data views
  // The reserved bits of a written word are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  mode_reg_t                              mode_write;
  row_reg_t                               row_write;
  cols_reg_t                              cols_write;
  /* verilator lint_on UNUSEDSIGNAL */

  // APB response
  logic                                   pready_q;
  logic                                   pready_d;
  logic                                   pslverr_q;
  logic              [  ApbDataWidth-1:0] prdata_q;
  logic              [  ApbDataWidth-1:0] prdata_d;

  // Configuration and user program
  kl_mbist_cfg_t                          cfg_q;
  kl_mbist_cfg_t                          cfg_d;
  kl_mbist_elem_t    [   MaxElements-1:0] program_q;
  logic                                   config_illegal;
  logic                                   config_error;

  // Interrupts and errors
  logic              [      IrqWidth-1:0] irq_enable_q;
  logic              [      IrqWidth-1:0] irq_status_q;
  logic              [      IrqWidth-1:0] irq_status_d;
  kl_mbist_errors_t                       error_q;
  kl_mbist_errors_t                       error_d;
  kl_mbist_errors_t                       error_set;

  // Results
  kl_mbist_result_t  [       NumMems-1:0] result_q;
  kl_mbist_result_t  [       NumMems-1:0] result_d;

  // Repair writes
  kl_mbist_geom_t                         repair_geom;
  kl_mbist_repair_t                       repair_merged;
  logic                                   repair_field;
  logic                                   repair_legal;
  logic                                   repair_go;
  logic                                   repair_req_q;
  logic                                   repair_wait_q;
  logic              [   MemIdxWidth-1:0] repair_mem_q;
  kl_mbist_repair_t                       repair_data_q;

  // Register the request on the falling edge
  // The APB inputs come from rising-edge flops outside the block, so the
  // falling edge gives them half a cycle of hold margin. The logic behind
  // sees a setup phase at the rising edge that ends it.
  always_ff @(negedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      psel_q    <= 1'b0;
      penable_q <= 1'b0;
    end else begin
      psel_q    <= psel_i;
      penable_q <= penable_i;
    end
  end

  // Leave the data flops without reset, because only a registered psel reads them
  always_ff @(negedge clk_i) begin
    pwrite_q    <= pwrite_i;
    word_addr_q <= word_addr;
    pwdata_q    <= pwdata_i;
  end

  assign word_addr = paddr_i[ApbAddrWidth-1:WordLsb];
  assign unused_byte_addr = ^paddr_i[WordLsb-1:0];
  assign unused_capture = capture_i.valid ^ capture_i.last;

  // Split the word address
  assign setup = psel_q && !penable_q;
  assign write = setup && pwrite_q;
  assign named_index = word_addr_q[NamedWidth-1:0];
  assign prog_index = word_addr_q[ElemIdxWidth-1:0];
  assign window_reg = word_addr_q[WindowRegWidth-1:0];
  assign window_mem = word_addr_q[WindowRegWidth+:MemIdxWidth];
  assign in_reg_space = word_addr_q[WordAddrWidth-1:RegSpaceWidth] == '0;
  assign in_named = in_reg_space && !word_addr_q[NamedWidth];
  assign in_prog = in_reg_space && word_addr_q[NamedWidth];
  assign in_window = word_addr_q[WordAddrWidth-1:WindowLsb] == WindowTag
                     && 32'(window_mem) < NumMems;

  always_comb begin
    named_select = '0;
    if (in_named) named_select[named_index] = 1'b1;
  end

  assign named_read_only = |(named_select & ReadOnlyWords);
  assign named_config = |(named_select & ConfigWords);
  assign window_repair = in_window && RepairRegs[window_reg];
  assign window_read_only = in_window && !RepairRegs[window_reg];

  // Check the configuration for START
  always_comb begin
    config_illegal = 1'b0;
    if ((cfg_q.mem_select & PresentMems) == '0) config_illegal = 1'b1;
    if (cfg_q.bg_mask == '0) config_illegal = 1'b1;
    if (cfg_q.prog > ProgUser) config_illegal = 1'b1;
    if (cfg_q.timeout == '0) config_illegal = 1'b1;
    if (cfg_q.prog == ProgRetention && cfg_q.pause_cycles == '0) config_illegal = 1'b1;
    if (cfg_q.prog == ProgUser) begin
      if (cfg_q.prog_length == '0 || cfg_q.prog_length > ProgLenWidth'(MaxElements)) begin
        config_illegal = 1'b1;
      end
      for (int k = 0; k < MaxElements; k++) begin
        if (ProgLenWidth'(k) < cfg_q.prog_length) begin
          if (program_q[k].pause) begin
            if (cfg_q.pause_cycles == '0) config_illegal = 1'b1;
          end else if (program_q[k].count == '0 || program_q[k].count > OpCountWidth'(MaxOps)) begin
            config_illegal = 1'b1;
          end
        end
      end
    end
  end

  // Check a repair register write
  // A field of a spare that the memory lacks is ignored, so its write ends
  // at once without a request.
  assign repair_geom = Geometry[window_mem];
  assign row_write   = pwdata_q;
  assign cols_write  = pwdata_q;

  always_comb begin
    repair_merged = '0;
    for (int m = 0; m < NumMems; m++) begin
      if (window_mem == MemIdxWidth'(m)) repair_merged = repair_i[m];
    end
    repair_field = 1'b0;
    repair_legal = 1'b1;
    case (window_reg)
      WindowRegWidth'(WinRepRow0): begin
        repair_field = repair_geom.spare_rows >= SpareWidth'(1);
        repair_legal = row_write.addr <= repair_geom.last_addr;
        repair_merged.rows[0].valid = row_write.valid;
        repair_merged.rows[0].addr = row_write.addr;
      end
      WindowRegWidth'(WinRepRow1): begin
        repair_field = repair_geom.spare_rows >= SpareWidth'(2);
        repair_legal = row_write.addr <= repair_geom.last_addr;
        repair_merged.rows[1].valid = row_write.valid;
        repair_merged.rows[1].addr = row_write.addr;
      end
      WindowRegWidth'(WinRepCols): begin
        repair_field = repair_geom.spare_ios >= SpareWidth'(1);
        repair_merged.cols[0] = cols_write.col0;
        if (repair_geom.spare_ios >= SpareWidth'(2)) begin
          repair_legal = cols_write.col0 < cols_write.col1
                         && cols_write.col1 <= repair_geom.last_col;
          repair_merged.cols[1] = cols_write.col1;
        end else begin
          repair_legal = cols_write.col0 <= repair_geom.last_col;
        end
      end
      default: ;
    endcase
  end

  // Sort out errors
  assign ctrl_write  = write && named_select[WordCtrl];
  assign start_write = ctrl_write && pwdata_q[CtrlStart];

  always_comb begin
    access_error = 1'b0;
    if (!in_named && !in_prog && !in_window) access_error = 1'b1;
    if (pwrite_q && (named_read_only || window_read_only)) access_error = 1'b1;
    if (pwrite_q && busy_i && (named_config || in_prog || window_repair)) access_error = 1'b1;
    if (pwrite_q && window_repair && repair_field && !repair_legal) access_error = 1'b1;
    if (start_write && busy_i) access_error = 1'b1;
  end

  assign write_en = write && !access_error;
  assign named_write = named_select & {NamedCount{write_en}};
  assign prog_write = write_en && in_prog;
  assign repair_go = write_en && window_repair && repair_field;

  // Decode control writes
  // START and ABORT together while idle start a run, so the abort is kept
  // away from the controller.
  assign apb_start_o = start_write && !busy_i && !config_illegal;
  assign config_error = start_write && !busy_i && config_illegal;
  assign apb_abort_o = ctrl_write && pwdata_q[CtrlAbort] && !(pwdata_q[CtrlStart] && !busy_i);

  // Assemble the read values
  always_comb begin
    status_word          = '0;
    status_word.busy     = busy_i;
    status_word.done     = done_i;
    status_word.pass     = pass_i;
    status_word.mem      = mem_i;
    status_word.step     = step_i;

    mode_word            = '0;
    mode_word.prog       = cfg_q.prog;
    mode_word.bg_mask    = cfg_q.bg_mask;
    mode_word.repair_en  = cfg_q.repair_en;
    mode_word.verify_en  = cfg_q.verify_en;
    mode_word.early_stop = cfg_q.early_stop;

    capture_addr_word    = '0;
    capture_cols_word    = '0;
    capture_tag_word     = '0;
    if (capture_valid_i) begin
      capture_addr_word.valid    = 1'b1;
      capture_addr_word.repaired = capture_i.repaired;
      capture_addr_word.mem      = capture_i.mem;
      capture_addr_word.addr     = capture_i.addr;
      capture_cols_word.count    = capture_i.count;
      capture_cols_word.col1     = capture_i.col1;
      capture_cols_word.col0     = capture_i.col0;
      capture_tag_word.bg        = capture_i.tag.bg;
      capture_tag_word.element   = capture_i.tag.element;
      capture_tag_word.op        = capture_i.tag.op;
    end
  end

  always_comb begin
    named_value                  = '{default: '0};
    named_value[WordId]          = MbistId;
    named_value[WordStatus]      = status_word;
    named_value[WordIrqEnable]   = ApbDataWidth'(irq_enable_q);
    named_value[WordIrqStatus]   = ApbDataWidth'(irq_status_q);
    named_value[WordError]       = ApbDataWidth'(error_q);
    named_value[WordMemSelect]   = ApbDataWidth'(cfg_q.mem_select);
    named_value[WordMode]        = mode_word;
    named_value[WordPauseCycles] = cfg_q.pause_cycles;
    named_value[WordTimeout]     = ApbDataWidth'(cfg_q.timeout);
    named_value[WordProgLength]  = ApbDataWidth'(cfg_q.prog_length);
    named_value[WordFailIndex]   = ApbDataWidth'(cfg_q.fail_index);
    named_value[WordFailCount]   = ApbDataWidth'(fail_count_i);
    named_value[WordCaptureAddr] = capture_addr_word;
    named_value[WordCaptureCols] = capture_cols_word;
    named_value[WordCaptureTag]  = capture_tag_word;
  end

  always_comb begin
    result_reg_t   result_word;
    geometry_reg_t geometry_word;
    window_value = '{default: '{default: '0}};
    for (int m = 0; m < NumMems; m++) begin
      result_word = '0;
      result_word.status = result_q[m].status;
      result_word.verdict = result_q[m].verdict;
      result_word.rows_used = result_q[m].rows_used;
      result_word.ios_used = result_q[m].ios_used;

      geometry_word = '0;
      geometry_word.last_addr = Geometry[m].last_addr;
      geometry_word.last_col = Geometry[m].last_col;
      geometry_word.spare_rows = Geometry[m].spare_rows;
      geometry_word.spare_ios = Geometry[m].spare_ios;

      window_value[m][WinResult] = result_word;
      window_value[m][WinSolRow0] =
          row_word(result_q[m].solution.rows[0], Geometry[m].spare_rows >= SpareWidth'(1));
      window_value[m][WinSolRow1] =
          row_word(result_q[m].solution.rows[1], Geometry[m].spare_rows >= SpareWidth'(2));
      window_value[m][WinSolCols] = cols_word(result_q[m].solution.cols, Geometry[m].spare_ios);
      window_value[m][WinRepRow0] =
          row_word(repair_i[m].rows[0], Geometry[m].spare_rows >= SpareWidth'(1));
      window_value[m][WinRepRow1] =
          row_word(repair_i[m].rows[1], Geometry[m].spare_rows >= SpareWidth'(2));
      window_value[m][WinRepCols] = cols_word(repair_i[m].cols, Geometry[m].spare_ios);
      window_value[m][WinGeometry] = geometry_word;
    end
  end

  // Select the read data by address bits
  // Unmapped addresses select zero, so the read data needs no error gate.
  always_comb begin
    read_value = '0;
    if (in_named) read_value = named_value[named_index];
    if (in_prog) read_value = ApbDataWidth'(program_q[prog_index]);
    if (in_window) read_value = window_value[window_mem][window_reg];
  end

  assign prdata_d = setup && !pwrite_q ? read_value : '0;

  // Complete the access
  // A repair write holds pready low until the collar holds the new value.
  assign pready_d = (setup && !repair_go) || (repair_wait_q && repair_done_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q      <= 1'b0;
      pslverr_q     <= 1'b0;
      prdata_q      <= '0;
      repair_req_q  <= 1'b0;
      repair_wait_q <= 1'b0;
    end else begin
      pready_q      <= pready_d;
      pslverr_q     <= setup && access_error;
      prdata_q      <= prdata_d;
      repair_req_q  <= repair_go;
      repair_wait_q <= repair_go || (repair_wait_q && !repair_done_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repair_mem_q  <= '0;
      repair_data_q <= '0;
    end else if (repair_go) begin
      repair_mem_q  <= window_mem;
      repair_data_q <= repair_merged;
    end
  end

  // Write the configuration
  assign mode_write = pwdata_q;

  always_comb begin
    cfg_d = cfg_q;
    if (named_write[WordMemSelect]) cfg_d.mem_select = pwdata_q[MaxMems-1:0];
    if (named_write[WordMode]) begin
      cfg_d.prog       = mode_write.prog;
      cfg_d.bg_mask    = mode_write.bg_mask;
      cfg_d.repair_en  = mode_write.repair_en;
      cfg_d.verify_en  = mode_write.verify_en;
      cfg_d.early_stop = mode_write.early_stop;
    end
    if (named_write[WordPauseCycles]) cfg_d.pause_cycles = pwdata_q[PauseWidth-1:0];
    if (named_write[WordTimeout]) cfg_d.timeout = pwdata_q[TimeoutWidth-1:0];
    if (named_write[WordProgLength]) cfg_d.prog_length = pwdata_q[ProgLenWidth-1:0];
    if (named_write[WordFailIndex]) cfg_d.fail_index = pwdata_q[FailCountWidth-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= KeyOnCfg;
    end else begin
      cfg_q <= cfg_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      program_q <= '0;
    end else if (prog_write) begin
      program_q[prog_index] <= pwdata_q[ElemWidth-1:0];
    end
  end

  // Update errors and interrupts
  // A new event beats a write-one-to-clear of the same bit in the same cycle.
  always_comb begin
    error_set              = errors_i;
    error_set.config_error = errors_i.config_error || config_error;

    error_d                = error_q;
    if (named_write[WordError]) error_d = error_q & ~kl_mbist_errors_t'(pwdata_q[NumErrors-1:0]);
    error_d = error_d | error_set;

    irq_status_d = irq_status_q;
    if (named_write[WordIrqStatus]) irq_status_d = irq_status_q & ~pwdata_q[IrqWidth-1:0];
    if (done_event_i) irq_status_d[IrqDone] = 1'b1;
    if (error_set != '0) irq_status_d[IrqError] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= '0;
      irq_status_q <= '0;
      error_q      <= '0;
    end else begin
      if (named_write[WordIrqEnable]) irq_enable_q <= pwdata_q[IrqWidth-1:0];
      irq_status_q <= irq_status_d;
      error_q      <= error_d;
    end
  end

  // Write the results
  // The solution and its used spares are kept only for a repairable verdict,
  // so that they read zero for every other verdict.
  always_comb begin
    result_d = result_q;
    for (int m = 0; m < NumMems; m++) begin
      if (run_start_i) begin
        result_d[m] = '0;
      end else if (result_mem_i == MemIdxWidth'(m)) begin
        if (result_verdict_we_i) begin
          result_d[m].verdict   = result_i.verdict;
          result_d[m].rows_used = '0;
          result_d[m].ios_used  = '0;
          result_d[m].solution  = '0;
          if (result_i.verdict == VerdictRepairable) begin
            result_d[m].rows_used = result_i.rows_used;
            result_d[m].ios_used  = result_i.ios_used;
            result_d[m].solution  = result_i.solution;
          end
        end
        if (result_status_we_i) result_d[m].status = result_i.status;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
    end else begin
      result_q <= result_d;
    end
  end

  // Drive the outputs
  assign prdata_o      = prdata_q;
  assign pready_o      = pready_q;
  assign pslverr_o     = pslverr_q;
  assign irq_o         = |(irq_status_q & irq_enable_q);
  assign cfg_o         = cfg_q;
  assign program_o     = program_q;
  assign repair_req_o  = repair_req_q;
  assign repair_mem_o  = repair_mem_q;
  assign repair_data_o = repair_data_q;

  /* verilator lint_off SYNCASYNCNET */

  // Check the APB response
  `KL_ASSERT(ErrorWithReady_A, pslverr_o |-> pready_o, clk_i, rst_ni)
  `KL_ASSERT(ReadyIsPulse_A, pready_o |=> !pready_o, clk_i, rst_ni)
  `KL_ASSERT(ReadyInTransfer_A, pready_o |-> psel_i && penable_i, clk_i, rst_ni)
  `KL_ASSERT(DataOnlyInRead_A, !(pready_o && psel_i && penable_i && !pwrite_i) |-> prdata_o == '0,
             clk_i, rst_ni)
  `KL_ASSERT(NoDataWithError_A, pslverr_o |-> prdata_o == '0, clk_i, rst_ni)

  // Check the repair handshake
  `KL_ASSERT(RepairIdleOnly_A, repair_req_o |-> !$past(busy_i), clk_i, rst_ni)
  `KL_ASSERT(RepairOneAtATime_A, repair_req_o |-> !$past(repair_wait_q), clk_i, rst_ni)
  `KL_ASSERT(RepairIsPulse_A, repair_req_o |=> !repair_req_o, clk_i, rst_ni)
  `KL_ASSERT(RepairWaitBound_A, repair_req_o |-> ##[0:RepairWriteWaits-1] repair_done_i, clk_i,
             rst_ni)
  `KL_ASSERT(RepairHoldsData_A, repair_wait_q |=> $stable(repair_data_o) && $stable(repair_mem_o),
             clk_i, rst_ni)

  // Check run control
  `KL_ASSERT(StartWhenIdle_A, apb_start_o |-> !busy_i && !config_illegal, clk_i, rst_ni)
  `KL_ASSERT(ConfigStable_A, busy_i |=> $stable(cfg_q) && $stable(program_q), clk_i, rst_ni)
  `KL_ASSERT(IrqMatches_A, irq_o == |(irq_status_q & irq_enable_q), clk_i, rst_ni)

  // Inputs must settle before the falling edge
  `KL_ASSERT(ControlSettled_A, {psel_q, penable_q} == {psel_i, penable_i}, clk_i, rst_ni)
  `KL_ASSERT(ApbSettled_A,
             psel_i |-> {pwrite_q, word_addr_q, pwdata_q} == {pwrite_i, word_addr, pwdata_i},
             clk_i, rst_ni)

  /* verilator lint_on SYNCASYNCNET */

endmodule
