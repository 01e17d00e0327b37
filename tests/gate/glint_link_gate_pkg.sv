// glint_link_gate_pkg: layout of the link monitor's gate-level vectors,
// shared by its bench and both vector sources: a header, then one 128-bit
// word per cycle with the inputs applied in it and the outputs the monitor's
// cycle model expects in it.
package glint_link_gate_pkg;

  localparam logic [127:0] LGATE_MAGIC = 128'h6C69_6E6B_6D6F_6E69_746F_7267_6174_6576;
  localparam int unsigned LGATE_WORD_BITS = 128;
  localparam int unsigned LGATE_HEADER_WORDS = 8;
  localparam int unsigned LGATE_MAX_CYCLES = 20_000;
  localparam int unsigned LGATE_WORDS = LGATE_HEADER_WORDS + LGATE_MAX_CYCLES;

  // Header words: magic, seed, number of cycles, and what the vectors hold at
  // the ports: reads answered without error, PSLVERR answers, alarm_o rises
  // and falls, resets in operation.
  localparam int unsigned LGATE_WORD_MAGIC = 0;
  localparam int unsigned LGATE_WORD_SEED = 1;
  localparam int unsigned LGATE_WORD_CYCLES = 2;
  localparam int unsigned LGATE_WORD_READS = 3;
  localparam int unsigned LGATE_WORD_SLVERRS = 4;
  localparam int unsigned LGATE_WORD_ALARM_RISES = 5;
  localparam int unsigned LGATE_WORD_ALARM_FALLS = 6;
  localparam int unsigned LGATE_WORD_RESETS = 7;

  // The netlist is built with the monitor's defaults (its specification,
  // section "Ports and parameters").
  localparam int unsigned LGATE_CREDITS = 4;
  localparam int unsigned LGATE_FRAME_FLITS = 8;
  localparam int unsigned LGATE_SEQ_BITS = 4;
  localparam int unsigned LGATE_FLIT_TIMEOUT_CYCLES = 4096;
  localparam int unsigned LGATE_CREDIT_TIMEOUT_CYCLES = 4096;

  // A cycle word: inputs in the low half, expected outputs in the high half.
  localparam int unsigned LGATE_RST_N = 0;
  // Every input but rst_ni unknown in this cycle (reset cycles only).
  localparam int unsigned LGATE_INPUTS_X = 1;
  localparam int unsigned LGATE_CH_VALID = 2;
  localparam int unsigned LGATE_CH_DATA = 3;  // 8 bits
  localparam int unsigned LGATE_CH_CREDIT = 11;
  localparam int unsigned LGATE_PSEL = 12;
  localparam int unsigned LGATE_PENABLE = 13;
  localparam int unsigned LGATE_PWRITE = 14;
  localparam int unsigned LGATE_PADDR = 15;  // 8 bits
  localparam int unsigned LGATE_PWDATA = 23;  // 32 bits
  localparam int unsigned LGATE_ALARM = 64;
  localparam int unsigned LGATE_PREADY = 65;
  localparam int unsigned LGATE_PSLVERR = 66;
  localparam int unsigned LGATE_PRDATA = 67;  // 32 bits
  // The expected outputs, LGATE_ALARM up.
  localparam int unsigned LGATE_OUTPUT_BITS = 35;
  // The scenario's phase of the cycle, for the messages.
  localparam int unsigned LGATE_PHASE = 100;  // 4 bits

  localparam int unsigned LGATE_PH_RESET = 0;
  localparam int unsigned LGATE_PH_RESET_VALUES = 1;
  localparam int unsigned LGATE_PH_CLEAN = 2;
  localparam int unsigned LGATE_PH_NO_CREDIT = 3;
  localparam int unsigned LGATE_PH_OVERFLOW = 4;
  localparam int unsigned LGATE_PH_SEQUENCE = 5;
  localparam int unsigned LGATE_PH_CLEARS = 6;
  localparam int unsigned LGATE_PH_TIMEOUTS = 7;
  localparam int unsigned LGATE_PH_BAD_ACCESS = 8;
  localparam int unsigned LGATE_PH_RESET_IN_RUN = 9;
  localparam int unsigned LGATE_PH_LAST = LGATE_PH_RESET_IN_RUN;

  function automatic string lgate_phase_name(input int unsigned phase);
    case (phase)
      LGATE_PH_RESET: return "reset from X";
      LGATE_PH_RESET_VALUES: return "reset values";
      LGATE_PH_CLEAN: return "clean channel";
      LGATE_PH_NO_CREDIT: return "masked no-credit flit";
      LGATE_PH_OVERFLOW: return "credit overflow";
      LGATE_PH_SEQUENCE: return "sequence break";
      LGATE_PH_CLEARS: return "counter and capture clears";
      LGATE_PH_TIMEOUTS: return "flit and credit timeouts";
      LGATE_PH_BAD_ACCESS: return "bad APB accesses";
      LGATE_PH_RESET_IN_RUN: return "reset in operation";
      default: return "unknown phase";
    endcase
  endfunction

endpackage
