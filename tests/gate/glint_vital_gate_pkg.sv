// glint_vital_gate_pkg: layout of the vital-output driver's gate-level
// vectors, shared by its bench and both vector sources: a header, then one
// 64-bit word per cycle with the inputs applied in it and the outputs the
// driver's cycle model expects in it.
package glint_vital_gate_pkg;

  localparam logic [63:0] VGATE_MAGIC = 64'h7669_7461_6C67_6174;
  localparam int unsigned VGATE_HEADER_WORDS = 8;
  localparam int unsigned VGATE_MAX_CYCLES = 12_000;
  localparam int unsigned VGATE_WORDS = VGATE_HEADER_WORDS + VGATE_MAX_CYCLES;
  // Header words: magic, seed, number of cycles.
  localparam int unsigned VGATE_WORD_MAGIC = 0;
  localparam int unsigned VGATE_WORD_SEED = 1;
  localparam int unsigned VGATE_WORD_CYCLES = 2;

  // The netlist is built with the driver's default parameters.
  localparam int unsigned VGATE_OUTPUTS = 8;

  // A cycle word: inputs in the low half, expected outputs in the high half.
  localparam int unsigned VGATE_RST_N = 0;
  localparam int unsigned VGATE_CMD_VALID = 1;
  localparam int unsigned VGATE_CMD_DATA = 2;  // 8 bits
  localparam int unsigned VGATE_HEALTHY = 10;
  localparam int unsigned VGATE_READBACK = 11;  // VGATE_OUTPUTS bits
  localparam int unsigned VGATE_MASTER_READBACK = 19;
  localparam int unsigned VGATE_CMD_CREDIT = 32;
  localparam int unsigned VGATE_DRIVE = 33;  // VGATE_OUTPUTS bits
  localparam int unsigned VGATE_MASTER_ENABLE = 41;
  localparam int unsigned VGATE_STALE = 42;
  localparam int unsigned VGATE_OPEN_FAULT = 43;  // VGATE_OUTPUTS bits
  localparam int unsigned VGATE_STUCK_ON_FAULT = 51;  // VGATE_OUTPUTS bits
  localparam int unsigned VGATE_MASTER_OPEN_FAULT = 59;
  localparam int unsigned VGATE_MASTER_STUCK_ON_FAULT = 60;
  localparam int unsigned VGATE_PROTOCOL_FAULT = 61;
  localparam int unsigned VGATE_HEALTH_LOST = 62;
  // The expected outputs, VGATE_CMD_CREDIT up.
  localparam int unsigned VGATE_OUTPUT_BITS = 31;

endpackage
