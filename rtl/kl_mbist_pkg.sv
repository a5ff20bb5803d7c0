// Konya-LBIST memory BIST shared definitions

package kl_mbist_pkg;

  // Geometry limits
  localparam int unsigned MaxMems = 8;
  localparam int unsigned MemIdxWidth = 3;
  localparam int unsigned MinWords = 2;
  localparam int unsigned MaxWords = 65536;
  localparam int unsigned AddrWidth = 16;
  localparam int unsigned MinColumns = 8;
  localparam int unsigned MaxColumns = 512;
  localparam int unsigned ColWidth = 9;
  localparam int unsigned MaxSpareRows = 2;
  localparam int unsigned MaxSpareIos = 2;
  localparam int unsigned SpareWidth = 2;

  // Programs
  localparam int unsigned MaxElements = 16;
  localparam int unsigned ElemIdxWidth = 4;
  localparam int unsigned MaxOps = 8;
  localparam int unsigned OpIdxWidth = 3;
  localparam int unsigned OpCountWidth = 4;
  localparam int unsigned ProgLenWidth = 5;
  localparam int unsigned NumBackgrounds = 4;
  localparam int unsigned PauseWidth = 32;
  localparam int unsigned TimeoutWidth = 16;
  localparam int unsigned FailCountWidth = 16;

  // Fixed pipeline latencies in cycles
  // An operation on the op bus in cycle b reaches the macro pins in cycle
  // b + 1 and returns its fail record in cycle b + 3.
  localparam int unsigned OpToMacro = 1;
  localparam int unsigned OpToRecord = 3;

  // Per-memory geometry, one entry of the controller's constant table
  typedef struct packed {
    logic [AddrWidth-1:0]  last_addr;   // words - 1
    logic [ColWidth-1:0]   last_col;    // physical columns - 1
    logic [SpareWidth-1:0] spare_rows;  // 0 to 2
    logic [SpareWidth-1:0] spare_ios;   // 0 to 2
  } kl_mbist_geom_t;

  // Reference configuration
  localparam int unsigned RefNumMems = 3;
  localparam int unsigned Mem0Words = 256;
  localparam int unsigned Mem0DataBits = 32;
  localparam int unsigned Mem0SpareRows = 2;
  localparam int unsigned Mem0SpareIos = 2;
  localparam int unsigned Mem1Words = 2048;
  localparam int unsigned Mem1DataBits = 39;
  localparam int unsigned Mem1SpareRows = 2;
  localparam int unsigned Mem1SpareIos = 0;
  localparam int unsigned Mem2Words = 64;
  localparam int unsigned Mem2DataBits = 254;
  localparam int unsigned Mem2SpareRows = 1;
  localparam int unsigned Mem2SpareIos = 2;

  localparam kl_mbist_geom_t [MaxMems-1:0] RefGeometry = '{
      0: '{
          last_addr: AddrWidth'(Mem0Words - 1),
          last_col: ColWidth'(Mem0DataBits + Mem0SpareIos - 1),
          spare_rows: SpareWidth'(Mem0SpareRows),
          spare_ios: SpareWidth'(Mem0SpareIos)
      },
      1: '{
          last_addr: AddrWidth'(Mem1Words - 1),
          last_col: ColWidth'(Mem1DataBits + Mem1SpareIos - 1),
          spare_rows: SpareWidth'(Mem1SpareRows),
          spare_ios: SpareWidth'(Mem1SpareIos)
      },
      2: '{
          last_addr: AddrWidth'(Mem2Words - 1),
          last_col: ColWidth'(Mem2DataBits + Mem2SpareIos - 1),
          spare_rows: SpareWidth'(Mem2SpareRows),
          spare_ios: SpareWidth'(Mem2SpareIos)
      },
      default: '0
  };

  // Backgrounds, in the order a run applies them
  typedef enum logic [1:0] {
    BgSolid   = 2'd0,
    BgChecker = 2'd1,
    BgRow     = 2'd2,
    BgColumn  = 2'd3
  } kl_mbist_bg_e;

  // Program select
  typedef enum logic [2:0] {
    ProgMatsPlus  = 3'd0,
    ProgMarchCm   = 3'd1,
    ProgMarchSs   = 3'd2,
    ProgRetention = 3'd3,
    ProgUser      = 3'd4
  } kl_mbist_prog_e;

  // One operation of an element: write or read of data 0 or data 1
  typedef struct packed {
    logic write;
    logic data;
  } kl_mbist_mop_t;

  // Program element, also the layout of a user program register
  typedef struct packed {
    logic                       pause;
    logic                       down;
    logic [OpCountWidth-1:0]    count;  // operations, 1 to 8
    kl_mbist_mop_t [MaxOps-1:0] ops;    // ops[0] is applied first
  } kl_mbist_elem_t;

  localparam int unsigned ElemWidth = $bits(kl_mbist_elem_t);

  // Operation tag
  typedef struct packed {
    kl_mbist_bg_e            bg;
    logic [ElemIdxWidth-1:0] element;
    logic [OpIdxWidth-1:0]   op;
  } kl_mbist_tag_t;

  // Op bus, broadcast from kl_mbist_march to every collar
  // last marks the pass end and travels on a bus cycle of its own, with
  // valid low.
  typedef struct packed {
    logic                   valid;
    logic                   last;
    logic [MemIdxWidth-1:0] mem;
    logic                   repaired;
    logic                   write;
    logic                   data;
    logic [AddrWidth-1:0]   addr;
    kl_mbist_tag_t          tag;
  } kl_mbist_op_t;

  // Fail record, returned by the selected collar
  // valid marks a failing read and last the returning pass-end marker. col1
  // equals col0 when one column fails.
  typedef struct packed {
    logic                   valid;
    logic                   last;
    logic [MemIdxWidth-1:0] mem;
    logic                   repaired;
    logic [AddrWidth-1:0]   addr;
    logic [1:0]             count;
    logic [ColWidth-1:0]    col0;
    logic [ColWidth-1:0]    col1;
    kl_mbist_tag_t          tag;
  } kl_mbist_fail_t;

  // Repair register and solution
  // The column entries are always in force, in ascending order.
  typedef struct packed {
    logic                 valid;
    logic [AddrWidth-1:0] addr;
  } kl_mbist_row_t;

  typedef struct packed {
    kl_mbist_row_t [MaxSpareRows-1:0]     rows;
    logic [MaxSpareIos-1:0][ColWidth-1:0] cols;
  } kl_mbist_repair_t;

  // Analysis verdict
  typedef enum logic [1:0] {
    VerdictNone         = 2'd0,
    VerdictNoFail       = 2'd1,
    VerdictRepairable   = 2'd2,
    VerdictUnrepairable = 2'd3
  } kl_mbist_verdict_e;

  // Memory status
  typedef enum logic [2:0] {
    StatusNotTested    = 3'd0,
    StatusPassed       = 3'd1,
    StatusRepaired     = 3'd2,
    StatusNotLoaded    = 3'd3,
    StatusUnrepairable = 3'd4,
    StatusFailedRepair = 3'd5,
    StatusAborted      = 3'd6
  } kl_mbist_status_e;

  // Run configuration
  typedef struct packed {
    logic [MaxMems-1:0]        mem_select;
    kl_mbist_prog_e            prog;
    logic [NumBackgrounds-1:0] bg_mask;
    logic                      repair_en;
    logic                      verify_en;
    logic                      early_stop;
    logic [ProgLenWidth-1:0]   prog_length;
    logic [PauseWidth-1:0]     pause_cycles;
    logic [TimeoutWidth-1:0]   timeout;
    logic [FailCountWidth-1:0] fail_index;
  } kl_mbist_cfg_t;

  // Key-on configuration, which is also the reset value of the registers
  localparam kl_mbist_cfg_t KeyOnCfg = '{
      mem_select: '1,
      prog: ProgMarchCm,
      bg_mask: 4'b0011,
      repair_en: 1'b1,
      verify_en: 1'b1,
      early_stop: 1'b0,
      prog_length: '0,
      pause_cycles: PauseWidth'(4096),
      timeout: TimeoutWidth'(1024),
      fail_index: FailCountWidth'(1)
  };

  // Result of one memory
  typedef struct packed {
    kl_mbist_status_e  status;
    kl_mbist_verdict_e verdict;
    logic [1:0]        rows_used;
    logic [1:0]        ios_used;
    kl_mbist_repair_t  solution;
  } kl_mbist_result_t;

  // Error flags
  typedef struct packed {
    logic ack_fall_timeout;
    logic ack_drop;
    logic ack_rise_timeout;
    logic start_busy;
    logic config_error;
  } kl_mbist_errors_t;

  localparam int unsigned NumErrors = $bits(kl_mbist_errors_t);

  // Built-in programs
  localparam kl_mbist_mop_t W0 = '{write: 1'b1, data: 1'b0};
  localparam kl_mbist_mop_t W1 = '{write: 1'b1, data: 1'b1};
  localparam kl_mbist_mop_t R0 = '{write: 1'b0, data: 1'b0};
  localparam kl_mbist_mop_t R1 = '{write: 1'b0, data: 1'b1};

  function automatic kl_mbist_elem_t march_element(
      input logic down, input logic [OpCountWidth-1:0] count, input kl_mbist_mop_t op0,
      input kl_mbist_mop_t op1 = '0, input kl_mbist_mop_t op2 = '0, input kl_mbist_mop_t op3 = '0,
      input kl_mbist_mop_t op4 = '0);
    kl_mbist_elem_t element;
    element = '0;
    element.down = down;
    element.count = count;
    element.ops[0] = op0;
    element.ops[1] = op1;
    element.ops[2] = op2;
    element.ops[3] = op3;
    element.ops[4] = op4;
    return element;
  endfunction

  function automatic kl_mbist_elem_t pause_element();
    kl_mbist_elem_t element;
    element = '0;
    element.pause = 1'b1;
    return element;
  endfunction

  // Elements and length of a built-in program
  function automatic int unsigned builtin_length(input kl_mbist_prog_e prog);
    case (prog)
      ProgMatsPlus: return 3;
      ProgMarchCm: return 6;
      ProgMarchSs: return 6;
      ProgRetention: return 5;
      default: return 0;
    endcase
  endfunction

  function automatic kl_mbist_elem_t builtin_element(input kl_mbist_prog_e prog,
                                                     input logic [ElemIdxWidth-1:0] index);
    kl_mbist_elem_t element;
    element = '0;
    case (prog)
      ProgMatsPlus: begin
        case (index)
          4'd0: element = march_element(1'b0, 1, W0);
          4'd1: element = march_element(1'b0, 2, R0, W1);
          4'd2: element = march_element(1'b1, 2, R1, W0);
          default: element = '0;
        endcase
      end
      ProgMarchCm: begin
        case (index)
          4'd0: element = march_element(1'b0, 1, W0);
          4'd1: element = march_element(1'b0, 2, R0, W1);
          4'd2: element = march_element(1'b0, 2, R1, W0);
          4'd3: element = march_element(1'b1, 2, R0, W1);
          4'd4: element = march_element(1'b1, 2, R1, W0);
          4'd5: element = march_element(1'b0, 1, R0);
          default: element = '0;
        endcase
      end
      ProgMarchSs: begin
        case (index)
          4'd0: element = march_element(1'b0, 1, W0);
          4'd1: element = march_element(1'b0, 5, R0, R0, W0, R0, W1);
          4'd2: element = march_element(1'b0, 5, R1, R1, W1, R1, W0);
          4'd3: element = march_element(1'b1, 5, R0, R0, W0, R0, W1);
          4'd4: element = march_element(1'b1, 5, R1, R1, W1, R1, W0);
          4'd5: element = march_element(1'b0, 1, R0);
          default: element = '0;
        endcase
      end
      ProgRetention: begin
        case (index)
          4'd0: element = march_element(1'b0, 1, W0);
          4'd1: element = pause_element();
          4'd2: element = march_element(1'b0, 2, R0, W1);
          4'd3: element = pause_element();
          4'd4: element = march_element(1'b0, 1, R1);
          default: element = '0;
        endcase
      end
      default: element = '0;
    endcase
    return element;
  endfunction

  // Register offsets
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;

  localparam logic [ApbAddrWidth-1:0] RegId = 12'h000;
  localparam logic [ApbAddrWidth-1:0] RegCtrl = 12'h004;
  localparam logic [ApbAddrWidth-1:0] RegStatus = 12'h008;
  localparam logic [ApbAddrWidth-1:0] RegIrqEnable = 12'h00C;
  localparam logic [ApbAddrWidth-1:0] RegIrqStatus = 12'h010;
  localparam logic [ApbAddrWidth-1:0] RegError = 12'h014;
  localparam logic [ApbAddrWidth-1:0] RegMemSelect = 12'h018;
  localparam logic [ApbAddrWidth-1:0] RegMode = 12'h01C;
  localparam logic [ApbAddrWidth-1:0] RegPauseCycles = 12'h020;
  localparam logic [ApbAddrWidth-1:0] RegTimeout = 12'h024;
  localparam logic [ApbAddrWidth-1:0] RegProgLength = 12'h028;
  localparam logic [ApbAddrWidth-1:0] RegFailIndex = 12'h02C;
  localparam logic [ApbAddrWidth-1:0] RegFailCount = 12'h030;
  localparam logic [ApbAddrWidth-1:0] RegCaptureAddr = 12'h034;
  localparam logic [ApbAddrWidth-1:0] RegCaptureCols = 12'h038;
  localparam logic [ApbAddrWidth-1:0] RegCaptureTag = 12'h03C;
  localparam logic [ApbAddrWidth-1:0] RegProgBase = 12'h040;
  localparam logic [ApbAddrWidth-1:0] RegMemBase = 12'h100;
  localparam int unsigned MemStride = 32;

  // Offsets inside a memory's window
  localparam logic [4:0] MemResult = 5'h00;
  localparam logic [4:0] MemSolRow0 = 5'h04;
  localparam logic [4:0] MemSolRow1 = 5'h08;
  localparam logic [4:0] MemSolCols = 5'h0C;
  localparam logic [4:0] MemRepRow0 = 5'h10;
  localparam logic [4:0] MemRepRow1 = 5'h14;
  localparam logic [4:0] MemRepCols = 5'h18;
  localparam logic [4:0] MemGeometry = 5'h1C;

  // ID: "KM" and version 1.1
  localparam logic [ApbDataWidth-1:0] MbistId = 32'h4B4D_0102;

  // Most wait states of an APB write to a repair register
  localparam int unsigned RepairWriteWaits = 8;

endpackage
