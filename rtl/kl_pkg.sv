// Konya-LBIST shared definitions

package kl_pkg;

  // Datapath sizes
  localparam int unsigned NumChains = 400;
  localparam int unsigned PrpgWidth = 64;
  localparam int unsigned SigWidth = 64;
  localparam int unsigned SymWidth = 16;
  localparam int unsigned NumSymbols = 4;

  // Run limits
  localparam int unsigned MaxChainLen = 512;
  localparam int unsigned LenWidth = 10;
  localparam int unsigned MaxPatterns = 1 << 20;
  localparam int unsigned PatWidth = 21;
  localparam int unsigned MaxIntervals = 64;
  localparam int unsigned IntvWidth = 6;
  localparam int unsigned TableSeeds = 64;
  localparam int unsigned FifoSeeds = 64;
  localparam int unsigned FifoLevelWidth = 7;
  localparam int unsigned MaskSets = 16;
  localparam int unsigned MaskRanges = 16;
  localparam int unsigned TimeoutWidth = 16;
  localparam int unsigned HoldoffWidth = 8;
  localparam int unsigned TapCountWidth = 16;

  // Macro geometry
  localparam int unsigned SeedRamWords = 128;
  localparam int unsigned SeedRamAddrWidth = 7;
  localparam int unsigned SeedRamDataWidth = 64;
  localparam int unsigned GoldenRamWords = 128;
  localparam int unsigned GoldenRamAddrWidth = 7;
  localparam int unsigned GoldenRamDataWidth = 64;
  localparam int unsigned MaskRamWords = 64;
  localparam int unsigned MaskRamAddrWidth = 6;
  localparam int unsigned MaskRamDataWidth = 256;
  localparam int unsigned MaskDescWord = 32;
  localparam int unsigned FifoBaseWord = 64;

  // APB
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;

  // Table window port, addressed in 32-bit words inside one table
  localparam int unsigned TableAddrWidth = 9;

  // TAP data registers
  localparam int unsigned TdrWidth = 64;

  // Register offsets
  localparam logic [ApbAddrWidth-1:0] RegId = 12'h000;
  localparam logic [ApbAddrWidth-1:0] RegCtrl = 12'h004;
  localparam logic [ApbAddrWidth-1:0] RegStatus = 12'h008;
  localparam logic [ApbAddrWidth-1:0] RegIrqEnable = 12'h00C;
  localparam logic [ApbAddrWidth-1:0] RegIrqStatus = 12'h010;
  localparam logic [ApbAddrWidth-1:0] RegMode = 12'h014;
  localparam logic [ApbAddrWidth-1:0] RegChainLen = 12'h018;
  localparam logic [ApbAddrWidth-1:0] RegPatternCount = 12'h01C;
  localparam logic [ApbAddrWidth-1:0] RegIntervalLen = 12'h020;
  localparam logic [ApbAddrWidth-1:0] RegReseedStart = 12'h024;
  localparam logic [ApbAddrWidth-1:0] RegReseedPeriod = 12'h028;
  localparam logic [ApbAddrWidth-1:0] RegSeedCount = 12'h02C;
  localparam logic [ApbAddrWidth-1:0] RegMaskRanges = 12'h030;
  localparam logic [ApbAddrWidth-1:0] RegCcTimeout = 12'h034;
  localparam logic [ApbAddrWidth-1:0] RegQuiesceTimeout = 12'h038;
  localparam logic [ApbAddrWidth-1:0] RegResetTimeout = 12'h03C;
  localparam logic [ApbAddrWidth-1:0] RegHoldoff = 12'h040;
  localparam logic [ApbAddrWidth-1:0] RegFailMapLo = 12'h044;
  localparam logic [ApbAddrWidth-1:0] RegFailMapHi = 12'h048;
  localparam logic [ApbAddrWidth-1:0] RegFirstFail = 12'h04C;
  localparam logic [ApbAddrWidth-1:0] RegLastSigLo = 12'h050;
  localparam logic [ApbAddrWidth-1:0] RegLastSigHi = 12'h054;
  localparam logic [ApbAddrWidth-1:0] RegPatternsDone = 12'h058;
  localparam logic [ApbAddrWidth-1:0] RegTapCmdCount = 12'h05C;
  localparam logic [ApbAddrWidth-1:0] RegTapSeedCount = 12'h060;
  localparam logic [ApbAddrWidth-1:0] RegSeedFifo = 12'h064;

  // Table windows
  localparam logic [ApbAddrWidth-1:0] WinGoldenBase = 12'h200;
  localparam logic [ApbAddrWidth-1:0] WinSeedBase = 12'h400;
  localparam logic [ApbAddrWidth-1:0] WinMaskBase = 12'h800;

  localparam logic [31:0] BlockId = 32'h4B4C_0102;

  // Reset values of the configuration
  localparam logic [TimeoutWidth-1:0] CcTimeoutReset = 16'd256;
  localparam logic [TimeoutWidth-1:0] PartTimeoutReset = 16'd4096;
  localparam logic [HoldoffWidth-1:0] HoldoffReset = 8'd16;

  typedef enum logic [1:0] {
    RateFull = 2'd0,
    RateHalf = 2'd1,
    RateQuarter = 2'd2,
    RateIllegal = 2'd3
  } rate_e;

  typedef enum logic {
    CaptureStuck = 1'b0,
    CaptureLoc   = 1'b1
  } capture_e;

  typedef enum logic {
    SeedTable = 1'b0,
    SeedTap   = 1'b1
  } seed_src_e;

  typedef enum logic {
    DiagCompare = 1'b0,
    DiagDump = 1'b1
  } diag_mode_e;

  typedef enum logic [1:0] {
    TableGolden = 2'd0,
    TableSeed   = 2'd1,
    TableMask   = 2'd2
  } table_e;

  // Run configuration, held stable by kl_regs for the whole run
  typedef struct packed {
    rate_e                   shift_rate;
    capture_e                capture_mode;
    seed_src_e               seed_source;
    diag_mode_e              diag_mode;
    logic [1:0]              se_settle;
    logic [LenWidth-1:0]     chain_len;
    logic [PatWidth-1:0]     pattern_count;
    logic [PatWidth-1:0]     interval_len;
    logic [PatWidth-1:0]     reseed_start;
    logic [PatWidth-1:0]     reseed_period;
    logic [PatWidth-1:0]     seed_count;
    logic [4:0]              mask_ranges;
    logic [TimeoutWidth-1:0] cc_timeout;
    logic [TimeoutWidth-1:0] quiesce_timeout;
    logic [TimeoutWidth-1:0] reset_timeout;
    logic [HoldoffWidth-1:0] holdoff;
  } kl_cfg_t;

  // Tag that travels with each unload sample
  typedef struct packed {
    logic                 valid;
    logic                 pat_last;
    logic                 intv_last;
    logic                 run_last;
    logic [IntvWidth-1:0] interval;
  } kl_tag_t;

  // Pattern boundary event from kl_seq
  typedef struct packed {
    logic                valid;
    logic                first;
    logic                reseed;
    logic                unload_valid;
    logic [PatWidth-1:0] unload_pattern;
  } kl_event_t;

  // Interval signature from kl_sig to kl_diag
  typedef struct packed {
    logic                 valid;
    logic                 run_last;
    logic [IntvWidth-1:0] interval;
    logic [SigWidth-1:0]  signature;
  } kl_sig_t;

  // Table window request from kl_regs to the owning unit
  typedef struct packed {
    logic                      req;
    logic                      write;
    logic [TableAddrWidth-1:0] addr;
    logic [31:0]               wdata;
    logic [3:0]                strb;
  } kl_tbl_req_t;

  typedef struct packed {
    logic        ack;
    logic [31:0] rdata;
  } kl_tbl_rsp_t;

  // Abort sources, recorded in STATUS
  typedef struct packed {
    logic cc_timeout;
    logic part_reset;
    logic tap;
    logic apb;
  } kl_abort_src_t;

  // Run outcome flags reported to kl_regs
  typedef struct packed {
    logic cc_timeout;
    logic quiesce_timeout;
    logic reset_timeout;
  } kl_err_t;

  // Diagnosis results
  typedef struct packed {
    logic [MaxIntervals-1:0] fail_map;
    logic                    first_fail_valid;
    logic [IntvWidth-1:0]    first_fail;
    logic [SigWidth-1:0]     last_signature;
  } kl_diag_status_t;

  // Run phases shown in STATUS
  typedef enum logic [1:0] {
    PhaseIdle  = 2'd0,
    PhaseEntry = 2'd1,
    PhaseScan  = 2'd2,
    PhaseExit  = 2'd3
  } phase_e;

endpackage
