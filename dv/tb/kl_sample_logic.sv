// Sample circuit next-state logic

// Flop i is chain i / 8 at position i % 8, position 0 being the flop that
// drives scan_out_o of its chain. Each group below starts on a chain boundary.
//
// | Flops       | Chains    | Contents                                        |
// |-------------|-----------|-------------------------------------------------|
// | 0 - 1023    | 0 - 127   | 16 multiply-add lanes of 64 flops (8 chains)     |
// | 1024 - 1087 | 128 - 135 | comparator operands x0, y0, x1, y1 (16 bits)     |
// | 1088 - 1089 | 136       | comparator results equal0, equal1                |
// | 1090 - 3199 | 136 - 399 | free-running mixer cells                         |
//
// Inside lane k (base 64 k):
//
// | Offset  | Chain     | Contents                                        |
// |---------|-----------|-------------------------------------------------|
// | 0 - 7   | 8 k       | operand a                                       |
// | 8 - 15  | 8 k + 1   | operand b                                       |
// | 16 - 31 | 8 k + 2,3 | addend c                                        |
// | 32 - 47 | 8 k + 4,5 | product register p, takes a * b                 |
// | 48 - 63 | 8 k + 6,7 | sum register s, takes p + c modulo 2^16         |
//
// The comparator operands are x0 at 1024, y0 at 1040, x1 at 1056 and y1 at
// 1072, bit 0 lowest. Flop 1088 takes x0 == y0 and flop 1089 takes x1 == y1.
//
// Every flop not written by a lane or a comparator is a mixer cell, including
// the operands, and takes rule 30 of its neighbours in flop order:
// next[i] = state[i + 1] ^ (state[i] | state[i - 1]), indices modulo 3,200.
// This keeps launch-on-capture vectors close to random.

module kl_sample_logic #(
    parameter int unsigned NumChains   = 400,
    parameter int unsigned ChainLength = 8,
    parameter int unsigned NumFlops    = NumChains * ChainLength
) (
    input  logic [NumFlops-1:0] state_i,
    output logic [NumFlops-1:0] next_o
);

  // Lane geometry
  localparam int unsigned NumLanes = 16;
  localparam int unsigned OperandWidth = 8;
  localparam int unsigned ResultWidth = 2 * OperandWidth;
  localparam int unsigned LaneFlops = 64;
  localparam int unsigned OffsetA = 0;
  localparam int unsigned OffsetB = 8;
  localparam int unsigned OffsetC = 16;
  localparam int unsigned OffsetProduct = 32;
  localparam int unsigned OffsetSum = 48;

  // Comparator geometry
  localparam int unsigned NumCompares = 2;
  localparam int unsigned CompareWidth = 16;
  localparam int unsigned CompareBase = NumLanes * LaneFlops;
  localparam int unsigned FlagBase = CompareBase + 2 * NumCompares * CompareWidth;

  // Mixer bits under pipeline and flag flops are left unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumFlops-1:0] mixed;
  /* verilator lint_on UNUSEDSIGNAL */

  // Mixer cells
  assign mixed = {state_i[0], state_i[NumFlops-1:1]}
      ^ (state_i | {state_i[NumFlops-2:0], state_i[NumFlops-1]});

  // Multiply-add lanes
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    localparam int unsigned Base = lane * LaneFlops;
    logic [OperandWidth-1:0] operand_a;
    logic [OperandWidth-1:0] operand_b;
    logic [ ResultWidth-1:0] addend;
    logic [ ResultWidth-1:0] product_q;

    assign operand_a = state_i[Base+OffsetA+:OperandWidth];
    assign operand_b = state_i[Base+OffsetB+:OperandWidth];
    assign addend = state_i[Base+OffsetC+:ResultWidth];
    assign product_q = state_i[Base+OffsetProduct+:ResultWidth];
    assign next_o[Base+:OffsetProduct] = mixed[Base+:OffsetProduct];
    assign next_o[Base+OffsetProduct+:ResultWidth] = operand_a * operand_b;
    assign next_o[Base+OffsetSum+:ResultWidth] = product_q + addend;
  end

  // Equality comparators
  for (genvar k = 0; k < NumCompares; k++) begin : g_compare
    localparam int unsigned BaseX = CompareBase + 2 * k * CompareWidth;
    localparam int unsigned BaseY = BaseX + CompareWidth;
    assign next_o[BaseX+:2*CompareWidth] = mixed[BaseX+:2*CompareWidth];
    assign next_o[FlagBase+k] = state_i[BaseX+:CompareWidth] == state_i[BaseY+:CompareWidth];
  end

  // Remaining mixer cells
  assign next_o[NumFlops-1:FlagBase+NumCompares] = mixed[NumFlops-1:FlagBase+NumCompares];

endmodule
