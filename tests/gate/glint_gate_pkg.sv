// glint_gate_pkg: layout of the gate-level test's vectors (program image,
// input flits with their send gaps, expected output flits with their credit
// holds), shared by the bench and both vector sources. One 16-bit word each.
package glint_gate_pkg;

  localparam logic [15:0] GATE_MAGIC = 16'h6A7E;
  localparam int unsigned GATE_STORE_BYTES = 256;
  localparam int unsigned GATE_MAX_IN = 512;
  localparam int unsigned GATE_MAX_OUT = 512;

  // Header words: magic, seed, input flit count, expected output flit count.
  localparam int unsigned GATE_WORD_MAGIC = 0;
  localparam int unsigned GATE_WORD_SEED = 1;
  localparam int unsigned GATE_WORD_IN_COUNT = 2;
  localparam int unsigned GATE_WORD_OUT_COUNT = 3;
  localparam int unsigned GATE_HEADER_WORDS = 8;

  // Code byte in the low half. An input word is {gap, flit}: the sender waits
  // gap cycles after the previous flit. An output word is {hold, flit}: the
  // receiver returns the flit's credit hold cycles after it arrives.
  localparam int unsigned GATE_CODE_BASE = GATE_HEADER_WORDS;
  localparam int unsigned GATE_IN_BASE = GATE_CODE_BASE + GATE_STORE_BYTES;
  localparam int unsigned GATE_OUT_BASE = GATE_IN_BASE + GATE_MAX_IN;
  localparam int unsigned GATE_VECTOR_WORDS = GATE_OUT_BASE + GATE_MAX_OUT;

endpackage
