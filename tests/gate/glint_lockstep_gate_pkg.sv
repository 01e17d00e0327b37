// glint_lockstep_gate_pkg: layout of the lockstep comparator's gate-level
// vectors (header, program image, input flits, credit holds, and the cycle
// model's outputs of every cycle of both segments), shared by the bench and
// both vector sources. One 64-bit word each.
package glint_lockstep_gate_pkg;

  localparam logic [63:0] LSG_MAGIC = 64'h4C53_4741_5445_0001;
  // The netlist is the default build.
  localparam int unsigned LSG_DELAY_CYCLES = 2;
  localparam int unsigned LSG_STORE_BYTES = 256;
  localparam int unsigned LSG_MAX_IN = 512;
  localparam int unsigned LSG_MAX_OUT = 512;
  localparam int unsigned LSG_MAX_CYCLES = 16384;
  localparam int unsigned LSG_NUM_SEGMENTS = 2;
  localparam int unsigned LSG_SEGMENT_CLEAN = 0;
  localparam int unsigned LSG_SEGMENT_TRIP = 1;

  // Header words.
  localparam int unsigned LSG_WORD_MAGIC = 0;
  localparam int unsigned LSG_WORD_SEED = 1;
  localparam int unsigned LSG_WORD_IN_COUNT = 2;
  localparam int unsigned LSG_WORD_OUT_COUNT = 3;
  localparam int unsigned LSG_WORD_DELAY = 4;
  // Per segment: its length in cycles from the reset release.
  localparam int unsigned LSG_WORD_LENGTH = 5;
  // The clean segment's requested self-test: the cycle of the request.
  localparam int unsigned LSG_WORD_REQUEST_CYCLE = 7;
  // The trip segment's corruption: side (1 primary), bundle bit, the cycle
  // from which it waits for its condition, and the cycle it was applied in.
  localparam int unsigned LSG_WORD_CORRUPT_SIDE = 8;
  localparam int unsigned LSG_WORD_CORRUPT_BIT = 9;
  localparam int unsigned LSG_WORD_CORRUPT_EARLIEST = 10;
  localparam int unsigned LSG_WORD_CORRUPT_CYCLE = 11;
  // The cycle model's trip cycle and cause of the trip segment.
  localparam int unsigned LSG_WORD_TRIP_CYCLE = 12;
  localparam int unsigned LSG_WORD_TRIP_CAUSE = 13;
  localparam int unsigned LSG_HEADER_WORDS = 16;

  // An input word is {gap, flit}: the sender waits gap cycles after the
  // previous flit. An output word is {hold, flit}: the receiver returns the
  // flit's credit hold cycles after it arrives.
  localparam int unsigned LSG_CODE_BASE = LSG_HEADER_WORDS;
  localparam int unsigned LSG_IN_BASE = LSG_CODE_BASE + LSG_STORE_BYTES;
  localparam int unsigned LSG_OUT_BASE = LSG_IN_BASE + LSG_MAX_IN;
  localparam int unsigned LSG_TRACE_BASE = LSG_OUT_BASE + LSG_MAX_OUT;
  localparam int unsigned LSG_VECTOR_WORDS = LSG_TRACE_BASE + LSG_NUM_SEGMENTS * LSG_MAX_CYCLES;

  // Bits of a trace word: every output of the comparator in one cycle.
  localparam int unsigned LSG_TRACE_W = 64;

  function automatic int unsigned lsg_trace_index(input int unsigned segment,
                                                  input int unsigned cycle);
    return LSG_TRACE_BASE + segment * LSG_MAX_CYCLES + cycle;
  endfunction

  // The comparator's outputs of one cycle as one word, in the order of its
  // specification's port tables.
  function automatic logic [LSG_TRACE_W-1:0] lsg_trace_word(
      input logic in_credit, input logic out_valid, input logic [7:0] out_data,
      input logic fail_safe, input logic [3:0] cause, input logic selftest_done,
      input logic selftest_pass, input logic [5:0] selftest_bit, input logic primary_rst_n,
      input logic primary_in_valid, input logic [7:0] primary_in_data,
      input logic primary_out_credit, input logic shadow_rst_n, input logic shadow_in_valid,
      input logic [7:0] shadow_in_data, input logic shadow_out_credit);
    return {
      19'b0,
      shadow_out_credit,
      shadow_in_data,
      shadow_in_valid,
      shadow_rst_n,
      primary_out_credit,
      primary_in_data,
      primary_in_valid,
      primary_rst_n,
      selftest_bit,
      selftest_pass,
      selftest_done,
      cause,
      fail_safe,
      out_data,
      out_valid,
      in_credit
    };
  endfunction

endpackage
