// Register port definitions

package kl_regs_pkg;
  import kl_pkg::*;

  localparam int unsigned StrbWidth = ApbDataWidth / 8;
  localparam int unsigned EpochWidth = 2;
  localparam int unsigned SeedCountWidth = PatWidth;
  localparam int unsigned TableCount = 3;

  // One register or table access, from APB or from the TAP
  typedef struct packed {
    logic                    write;
    logic [ApbAddrWidth-1:0] addr;
    logic [ApbDataWidth-1:0] wdata;
    logic [StrbWidth-1:0]    strb;
  } kl_access_t;

  // Outcome of a TAP access command
  typedef enum logic [1:0] {
    ResultNone    = 2'd0,
    ResultDone    = 2'd1,
    ResultError   = 2'd2,
    ResultDropped = 2'd3
  } tap_result_e;

  // Access command as it crosses into the core domain
  typedef struct packed {
    logic                    write;
    logic [ApbAddrWidth-1:0] addr;
    logic [ApbDataWidth-1:0] wdata;
  } kl_tap_cmd_t;

  // Answer to an access command
  typedef struct packed {
    logic                     error;
    logic [ApbDataWidth-1:0]  rdata;
    logic [TapCountWidth-1:0] cmd_count;
    logic [EpochWidth-1:0]    epoch;
  } kl_cmd_rsp_t;

  // Answer to a seed
  typedef struct packed {
    logic                      dropped;
    logic [SeedCountWidth-1:0] seed_count;
    logic [FifoLevelWidth-1:0] level;
    logic [EpochWidth-1:0]     epoch;
  } kl_seed_rsp_t;

  // Core status copied into the TCK domain between commands
  // tck_cleared marks a copy launched after the core applied a TCK reset.
  typedef struct packed {
    logic                      tck_cleared;
    logic [TapCountWidth-1:0]  cmd_count;
    logic [EpochWidth-1:0]     cmd_epoch;
    logic [SeedCountWidth-1:0] seed_count;
    logic [FifoLevelWidth-1:0] level;
    logic [EpochWidth-1:0]     seed_epoch;
  } kl_mirror_t;

  // Access TDR, update fields
  localparam int unsigned AccessAddrLsb = 32;
  localparam int unsigned AccessWriteBit = 44;
  localparam int unsigned AccessValidBit = 45;

  // Access TDR, capture fields
  localparam int unsigned AccessPendingBit = 32;
  localparam int unsigned AccessResultLsb = 33;
  localparam int unsigned AccessOverrunBit = 35;
  localparam int unsigned AccessCountLsb = 36;

  // Seed TDR, capture fields
  localparam int unsigned SeedPendingBit = 0;
  localparam int unsigned SeedDroppedBit = 1;
  localparam int unsigned SeedOverrunBit = 2;
  localparam int unsigned SeedLevelLsb = 3;
  localparam int unsigned SeedCountLsb = 32;

endpackage
