// glint_signature_gate_pkg: layout of the signature checker's gate-level
// vectors, shared by its bench and both vector sources: a header, the two
// store images of the run, then one 128-bit word per cycle with the inputs
// applied in it and the outputs the checker's cycle model expects in it.
package glint_signature_gate_pkg;

  localparam logic [127:0] SGATE_MAGIC = 128'h7369_6763_6865_636B_6761_7465_7665_6374;
  localparam int unsigned SGATE_WORD_BITS = 128;
  localparam int unsigned SGATE_HEADER_WORDS = 8;
  // The netlist is built with the default STORE_BYTES; the store model holds
  // the whole asynchronous 256-byte store, so the images are that long.
  localparam int unsigned SGATE_STORE_BYTES = 256;
  localparam int unsigned SGATE_IMAGE_BYTES = 256;
  localparam int unsigned SGATE_NUM_IMAGES = 2;
  localparam int unsigned SGATE_BYTES_PER_WORD = SGATE_WORD_BITS / 8;
  localparam int unsigned SGATE_IMAGE_WORDS = SGATE_IMAGE_BYTES / SGATE_BYTES_PER_WORD;
  localparam int unsigned SGATE_IMAGE_BASE = SGATE_HEADER_WORDS;
  localparam int unsigned SGATE_CYCLE_BASE = SGATE_IMAGE_BASE + SGATE_NUM_IMAGES * SGATE_IMAGE_WORDS;
  localparam int unsigned SGATE_MAX_CYCLES = 4_096;
  localparam int unsigned SGATE_WORDS = SGATE_CYCLE_BASE + SGATE_MAX_CYCLES;

  // Header words: magic, seed, number of cycles, and what the vectors hold:
  // passes, mismatch verdicts, resets in operation.
  localparam int unsigned SGATE_WORD_MAGIC = 0;
  localparam int unsigned SGATE_WORD_SEED = 1;
  localparam int unsigned SGATE_WORD_CYCLES = 2;
  localparam int unsigned SGATE_WORD_PASSES = 3;
  localparam int unsigned SGATE_WORD_MISMATCHES = 4;
  localparam int unsigned SGATE_WORD_RESETS = 5;

  // The specification's release cycle (section "Release cycle"): the
  // solver's reset is high from cycle 11 + STORE_BYTES, 267 at the default.
  localparam int unsigned SGATE_RELEASE_CYCLE = 11 + SGATE_STORE_BYTES;
  // The specification's cause of a mismatch (section "Causes").
  localparam logic [1:0] SGATE_CAUSE_MISMATCH = 2'd2;

  // A cycle word: inputs in the low half, expected outputs in the high half.
  localparam int unsigned SGATE_RST_N = 0;
  localparam int unsigned SGATE_EXPECTED_SIGNATURE = 1;  // 32 bits
  localparam int unsigned SGATE_SOLVER_ADDRESS = 33;  // 15 bits
  localparam int unsigned SGATE_SOLVER_PSEN_N = 48;
  // What the store drives while its psen_n is high, a fresh byte each cycle.
  localparam int unsigned SGATE_IDLE_BYTE = 49;  // 8 bits
  // Which of the two images the store holds in this cycle.
  localparam int unsigned SGATE_IMAGE = 57;
  localparam int unsigned SGATE_SOLVER_RST_N = 64;
  localparam int unsigned SGATE_STORE_ADDRESS = 65;  // 15 bits
  localparam int unsigned SGATE_STORE_PSEN_N = 80;
  localparam int unsigned SGATE_SOLVER_CODE = 81;  // 8 bits
  localparam int unsigned SGATE_DONE = 89;
  localparam int unsigned SGATE_PASS = 90;
  localparam int unsigned SGATE_FAIL_SAFE = 91;
  localparam int unsigned SGATE_CAUSE = 92;  // 2 bits
  localparam int unsigned SGATE_SIGNATURE = 94;  // 32 bits
  // The expected outputs, SGATE_SOLVER_RST_N up.
  localparam int unsigned SGATE_OUTPUT_BITS = 62;

endpackage
